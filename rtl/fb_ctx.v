module fb_ctx #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    lb_line_valid_i,
    lb_line_frame_i,
    lb_line_num_i,
    lb_line_last_i,
    lb_line_start_o,
    lb_line_words_o,
    lb_word_valid_i,
    lb_word_ready_o,
    lb_word_src_i,
    lb_word_above_i,
    lb_word_last_i,
    lb_wr_en_o,
    lb_wr_word_o,
    lb_wr_mask_o,
    lb_wr_data_o,
    lb_line_done_o,
    ctx_sym_valid_o,
    genc_sym_ready_i,
    ctx_sym_o,
    ctx_px_valid_o,
    pack_px_ready_i,
    ctx_px_count_o,
    ctx_px_data_o,
    pack_half_free_i,
    ctx_half_claim_o,
    pack_line_done_i,
    pack_line_raw_i,
    rate_near_req_o,
    rate_near_parity_o,
    rate_near_ack_i,
    rate_near_i,
    ctx_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer POS_W = 3;
  localparam integer STEP_W = 4;
  localparam integer Q_W = 4;
  localparam integer LANE_SHIFT = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer FACTOR_W = 5;

  input wire clk_i;
  input wire rst_ni;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire lb_line_valid_i;
  input wire [FRAME_W-1:0] lb_line_frame_i;
  input wire [LINE_W-1:0] lb_line_num_i;
  input wire lb_line_last_i;
  output reg lb_line_start_o;
  output reg [WORDS_W-1:0] lb_line_words_o;
  input wire lb_word_valid_i;
  output wire lb_word_ready_o;
  input wire [WORD_W-1:0] lb_word_src_i;
  input wire [WORD_W-1:0] lb_word_above_i;
  input wire lb_word_last_i;
  output reg lb_wr_en_o;
  output reg [WORD_ADDR_W-1:0] lb_wr_word_o;
  output reg [PX_PER_WORD-1:0] lb_wr_mask_o;
  output reg [WORD_W-1:0] lb_wr_data_o;
  output reg lb_line_done_o;
  output wire ctx_sym_valid_o;
  input wire genc_sym_ready_i;
  output wire [SYM_W-1:0] ctx_sym_o;
  output wire ctx_px_valid_o;
  input wire pack_px_ready_i;
  output wire [PX_COUNT_W-1:0] ctx_px_count_o;
  output wire [WORD_W-1:0] ctx_px_data_o;
  input wire pack_half_free_i;
  output reg ctx_half_claim_o;
  input wire pack_line_done_i;
  input wire pack_line_raw_i;
  output reg rate_near_req_o;
  output reg rate_near_parity_o;
  input wire rate_near_ack_i;
  input wire [NEAR_W-1:0] rate_near_i;
  output wire ctx_busy_o;

  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_HEAD = 3'd1;
  localparam [2:0] SEQ_CODE = 3'd2;
  localparam [2:0] SEQ_EOL = 3'd3;

  localparam WALK_REGULAR = 1'b0;
  localparam WALK_RUN = 1'b1;

  // output registers and the common advance
  reg sym_valid_q;
  reg [SYM_W-1:0] sym_q;
  reg px_valid_q;
  reg [PX_COUNT_W-1:0] px_count_q;
  reg [WORD_W-1:0] px_data_q;
  wire advance;

  // symbols and pixels leave through one register each; everything stalls together
  assign advance = !(sym_valid_q && !genc_sym_ready_i) && !(px_valid_q && !pack_px_ready_i);

  // configuration copy of the line's frame parity
  wire [ENC_CFG_W-1:0] cfg_now;
  wire [WIDTH_W-1:0] cfg_width;
  wire [BITS_W-1:0] cfg_bits;
  wire [THRESH_W-1:0] cfg_t1;
  wire [THRESH_W-1:0] cfg_t2;
  wire [THRESH_W-1:0] cfg_t3;
  wire [RESTART_W-1:0] cfg_restart;
  reg [FACTOR_W-1:0] factor;

  assign cfg_now = lb_line_frame_i[0] ? enc_cfg_i[ENC_CFG_W+:ENC_CFG_W] : enc_cfg_i[0+:ENC_CFG_W];
  assign cfg_width = cfg_now[EC_WIDTH_LSB+:WIDTH_W];
  assign cfg_bits = cfg_now[EC_BITS_LSB+:BITS_W];
  assign cfg_t1 = cfg_now[EC_T1_LSB+:THRESH_W];
  assign cfg_t2 = cfg_now[EC_T2_LSB+:THRESH_W];
  assign cfg_t3 = cfg_now[EC_T3_LSB+:THRESH_W];
  assign cfg_restart = cfg_now[EC_RESTART_LSB+:RESTART_W];

  // default thresholds: FACTOR = (min(MAXVAL, 4095) + 128) >> 8, then FACTOR + 2, 4 FACTOR + 3
  // and 17 FACTOR + 4
  localparam [THRESH_W-1:0] T1_OFFSET = 2;
  localparam [THRESH_W-1:0] T2_OFFSET = 3;
  localparam [THRESH_W-1:0] T3_OFFSET = 4;
  wire [THRESH_W-1:0] factor_wide;

  assign factor_wide = {{(THRESH_W - FACTOR_W) {1'b0}}, factor};

  always @(*) begin
    case (cfg_bits)
      5'd8: factor = 5'd1;
      5'd9: factor = 5'd2;
      5'd10: factor = 5'd4;
      5'd11: factor = 5'd8;
      default: factor = 5'd16;
    endcase
  end

  // line sequencer
  reg [2:0] seq_q;
  reg near_valid_q;
  reg [NEAR_W-1:0] near_next_q;
  reg result_pending_q;
  reg previous_raw_q;
  reg [RESTART_W-1:0] band_lines_q;
  reg [FRAME_W-1:0] frame_q;
  reg [LINE_W-1:0] line_q;
  reg last_line_q;
  reg band_q;
  reg ctx_reset_q;
  reg [NEAR_W-1:0] near_q;
  reg [BITS_W-1:0] bits_q;
  reg [THRESH_W-1:0] t1_q;
  reg [THRESH_W-1:0] t2_q;
  reg [THRESH_W-1:0] t3_q;
  reg [WORDS_W-1:0] words_q;
  reg [PX_W-1:0] p0_q;

  wire line_start;
  wire band_now;
  wire [WIDTH_W-1:0] stripe_width;
  wire near_ready;
  wire [NEAR_W-1:0] near_now;
  wire raw_now;

  // the next line starts while the packer still decides on the last one; only its line symbol
  // and its first context read wait for the result
  assign near_ready = near_valid_q || (rate_near_req_o && rate_near_ack_i);
  assign near_now = near_valid_q ? near_next_q : rate_near_i;
  assign raw_now = pack_line_done_i && pack_line_raw_i;
  assign line_start = (seq_q == SEQ_IDLE) && lb_line_valid_i && near_ready && pack_half_free_i;
  assign band_now = (lb_line_num_i == {LINE_W{1'b0}}) ||
      ((cfg_restart != {RESTART_W{1'b0}}) && (band_lines_q >= cfg_restart));
  assign stripe_width = cfg_width >> LANE_SHIFT;

  // NEAR of the next line
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_near_req_o <= 1'b0;
      rate_near_parity_o <= 1'b0;
      near_valid_q <= 1'b0;
      near_next_q <= {NEAR_W{1'b0}};
    end else begin
      if (rate_near_req_o && rate_near_ack_i) begin
        rate_near_req_o <= 1'b0;
        near_valid_q <= 1'b1;
        near_next_q <= rate_near_i;
      end else if (!rate_near_req_o && !near_valid_q && lb_line_valid_i &&
                   (seq_q == SEQ_IDLE)) begin
        rate_near_req_o <= 1'b1;
        rate_near_parity_o <= lb_line_frame_i[0];
      end
      if (line_start) begin
        near_valid_q <= 1'b0;
      end
    end
  end

  // walker state, declared for the sequencer
  reg walk_q;
  reg ahead_q;
  reg [WORDS_W-1:0] word_q;
  reg [POS_W-1:0] pos_q;
  reg [1:0] window_count_q;
  reg [WORDS_W-1:0] words_in_q;
  reg [WORD_W-1:0] window_src_q[0:1];
  reg [WORD_W-1:0] window_above_q[0:1];
  reg [PX_W-1:0] left_above_q;
  wire line_walked;
  wire loop_busy;
  wire run_busy;
  wire head_symbol;
  wire eol_symbol;

  assign line_walked = (word_q == words_q);
  assign head_symbol = (seq_q == SEQ_HEAD) && (window_count_q != 2'd0) && !result_pending_q;
  assign eol_symbol  = (seq_q == SEQ_EOL) && !px_valid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SEQ_IDLE;
      result_pending_q <= 1'b0;
      previous_raw_q <= 1'b0;
      band_lines_q <= {RESTART_W{1'b0}};
      lb_line_start_o <= 1'b0;
      ctx_half_claim_o <= 1'b0;
      lb_line_done_o <= 1'b0;
    end else begin
      lb_line_start_o  <= 1'b0;
      ctx_half_claim_o <= 1'b0;
      lb_line_done_o   <= 1'b0;
      if (pack_line_done_i) begin
        result_pending_q <= 1'b0;
      end
      if (pack_line_done_i && (seq_q == SEQ_IDLE)) begin
        previous_raw_q <= pack_line_raw_i;
      end
      case (seq_q)
        SEQ_IDLE: begin
          if (line_start) begin
            seq_q <= SEQ_HEAD;
            lb_line_start_o <= 1'b1;
            ctx_half_claim_o <= 1'b1;
            previous_raw_q <= 1'b0;
            band_lines_q <= band_now ? {{(RESTART_W - 1) {1'b0}}, 1'b1} :
                ((band_lines_q == {RESTART_W{1'b1}}) ? band_lines_q : (band_lines_q + 1'b1));
          end
        end
        SEQ_HEAD: begin
          if (advance && head_symbol) begin
            seq_q <= SEQ_CODE;
          end
        end
        SEQ_CODE: begin
          if (line_walked && !loop_busy && !run_busy) begin
            seq_q <= SEQ_EOL;
          end
        end
        SEQ_EOL: begin
          if (advance && eol_symbol) begin
            seq_q <= SEQ_IDLE;
            lb_line_done_o <= 1'b1;
            result_pending_q <= 1'b1;
          end
        end
        default: begin
          seq_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk_i) begin
    if (line_start) begin
      frame_q <= lb_line_frame_i;
      line_q <= lb_line_num_i;
      last_line_q <= lb_line_last_i;
      band_q <= band_now;
      ctx_reset_q <= band_now || previous_raw_q || raw_now;
      near_q <= near_now;
      bits_q <= cfg_bits;
      t1_q <= (cfg_t1 != {THRESH_W{1'b0}}) ? cfg_t1 : (factor_wide + T1_OFFSET);
      t2_q <= (cfg_t2 != {THRESH_W{1'b0}}) ? cfg_t2 : ({factor_wide[THRESH_W-3:0], 2'b00} + T2_OFFSET);
      t3_q <= (cfg_t3 != {THRESH_W{1'b0}}) ? cfg_t3 :
          ({factor_wide[THRESH_W-5:0], 4'b0000} + factor_wide + T3_OFFSET);
      words_q <= stripe_width[WORDS_W+POS_W-1:POS_W];
      lb_line_words_o <= stripe_width[WORDS_W+POS_W-1:POS_W];
    end
    if ((seq_q == SEQ_HEAD) && raw_now) begin
      ctx_reset_q <= 1'b1;
    end
    if (head_symbol) begin
      p0_q <= window_src_q[0][0+:PX_W];
    end
  end

  // line constants
  wire [PX_W-1:0] maxval_now;
  wire [MOD_W-1:0] unused_mod;
  wire [RANGE_W-1:0] unused_range;
  wire [RANGE_W-1:0] unused_range_half;
  wire [SCALED_W-1:0] range_scaled_now;
  wire [SCALED_W-1:0] half_scaled_now;
  wire [GOLOMB_K_W-1:0] unused_qbpp;
  wire [TOKEN_LEN_W-1:0] unused_limit;
  wire [CTX_A_W-1:0] unused_init_a;
  wire [SCALED_W-1:0] inverse_now;
  wire [MOD_W-1:0] maxval_res_now;
  reg [PX_W-1:0] maxval_q;
  reg [MOD_W-1:0] maxval_res_q;
  reg [SCALED_W-1:0] range_scaled_q;
  reg [SCALED_W-1:0] half_scaled_q;
  reg [SCALED_W-1:0] inverse_q;

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(bits_q),
      .near_i(near_q),
      .maxval_o(maxval_now),
      .mod_o(unused_mod),
      .range_o(unused_range),
      .range_half_o(unused_range_half),
      .range_scaled_o(range_scaled_now),
      .half_scaled_o(half_scaled_now),
      .qbpp_o(unused_qbpp),
      .limit_o(unused_limit),
      .init_a_o(unused_init_a),
      .inverse_o(inverse_now)
  );

  fb_resid #(
      .VALUE_W(PX_W)
  ) u_maxval_res (
      .value_i(maxval_q),
      .near_i (near_q),
      .res_o  (maxval_res_now)
  );

  // registered, so they settle during the line head
  always @(posedge clk_i) begin
    maxval_q <= maxval_now;
    maxval_res_q <= maxval_res_now;
    range_scaled_q <= range_scaled_now;
    half_scaled_q <= half_scaled_now;
    inverse_q <= inverse_now;
  end

  // context store, cleared at a band start, after a raw line, and at a line that follows one;
  // a raw result that comes after the next line started clears with that line's NEAR
  wire clear_at_start;
  wire clear_after_raw;
  wire ctx_clear;
  wire [BITS_W-1:0] clear_bits;
  wire [NEAR_W-1:0] clear_near;
  wire ctx_rd_en;
  wire [CTX_ROW_W-1:0] ctx_rd_row;
  wire [CTX_BANKS*CTX_W-1:0] ctx_row;
  wire ctx_wr_en;
  wire [CTX_BANK_W-1:0] ctx_wr_bank;
  wire [CTX_ROW_W-1:0] ctx_wr_row;
  wire [CTX_W-1:0] ctx_wr_ctx;
  wire [2*CTX_A_W-1:0] ri_a;
  wire [2*CTX_N_W-1:0] ri_n;
  wire [2*CTX_N_W-1:0] ri_nn;
  wire ri_wr_en;
  wire ri_wr_type;
  wire [CTX_A_W-1:0] ri_wr_a;
  wire [CTX_N_W-1:0] ri_wr_n;
  wire [CTX_N_W-1:0] ri_wr_nn;
  wire [RUN_INDEX_W-1:0] run_index;
  wire run_index_wr_en;
  wire [RUN_INDEX_W-1:0] run_index_wr;

  reg clear_q;
  reg [BITS_W-1:0] clear_bits_q;
  reg [NEAR_W-1:0] clear_near_q;

  assign clear_at_start  = line_start && (band_now || previous_raw_q || raw_now);
  assign clear_after_raw = raw_now;

  // the clear lands during the line head, before the first row read
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_at_start || clear_after_raw;
    end
  end

  always @(posedge clk_i) begin
    if (clear_at_start) begin
      clear_bits_q <= cfg_bits;
      clear_near_q <= near_now;
    end else if (clear_after_raw) begin
      clear_bits_q <= bits_q;
      clear_near_q <= near_q;
    end
  end

  assign ctx_clear  = clear_q;
  assign clear_bits = clear_bits_q;
  assign clear_near = clear_near_q;

  fb_ctxmem #(
      .MAX_BITS(MAX_BITS)
  ) u_ctxmem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(ctx_clear),
      .clear_bits_i(clear_bits),
      .clear_near_i(clear_near),
      .rd_en_i(ctx_rd_en),
      .rd_row_i(ctx_rd_row),
      .rd_ctx_o(ctx_row),
      .wr_en_i(ctx_wr_en),
      .wr_bank_i(ctx_wr_bank),
      .wr_row_i(ctx_wr_row),
      .wr_ctx_i(ctx_wr_ctx),
      .ri_a_o(ri_a),
      .ri_n_o(ri_n),
      .ri_nn_o(ri_nn),
      .ri_wr_en_i(ri_wr_en),
      .ri_wr_type_i(ri_wr_type),
      .ri_wr_a_i(ri_wr_a),
      .ri_wr_n_i(ri_wr_n),
      .ri_wr_nn_i(ri_wr_nn),
      .run_index_o(run_index),
      .run_index_wr_en_i(run_index_wr_en),
      .run_index_i(run_index_wr)
  );

  // pixel of the loop stage, where a run start is found
  wire [PX_X_W-1:0] recon_x;

  // pixel window of two words; the pointer is in the first, or in the second while a pixel of
  // the first may still start a run (ahead)
  wire [PX_X_W-1:0] x_now;
  wire word_is_last;
  wire pixel_ready;
  wire [STEP_W-1:0] step;
  wire [POS_W:0] pos_sum;
  wire word_cross;
  wire set_ahead;
  wire release_word;
  wire pop;
  wire [1:0] pop_count;
  wire push;
  wire [WORD_W-1:0] current_src;
  wire [WORD_W-1:0] current_above;

  assign x_now = {word_q[WORD_ADDR_W-1:0], pos_q};
  assign word_is_last = (word_q == words_q - 1'b1);
  assign pixel_ready = !line_walked && (ahead_q ?
      ((window_count_q == 2'd2) && (pos_q != {POS_W{1'b1}})) :
      ((window_count_q != 2'd0) &&
      ((pos_q != {POS_W{1'b1}}) || word_is_last || (window_count_q == 2'd2))));
  assign lb_word_ready_o = ((seq_q == SEQ_HEAD) || (seq_q == SEQ_CODE)) && !lb_line_start_o &&
      (words_in_q != words_q) && (window_count_q != 2'd2);
  assign push = lb_word_valid_i && lb_word_ready_o;
  assign pos_sum = {1'b0, pos_q} + step;
  assign word_cross = pos_sum[POS_W];
  assign current_src = ahead_q ? window_src_q[1] : window_src_q[0];
  assign current_above = ahead_q ? window_above_q[1] : window_above_q[0];

  function [PX_W-1:0] pixel_of;
    input [WORD_W-1:0] word;
    input [POS_W-1:0] index;
    begin
      pixel_of = word[index*PX_W+:PX_W];
    end
  endfunction

  // residues of the current word, for the loop and for a run's interruption pixel
  wire [PX_PER_WORD*MOD_W-1:0] src_res;
  wire [PX_PER_WORD*MOD_W-1:0] above_line_res;
  wire [PX_PER_WORD*MOD_W-1:0] above_res;
  wire [PX_W-1:0] left_above;
  wire [MOD_W-1:0] left_res;
  wire [MOD_W-1:0] p0_res;

  genvar pixel_index;
  generate
    for (pixel_index = 0; pixel_index < PX_PER_WORD; pixel_index = pixel_index + 1) begin : g_res
      fb_resid #(
          .VALUE_W(PX_W)
      ) u_src_res (
          .value_i(current_src[pixel_index*PX_W+:PX_W]),
          .near_i (near_q),
          .res_o  (src_res[pixel_index*MOD_W+:MOD_W])
      );

      fb_resid #(
          .VALUE_W(PX_W)
      ) u_above_res (
          .value_i(current_above[pixel_index*PX_W+:PX_W]),
          .near_i (near_q),
          .res_o  (above_line_res[pixel_index*MOD_W+:MOD_W])
      );
    end
  endgenerate

  assign left_above = ahead_q ? pixel_of(window_above_q[0], {POS_W{1'b1}}) : left_above_q;

  fb_resid #(
      .VALUE_W(PX_W)
  ) u_left_res (
      .value_i(left_above),
      .near_i (near_q),
      .res_o  (left_res)
  );

  fb_resid #(
      .VALUE_W(PX_W)
  ) u_p0_res (
      .value_i(p0_q),
      .near_i (near_q),
      .res_o  (p0_res)
  );

  assign above_res = band_q ? {PX_PER_WORD{p0_res}} : above_line_res;

  // rows above a band's first line are the constant P0
  wire [PX_W-1:0] ix;
  wire [PX_W-1:0] rb;
  wire [PX_W-1:0] rc;
  wire [PX_W-1:0] rd;
  wire [PX_W-1:0] rb_line;
  wire [PX_W-1:0] rc_line;
  wire [PX_W-1:0] rd_line;

  assign ix = pixel_of(current_src, pos_q);
  assign rb_line = pixel_of(current_above, pos_q);
  assign rc_line = (x_now == {PX_X_W{1'b0}}) ? rb_line : ((pos_q != {POS_W{1'b0}}) ? pixel_of(
      current_above, pos_q - 1'b1
  ) : left_above);
  assign rd_line = (word_is_last && (pos_q == {POS_W{1'b1}})) ? rb_line :
      ((pos_q == {POS_W{1'b1}}) ? pixel_of(
      window_above_q[1], {POS_W{1'b0}}
  ) : pixel_of(
      current_above, pos_q + 1'b1
  ));
  assign rb = band_q ? p0_q : rb_line;
  assign rc = band_q ? p0_q : rc_line;
  assign rd = band_q ? p0_q : rd_line;

  wire [MOD_W-1:0] ix_res;
  wire [MOD_W-1:0] rb_res;
  wire [MOD_W-1:0] rc_res;
  wire [POS_W-1:0] pos_left;

  assign pos_left = pos_q - 1'b1;

  assign ix_res = src_res[pos_q*MOD_W+:MOD_W];
  assign rb_res = above_res[pos_q*MOD_W+:MOD_W];
  assign rc_res = band_q ? p0_res : ((x_now == {PX_X_W{1'b0}}) ? rb_res :
      ((pos_q != {POS_W{1'b0}}) ? above_res[pos_left*MOD_W+:MOD_W] : left_res));

  // gradients known ahead: q1, q2, sign and the context row
  wire [PX_W:0] d1;
  wire [PX_W:0] d2;
  wire [Q_W-1:0] q1;
  wire [Q_W-1:0] q2;
  wire zero12;
  wire negative12;
  wire [Q_W-1:0] q1_merged;
  wire [Q_W-1:0] q2_merged;
  wire [CTX_ROW_W-1:0] row;

  assign d1 = {1'b0, rd} - {1'b0, rb};
  assign d2 = {1'b0, rb} - {1'b0, rc};

  fb_gradq #(
      .MAX_BITS(MAX_BITS)
  ) u_q1 (
      .diff_i(d1),
      .near_i(near_q),
      .t1_i(t1_q),
      .t2_i(t2_q),
      .t3_i(t3_q),
      .q_o(q1)
  );

  fb_gradq #(
      .MAX_BITS(MAX_BITS)
  ) u_q2 (
      .diff_i(d2),
      .near_i(near_q),
      .t1_i(t1_q),
      .t2_i(t2_q),
      .t3_i(t3_q),
      .q_o(q2)
  );

  assign zero12 = (q1 == {Q_W{1'b0}}) && (q2 == {Q_W{1'b0}});
  assign negative12 = q1[Q_W-1] || ((q1 == {Q_W{1'b0}}) && q2[Q_W-1]);
  assign q1_merged = negative12 ? (~q1 + 1'b1) : q1;
  assign q2_merged = negative12 ? (~q2 + 1'b1) : q2;
  // row = 9 q1 + q2 after merging, which gives 0, 1..4 and 5..40
  assign row = {q1_merged[2:0], 3'b000} + {{(CTX_ROW_W - Q_W) {q1_merged[Q_W-1]}}, q1_merged} +
      {{(CTX_ROW_W - Q_W) {q2_merged[Q_W-1]}}, q2_merged};

  // walker
  wire verdict;
  wire verdict_run;
  wire verdict_differs;
  wire [PX_W-1:0] run_value;
  wire [MOD_W-1:0] run_res;
  wire run_resume;
  wire run_eol;
  wire run_scan;
  wire [STEP_W-1:0] run_matched;
  wire run_stopped;
  wire [STEP_W-1:0] run_step;
  wire issue;
  wire walk_step;

  // pixels after a possible run start are issued ahead and dropped if the run starts; the run
  // takes its first word in the same cycle, from the word of its first pixel, which is the
  // first of the window or, ahead, the second
  wire zero_pending;
  wire old_word_pending;
  wire run_taken;
  wire run_fast;
  wire run_slow;
  wire run_keep;
  wire [WORDS_W-1:0] run_word;
  wire run_second;
  wire run_last;
  wire [WORD_W-1:0] run_src;
  wire [WORD_W-1:0] run_above;
  wire [PX_X_W-1:0] start_next_x;
  wire [WORDS_W-1:0] start_next_word;
  wire start_cross;
  wire [1:0] start_pops;

  assign run_taken = verdict && verdict_run;
  // a run that stops at its first pixel leaves the pixels issued after it valid: the next one
  // waits in the loop for the interruption pixel's Ra, and the pointer stays
  assign run_keep = run_stopped && (run_matched == {STEP_W{1'b0}});
  // at NEAR 0 such a pixel is its own reconstruction, so the loop takes it as Ra at once and the
  // walker goes on as after a regular pixel; the run unit then codes it with one merged symbol,
  // unless it still finishes the previous run
  assign run_fast = run_taken && verdict_differs && (near_q == {NEAR_W{1'b0}}) && !run_busy;
  assign run_slow = run_taken && !run_fast;
  assign run_word = {{(WORDS_W - PX_X_W + POS_W) {1'b0}}, recon_x[PX_X_W-1:POS_W]};
  assign run_second = ahead_q && (run_word == word_q);
  assign run_last = (run_word == words_q - 1'b1);
  assign run_src = run_second ? window_src_q[1] : window_src_q[0];
  assign run_above = band_q ? {PX_PER_WORD{p0_q}} :
      (run_second ? window_above_q[1] : window_above_q[0]);
  assign start_next_x = recon_x + {{(PX_X_W - STEP_W) {1'b0}}, run_matched} +
      {{(PX_X_W - 1) {1'b0}}, run_stopped};
  assign start_next_word = {{(WORDS_W - PX_X_W + POS_W) {1'b0}}, start_next_x[PX_X_W-1:POS_W]};
  assign start_cross = (start_next_x[PX_X_W-1:POS_W] != recon_x[PX_X_W-1:POS_W]);
  assign start_pops = {1'b0, start_cross} + {1'b0, run_second};

  assign issue = (seq_q == SEQ_CODE) && pixel_ready && !run_slow &&
      ((walk_q == WALK_REGULAR) || ((walk_q == WALK_RUN) && run_resume));
  assign ctx_rd_en = advance && issue;
  assign ctx_rd_row = zero12 ? {CTX_ROW_W{1'b0}} : row;
  assign walk_step = issue;
  assign step = walk_step ? {{(STEP_W - 1) {1'b0}}, 1'b1} : run_step;

  assign set_ahead = word_cross && issue && (zero_pending || zero12);
  assign release_word = ahead_q && !old_word_pending && !run_slow;
  assign pop = (word_cross && !set_ahead) || release_word;
  assign pop_count = !advance ? 2'd0 : (run_slow ? (run_keep ? 2'd0 : start_pops) : {1'b0, pop});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= WALK_REGULAR;
    end else if (line_start) begin
      walk_q <= WALK_REGULAR;
    end else if (advance) begin
      case (walk_q)
        WALK_REGULAR: begin
          if (run_slow) begin
            walk_q <= WALK_RUN;
          end
        end
        default: begin
          if (issue || run_eol || !run_busy) begin
            walk_q <= WALK_REGULAR;
          end
        end
      endcase
    end
  end

  // window fill and shift
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= 2'd0;
      words_in_q <= {WORDS_W{1'b0}};
      word_q <= {WORDS_W{1'b0}};
      pos_q <= {POS_W{1'b0}};
      ahead_q <= 1'b0;
    end else if (line_start) begin
      window_count_q <= 2'd0;
      words_in_q <= {WORDS_W{1'b0}};
      word_q <= {WORDS_W{1'b0}};
      pos_q <= {POS_W{1'b0}};
      ahead_q <= 1'b0;
    end else begin
      if (push) begin
        words_in_q <= words_in_q + 1'b1;
      end
      if (advance && run_slow) begin
        if (!run_keep) begin
          pos_q   <= start_next_x[POS_W-1:0];
          word_q  <= start_next_word;
          ahead_q <= 1'b0;
        end
      end else if (advance) begin
        pos_q <= pos_sum[POS_W-1:0];
        if (word_cross) begin
          word_q <= word_q + 1'b1;
        end
        if (set_ahead) begin
          ahead_q <= 1'b1;
        end else if (release_word) begin
          ahead_q <= 1'b0;
        end
      end
      window_count_q <= window_count_q + {1'b0, push} - pop_count;
    end
  end

  // two words leave at once only when the run's word was the second and the run left it
  always @(posedge clk_i) begin
    if (pop_count == 2'd2) begin
      left_above_q <= pixel_of(window_above_q[1], {POS_W{1'b1}});
    end else if (pop_count == 2'd1) begin
      left_above_q <= pixel_of(window_above_q[0], {POS_W{1'b1}});
      window_src_q[0] <= window_src_q[1];
      window_above_q[0] <= window_above_q[1];
      if (push && (window_count_q == 2'd1)) begin
        window_src_q[0]   <= lb_word_src_i;
        window_above_q[0] <= lb_word_above_i;
      end
    end else if (push) begin
      if (window_count_q == 2'd0) begin
        window_src_q[0]   <= lb_word_src_i;
        window_above_q[0] <= lb_word_above_i;
      end else begin
        window_src_q[1]   <= lb_word_src_i;
        window_above_q[1] <= lb_word_above_i;
      end
    end
  end

  // regular pixels
  wire loop_wr_en;
  wire ra_load;
  wire [PX_W-1:0] ra_value;
  wire [MOD_W-1:0] ra_res;
  wire recon_valid;
  wire [PX_W-1:0] recon_value;
  wire loop_sym_valid;
  wire [SYM_W-1:0] loop_sym;

  fb_ctx_loop #(
      .MAX_BITS(MAX_BITS)
  ) u_loop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .near_i(near_q),
      .maxval_i(maxval_q),
      .maxval_res_i(maxval_res_q),
      .range_scaled_i(range_scaled_q),
      .half_scaled_i(half_scaled_q),
      .inverse_i(inverse_q),
      .t1_i(t1_q),
      .t2_i(t2_q),
      .t3_i(t3_q),
      .issue_i(issue),
      .issue_ix_i(ix),
      .issue_rb_i(rb),
      .issue_rc_i(rc),
      .issue_ix_res_i(ix_res),
      .issue_rb_res_i(rb_res),
      .issue_rc_res_i(rc_res),
      .issue_x_i(x_now),
      .issue_first_i(x_now == {PX_X_W{1'b0}}),
      .issue_zero_i(zero12),
      .issue_negative_i(negative12),
      .issue_row_i(ctx_rd_row),
      .flush_i(run_slow),
      .keep_i(run_slow && run_keep),
      .fast_i(run_fast),
      .row_ctx_i(ctx_row),
      .wr_en_o(loop_wr_en),
      .wr_bank_o(ctx_wr_bank),
      .wr_row_o(ctx_wr_row),
      .wr_ctx_o(ctx_wr_ctx),
      .ra_load_i(ra_load),
      .ra_value_i(ra_value),
      .ra_res_i(ra_res),
      .verdict_o(verdict),
      .verdict_run_o(verdict_run),
      .verdict_differs_o(verdict_differs),
      .run_value_o(run_value),
      .run_res_o(run_res),
      .recon_valid_o(recon_valid),
      .recon_x_o(recon_x),
      .recon_value_o(recon_value),
      .sym_valid_o(loop_sym_valid),
      .sym_o(loop_sym),
      .zero_pending_o(zero_pending),
      .old_word_pending_o(old_word_pending),
      .word_i(word_q[WORD_ADDR_W-1:0]),
      .busy_o(loop_busy)
  );

  assign ctx_wr_en = loop_wr_en;

  // runs and run interruption
  wire fill_valid;
  wire [STEP_W-1:0] fill_count;
  wire [PX_W-1:0] fill_value;
  wire ri_recon_valid;
  wire [PX_W-1:0] ri_recon_value;
  wire run_sym_valid;
  wire [SYM_W-1:0] run_sym;
  reg [PX_X_W-1:0] ri_x_q;

  fb_run #(
      .MAX_BITS(MAX_BITS)
  ) u_run (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .start_i(run_taken),
      .start_fast_i(run_fast),
      .start_value_i(run_value),
      .start_res_i(run_res),
      .start_pos_i(recon_x[POS_W-1:0]),
      .start_last_i(run_last),
      .near_i(near_q),
      .maxval_i(maxval_q),
      .maxval_res_i(maxval_res_q),
      .range_scaled_i(range_scaled_q[SCALED_W-2:0]),
      .half_scaled_i(half_scaled_q[SCALED_W-2:0]),
      .inverse_i(inverse_q),
      .word_valid_i((window_count_q != 2'd0) && !line_walked),
      .word_src_i(run_src),
      .word_above_i(run_above),
      .word_last_i(word_is_last),
      .pos_i(pos_q),
      .run_index_i(run_index),
      .run_index_wr_en_o(run_index_wr_en),
      .run_index_o(run_index_wr),
      .ri_a_i(ri_a),
      .ri_n_i(ri_n),
      .ri_nn_i(ri_nn),
      .ri_wr_en_o(ri_wr_en),
      .ri_wr_type_o(ri_wr_type),
      .ri_wr_a_o(ri_wr_a),
      .ri_wr_n_o(ri_wr_n),
      .ri_wr_nn_o(ri_wr_nn),
      .scan_o(run_scan),
      .matched_o(run_matched),
      .stopped_o(run_stopped),
      .step_o(run_step),
      .fill_count_o(fill_count),
      .fill_valid_o(fill_valid),
      .fill_value_o(fill_value),
      .ri_recon_valid_o(ri_recon_valid),
      .ri_recon_value_o(ri_recon_value),
      .ra_load_o(ra_load),
      .ra_value_o(ra_value),
      .ra_res_o(ra_res),
      .resume_o(run_resume),
      .eol_o(run_eol),
      .sym_valid_o(run_sym_valid),
      .sym_o(run_sym),
      .busy_o(run_busy)
  );

  // run pixels start at the pointer while scanning, at the loop's pixel in a run's first step,
  // and the interruption pixel follows them
  wire [PX_X_W-1:0] fill_x;

  assign fill_x = run_scan ? x_now : recon_x;

  always @(posedge clk_i) begin
    if (advance && (verdict || run_scan)) begin
      ri_x_q <= fill_x + {{(PX_X_W - STEP_W) {1'b0}}, run_matched};
    end
  end

  // symbol register
  reg [SYM_W-1:0] line_sym;
  reg [SYM_W-1:0] eol_sym;
  wire sym_source_valid;
  wire [SYM_W-1:0] sym_source;

  always @(*) begin
    line_sym = {SYM_W{1'b0}};
    line_sym[SYM_TYPE_LSB+:SYM_TYPE_W] = SYM_LINE;
    line_sym[SYM_FRAME_LSB+:FRAME_W] = frame_q;
    line_sym[SYM_LINE_LSB+:LINE_W] = line_q;
    line_sym[SYM_NEAR_LSB+:NEAR_W] = near_q;
    line_sym[SYM_BAND_BIT] = band_q;
    line_sym[SYM_CTXRST_BIT] = ctx_reset_q;
    line_sym[SYM_P0_LSB+:PX_W] = window_src_q[0][0+:PX_W];
    line_sym[SYM_LAST_BIT] = last_line_q;
    eol_sym = {SYM_W{1'b0}};
    eol_sym[SYM_TYPE_LSB+:SYM_TYPE_W] = SYM_EOL;
  end

  assign sym_source_valid = head_symbol || eol_symbol || loop_sym_valid || run_sym_valid;
  assign sym_source = head_symbol ? line_sym : (eol_symbol ? eol_sym :
      (loop_sym_valid ? loop_sym : run_sym));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
    end else if (advance) begin
      sym_valid_q <= sym_source_valid;
    end else if (genc_sym_ready_i) begin
      sym_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (advance && sym_source_valid) begin
      sym_q <= sym_source;
    end
  end

  assign ctx_sym_valid_o = sym_valid_q;
  assign ctx_sym_o = sym_q;

  // reconstructed pixels to the packer and the line buffer
  wire px_source_valid;
  wire [PX_X_W-1:0] px_source_x;
  wire [PX_COUNT_W-1:0] px_source_count;
  wire [PX_W-1:0] px_source_value;
  wire [PX_PER_WORD-1:0] px_source_mask;

  assign px_source_valid = recon_valid || fill_valid || ri_recon_valid;
  assign px_source_x = recon_valid ? recon_x : (fill_valid ? fill_x : ri_x_q);
  assign px_source_count = fill_valid ? fill_count : {{(PX_COUNT_W - 1) {1'b0}}, 1'b1};
  assign px_source_value = recon_valid ? recon_value : (fill_valid ? fill_value : ri_recon_value);
  assign px_source_mask = ~({PX_PER_WORD{1'b1}} << px_source_count) << px_source_x[POS_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      px_valid_q <= 1'b0;
      lb_wr_en_o <= 1'b0;
    end else begin
      if (advance) begin
        px_valid_q <= px_source_valid;
      end else if (pack_px_ready_i) begin
        px_valid_q <= 1'b0;
      end
      lb_wr_en_o <= advance && px_source_valid;
    end
  end

  always @(posedge clk_i) begin
    if (advance && px_source_valid) begin
      px_count_q <= px_source_count;
      px_data_q <= {PX_PER_WORD{px_source_value}};
      lb_wr_word_o <= px_source_x[PX_X_W-1:POS_W];
      lb_wr_mask_o <= px_source_mask;
      lb_wr_data_o <= {PX_PER_WORD{px_source_value}};
    end
  end

  assign ctx_px_valid_o = px_valid_q;
  assign ctx_px_count_o = px_count_q;
  assign ctx_px_data_o = px_data_q;
  assign ctx_busy_o = (seq_q != SEQ_IDLE) || result_pending_q || sym_valid_q || px_valid_q;

endmodule
