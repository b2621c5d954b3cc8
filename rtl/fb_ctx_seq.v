module fb_ctx_seq #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    lb_line_valid_i,
    lb_line_frame_i,
    lb_line_num_i,
    lb_line_last_i,
    lb_line_comp_i,
    lb_line_start_o,
    lb_line_xform_o,
    lb_line_start_comp_o,
    lb_line_words_o,
    lb_line_done_o,
    pack_half_free_i,
    ctx_half_claim_o,
    pack_line_done_i,
    pack_line_raw_i,
    rate_near_req_o,
    rate_near_parity_o,
    rate_near_ack_i,
    rate_near_i,
    advance_i,
    window_ready_i,
    px_valid_i,
    walked_i,
    p0_i,
    line_start_o,
    head_o,
    code_o,
    head_symbol_o,
    eol_symbol_o,
    line_sym_o,
    words_o,
    near_o,
    band_o,
    comp_o,
    xform_o,
    p0_o,
    t1_o,
    t2_o,
    t3_o,
    maxval_o,
    maxval_res_o,
    range_scaled_o,
    half_scaled_o,
    range_o,
    inverse_o,
    clear_o,
    clear_bits_o,
    clear_near_o,
    busy_o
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
  localparam integer LANE_SHIFT = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer FACTOR_W = 5;
  localparam integer RES_STEPS = $clog2(MAX_BITS);
  localparam integer MAXVAL_WEIGHTS_W = MAX_BITS * MOD_W;
  localparam integer MAXVAL_SUM_W = MOD_W + RES_STEPS + 1;
  localparam integer MAXVAL_MULTIPLES_W = ((1 << RES_STEPS) - 1) * MAXVAL_SUM_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire lb_line_valid_i;
  input wire [FRAME_W-1:0] lb_line_frame_i;
  input wire [LINE_W-1:0] lb_line_num_i;
  input wire lb_line_last_i;
  input wire [COMP_W-1:0] lb_line_comp_i;
  output reg lb_line_start_o;
  output reg lb_line_xform_o;
  output reg [COMP_W-1:0] lb_line_start_comp_o;
  output reg [WORDS_W-1:0] lb_line_words_o;
  output reg lb_line_done_o;
  input wire pack_half_free_i;
  output reg ctx_half_claim_o;
  input wire pack_line_done_i;
  input wire pack_line_raw_i;
  output reg rate_near_req_o;
  output reg rate_near_parity_o;
  input wire rate_near_ack_i;
  input wire [NEAR_W-1:0] rate_near_i;
  input wire advance_i;
  input wire window_ready_i;
  input wire px_valid_i;
  input wire walked_i;
  input wire [PX_W-1:0] p0_i;
  output wire line_start_o;
  output wire head_o;
  output wire code_o;
  output wire head_symbol_o;
  output wire eol_symbol_o;
  output reg [SYM_W-1:0] line_sym_o;
  output wire [WORDS_W-1:0] words_o;
  output wire [NEAR_W-1:0] near_o;
  output wire band_o;
  output wire [COMP_W-1:0] comp_o;
  output wire xform_o;
  output wire [PX_W-1:0] p0_o;
  output wire [THRESH_W-1:0] t1_o;
  output wire [THRESH_W-1:0] t2_o;
  output wire [THRESH_W-1:0] t3_o;
  output wire [PX_W-1:0] maxval_o;
  output wire [MOD_W-1:0] maxval_res_o;
  output wire [SCALED_W-1:0] range_scaled_o;
  output wire [SCALED_W-1:0] half_scaled_o;
  output wire [RANGE_W-1:0] range_o;
  output wire [SCALED_W-1:0] inverse_o;
  output wire clear_o;
  output wire [BITS_W-1:0] clear_bits_o;
  output wire [NEAR_W-1:0] clear_near_o;
  output wire busy_o;

  // component and mode of a color line in the line symbol's spare bits
  localparam integer LINE_COMP_LSB = SYM_LAST_BIT + 1;
  localparam integer LINE_MODE_LSB = LINE_COMP_LSB + COMP_W;

  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_HEAD = 3'd1;
  localparam [2:0] SEQ_CODE = 3'd2;
  localparam [2:0] SEQ_EOL = 3'd3;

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

  // the mode field exists once the configuration copy carries it
  wire [MODE_W-1:0] cfg_mode;
  wire [COMP_W-1:0] line_comp;

  generate
    if ((COLOR != 0) && (ENC_CFG_W >= EC_MODE_LSB + MODE_W)) begin : g_mode
      assign cfg_mode  = cfg_now[EC_MODE_LSB+:MODE_W];
      assign line_comp = (cfg_mode == MODE_GRAY) ? {COMP_W{1'b0}} : lb_line_comp_i;
    end else begin : g_gray
      assign cfg_mode  = MODE_GRAY;
      assign line_comp = {COMP_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire comp_unused;
      assign comp_unused = ^lb_line_comp_i;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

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

  // line state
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
  reg [COMP_W-1:0] comp_q;
  reg [MODE_W-1:0] mode_q;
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
  wire head_symbol;
  wire eol_symbol;
  wire first_comp;
  wire line_band;

  // the next line starts while the packer still decides on the last one; only its line symbol
  // and its first context read wait for the result
  // components 1 and 2 of a stripe-line keep the NEAR and band of its component 0
  assign first_comp = (line_comp == {COMP_W{1'b0}});
  assign near_ready = !first_comp || near_valid_q || (rate_near_req_o && rate_near_ack_i);
  assign near_now = !first_comp ? near_q : (near_valid_q ? near_next_q : rate_near_i);
  assign raw_now = pack_line_done_i && pack_line_raw_i;
  assign line_start = (seq_q == SEQ_IDLE) && lb_line_valid_i && near_ready && pack_half_free_i;
  assign line_band = (lb_line_num_i == {LINE_W{1'b0}}) ||
      ((cfg_restart != {RESTART_W{1'b0}}) && (band_lines_q >= cfg_restart));
  assign band_now = first_comp ? line_band : band_q;
  assign stripe_width = cfg_width >> LANE_SHIFT;
  assign head_symbol = (seq_q == SEQ_HEAD) && window_ready_i && !result_pending_q;
  assign eol_symbol = (seq_q == SEQ_EOL) && !px_valid_i;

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
      end else if (!rate_near_req_o && !near_valid_q && lb_line_valid_i && first_comp &&
                   (seq_q == SEQ_IDLE)) begin
        rate_near_req_o <= 1'b1;
        rate_near_parity_o <= lb_line_frame_i[0];
      end
      if (line_start) begin
        near_valid_q <= 1'b0;
      end
    end
  end

  // line sequencer
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SEQ_IDLE;
      result_pending_q <= 1'b0;
      previous_raw_q <= 1'b0;
      band_lines_q <= {RESTART_W{1'b0}};
      lb_line_start_o <= 1'b0;
      lb_line_xform_o <= 1'b0;
      lb_line_start_comp_o <= {COMP_W{1'b0}};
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
            lb_line_xform_o <= (cfg_mode == MODE_XFORM);
            lb_line_start_comp_o <= line_comp;
            ctx_half_claim_o <= 1'b1;
            previous_raw_q <= 1'b0;
            if (first_comp) begin
              band_lines_q <= line_band ? {{(RESTART_W - 1) {1'b0}}, 1'b1} :
                  ((band_lines_q == {RESTART_W{1'b1}}) ? band_lines_q : (band_lines_q + 1'b1));
            end
          end
        end
        SEQ_HEAD: begin
          if (advance_i && head_symbol) begin
            seq_q <= SEQ_CODE;
          end
        end
        SEQ_CODE: begin
          if (walked_i) begin
            seq_q <= SEQ_EOL;
          end
        end
        SEQ_EOL: begin
          if (advance_i && eol_symbol) begin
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
      // a color frame ends with component 2 of its last line
      last_line_q <= lb_line_last_i && ((cfg_mode == MODE_GRAY) || (line_comp == 2'd2));
      band_q <= band_now;
      comp_q <= line_comp;
      mode_q <= cfg_mode;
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
      p0_q <= p0_i;
    end
  end

  // line constants, registered, so they settle during the line head; the residue of MAXVAL
  // reads the weights and multiples of the line's NEAR from its own registers
  wire [PX_W-1:0] maxval_now;
  wire [MOD_W-1:0] unused_mod;
  wire [RANGE_W-1:0] range_now;
  wire [RANGE_W-1:0] unused_range_half;
  wire [SCALED_W-1:0] range_scaled_now;
  wire [SCALED_W-1:0] half_scaled_now;
  wire [GOLOMB_K_W-1:0] unused_qbpp;
  wire [TOKEN_LEN_W-1:0] unused_limit;
  wire [CTX_A_W-1:0] unused_init_a;
  wire [SCALED_W-1:0] inverse_now;
  wire [MOD_W-1:0] maxval_res_now;
  (* keep *) reg [MAXVAL_WEIGHTS_W-1:0] maxval_weights_q;
  (* keep *) reg [MAXVAL_MULTIPLES_W-1:0] maxval_multiples_q;
  wire [MAXVAL_WEIGHTS_W-1:0] maxval_weights;
  wire [MAXVAL_MULTIPLES_W-1:0] maxval_multiples;
  reg [PX_W-1:0] maxval_q;
  reg [MOD_W-1:0] maxval_res_q;
  reg [SCALED_W-1:0] range_scaled_q;
  reg [SCALED_W-1:0] half_scaled_q;
  reg [RANGE_W-1:0] range_q;
  reg [SCALED_W-1:0] inverse_q;

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(bits_q),
      .near_i(near_q),
      .maxval_o(maxval_now),
      .mod_o(unused_mod),
      .range_o(range_now),
      .range_half_o(unused_range_half),
      .range_scaled_o(range_scaled_now),
      .half_scaled_o(half_scaled_now),
      .qbpp_o(unused_qbpp),
      .limit_o(unused_limit),
      .init_a_o(unused_init_a),
      .inverse_o(inverse_now)
  );

  fb_resid_table #(
      .VALUE_W(PX_W)
  ) u_maxval_table (
      .near_i(near_q),
      .weights_o(maxval_weights),
      .multiples_o(maxval_multiples)
  );

  // the weights are summed in one cycle and reduced in the next, which the line head covers
  wire [MAXVAL_SUM_W-1:0] maxval_sum;
  reg [MAXVAL_SUM_W-1:0] maxval_sum_q;

  fb_resid_weigh #(
      .VALUE_W(PX_W)
  ) u_maxval_sum (
      .value_i(maxval_q),
      .weights_i(maxval_weights_q),
      .sum_o(maxval_sum)
  );

  fb_resid_reduce #(
      .VALUE_W(PX_W)
  ) u_maxval_res (
      .sum_i(maxval_sum_q),
      .multiples_i(maxval_multiples_q),
      .res_o(maxval_res_now)
  );

  always @(posedge clk_i) begin
    maxval_weights_q <= maxval_weights;
    maxval_multiples_q <= maxval_multiples;
    maxval_sum_q <= maxval_sum;
    maxval_q <= maxval_now;
    maxval_res_q <= maxval_res_now;
    range_scaled_q <= range_scaled_now;
    half_scaled_q <= half_scaled_now;
    range_q <= range_now;
    inverse_q <= inverse_now;
  end

  // context store, cleared at a band start, after a raw line, and at a line that follows one;
  // a raw result that comes after the next line started clears with that line's NEAR
  wire clear_at_start;
  wire clear_after_raw;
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

  // line symbol
  always @(*) begin
    line_sym_o = {SYM_W{1'b0}};
    line_sym_o[SYM_TYPE_LSB+:SYM_TYPE_W] = SYM_LINE;
    line_sym_o[SYM_FRAME_LSB+:FRAME_W] = frame_q;
    line_sym_o[SYM_LINE_LSB+:LINE_W] = line_q;
    line_sym_o[SYM_NEAR_LSB+:NEAR_W] = near_q;
    line_sym_o[SYM_BAND_BIT] = band_q;
    line_sym_o[SYM_CTXRST_BIT] = ctx_reset_q;
    line_sym_o[SYM_P0_LSB+:PX_W] = p0_i;
    line_sym_o[SYM_LAST_BIT] = last_line_q;
    line_sym_o[LINE_COMP_LSB+:COMP_W] = comp_q;
    line_sym_o[LINE_MODE_LSB+:MODE_W] = mode_q;
  end

  assign line_start_o = line_start;
  assign head_o = (seq_q == SEQ_HEAD);
  assign code_o = (seq_q == SEQ_CODE);
  assign head_symbol_o = head_symbol;
  assign eol_symbol_o = eol_symbol;
  assign words_o = words_q;
  assign near_o = near_q;
  assign band_o = band_q;
  assign comp_o = comp_q;
  assign xform_o = (mode_q == MODE_XFORM) && (comp_q != {COMP_W{1'b0}});
  assign p0_o = p0_q;
  assign t1_o = t1_q;
  assign t2_o = t2_q;
  assign t3_o = t3_q;
  assign maxval_o = maxval_q;
  assign maxval_res_o = maxval_res_q;
  assign range_scaled_o = range_scaled_q;
  assign half_scaled_o = half_scaled_q;
  assign range_o = range_q;
  assign inverse_o = inverse_q;
  assign clear_o = clear_q;
  assign clear_bits_o = clear_bits_q;
  assign clear_near_o = clear_near_q;
  assign busy_o = (seq_q != SEQ_IDLE) || result_pending_q;

endmodule
