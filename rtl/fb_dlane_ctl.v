module fb_dlane_ctl #(
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    xform_i,
    maxval_i,
    run_diff_i,
    fill_base_i,
    line_go_i,
    line_valid_i,
    raw_i,
    reset_i,
    sw_i,
    bits_i,
    line_close_i,
    fetch_ready_i,
    exhausted_i,
    window_i,
    words_taken_i,
    n_fire_i,
    n_ra0_i,
    d_fire_i,
    loop_run_i,
    loop_error_i,
    loop_done_i,
    loop_rx_i,
    run_overflow_i,
    run_consume_i,
    run_bits_i,
    fill_i,
    fill_mask_i,
    chunk_end_i,
    run_line_end_i,
    run_index_busy_i,
    target_x_i,
    ri_setup_i,
    ri_error_i,
    ri_length_i,
    ri_rx_i,
    line_start_o,
    ctx_clear_o,
    idle_o,
    decode_o,
    running_o,
    done_o,
    run_pair_o,
    fetch_active_o,
    pipe_o,
    ri_code_o,
    ri_fire_o,
    raw_pending_o,
    malformed_o,
    line_end_o,
    x_o,
    next_x_o,
    ra_o,
    consume_o,
    consume_bits_o,
    move_bits_o,
    lb_wr_en_o,
    lb_wr_word_o,
    lb_wr_mask_o,
    lb_wr_data_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer WORD_W = PX_PER_WORD * MAX_BITS;
  localparam integer ZEROS_W = 7;
  localparam integer POS_SUM_W = 8;
  localparam integer X_W = PX_X_W + 1;
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer NB_W = PX_W + XF;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_SLOT = 4'd1;
  localparam [3:0] S_REG = 4'd2;
  localparam [3:0] S_RUN = 4'd3;
  localparam [3:0] S_RI_CODE = 4'd5;
  localparam [3:0] S_RAW = 4'd6;
  localparam [3:0] S_DONE = 4'd7;
  localparam [3:0] S_RI_REC = 4'd10;

  input wire clk_i;
  input wire rst_ni;

  // run fill under the transform: the run value Ra' and component 0's word at the fill
  input wire xform_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [NB_W-1:0] run_diff_i;
  input wire [WORD_W-1:0] fill_base_i;

  // line constants and the line's start and close
  input wire line_go_i;
  input wire line_valid_i;
  input wire raw_i;
  input wire reset_i;
  input wire [X_W-1:0] sw_i;
  input wire [BITS_W-1:0] bits_i;
  input wire line_close_i;

  // bit fetch and row above
  input wire fetch_ready_i;
  input wire exhausted_i;
  input wire [BEAT_W-1:0] window_i;
  input wire words_taken_i;

  // regular pixels
  input wire n_fire_i;
  input wire [PX_W-1:0] n_ra0_i;
  input wire d_fire_i;
  input wire loop_run_i;
  input wire loop_error_i;
  input wire loop_done_i;
  input wire [PX_W-1:0] loop_rx_i;

  // run mode and run interruption
  input wire run_overflow_i;
  input wire run_consume_i;
  input wire [POS_SUM_W-1:0] run_bits_i;
  input wire fill_i;
  input wire [PX_PER_WORD-1:0] fill_mask_i;
  input wire [X_W-1:0] chunk_end_i;
  input wire run_line_end_i;
  input wire run_index_busy_i;
  input wire [X_W-1:0] target_x_i;
  input wire ri_setup_i;
  input wire ri_error_i;
  input wire [ZEROS_W-1:0] ri_length_i;
  input wire [PX_W-1:0] ri_rx_i;

  // state seen by the other stages
  output wire line_start_o;
  output reg ctx_clear_o;
  output wire idle_o;
  output wire decode_o;
  output wire running_o;
  output wire done_o;
  output wire run_pair_o;
  output wire fetch_active_o;
  output wire pipe_o;
  output wire ri_code_o;
  output wire ri_fire_o;
  output wire raw_pending_o;
  output wire malformed_o;
  output wire line_end_o;
  output wire [X_W-1:0] x_o;
  output wire [X_W-1:0] next_x_o;
  output wire [PX_W-1:0] ra_o;

  // bits taken from the window
  output reg consume_o;
  output reg [POS_SUM_W-1:0] consume_bits_o;
  output wire [POS_SUM_W-1:0] move_bits_o;

  // reconstructed pixels to the line buffer
  output reg lb_wr_en_o;
  output reg [WORD_ADDR_W-1:0] lb_wr_word_o;
  output reg [PX_PER_WORD-1:0] lb_wr_mask_o;
  output wire [WORD_W-1:0] lb_wr_data_o;

  reg [3:0] state_q;
  reg [X_W-1:0] x_q;
  reg [X_W-1:0] next_x_q;
  reg [PX_W-1:0] ra_q;
  reg error_q;
  reg raw_pending_q;

  wire ri_code;
  wire ri_fire;
  wire raw_fire;
  wire done_ready;

  assign line_start_o = (state_q == S_SLOT) && line_valid_i;
  assign idle_o = state_q == S_IDLE;
  assign decode_o = state_q == S_REG;
  assign running_o = state_q == S_RUN;
  assign done_o = state_q == S_DONE;
  assign run_pair_o = (state_q == S_REG) || (state_q == S_RUN);
  assign fetch_active_o = (state_q == S_REG) || (state_q == S_RUN) ||
      (state_q == S_RI_CODE) || (state_q == S_RI_REC) || (state_q == S_RAW);
  assign pipe_o = (state_q == S_REG) || (state_q == S_RI_CODE) || (state_q == S_RI_REC);

  assign ri_code = (state_q == S_RI_CODE) && fetch_ready_i;
  assign ri_fire = state_q == S_RI_REC;
  assign raw_fire = (state_q == S_RAW) && fetch_ready_i;
  assign ri_code_o = ri_code;
  assign ri_fire_o = ri_fire;

  assign x_o = x_q;
  assign next_x_o = next_x_q;
  assign ra_o = ra_q;
  assign raw_pending_o = raw_pending_q;

  // the context clear follows the line start by a cycle, before the first row read
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_clear_o <= 1'b0;
    end else begin
      ctx_clear_o <= line_start_o && reset_i;
    end
  end

  // raw lines: eight pixels of B bits a cycle
  wire [WORD_W-1:0] raw_word;

  genvar m;
  generate
    for (m = 0; m < PX_PER_WORD; m = m + 1) begin : g_raw
      wire [BEAT_W-1:0] aligned;
      assign aligned = window_i << (m * bits_i);
      assign raw_word[m*PX_W+:PX_W] = aligned[BEAT_W-1-:PX_W] >> (PX_W[BITS_W-1:0] - bits_i);
      wire unused_aligned;
      assign unused_aligned = ^aligned[BEAT_W-PX_W-1:0];
    end
  endgenerate

  // bit consumption
  always @(*) begin
    consume_o = 1'b0;
    consume_bits_o = {POS_SUM_W{1'b0}};
    case (state_q)
      S_REG: begin
        consume_o = run_consume_i;
        consume_bits_o = run_bits_i;
      end
      S_RUN: begin
        consume_o = run_consume_i;
        consume_bits_o = run_bits_i;
      end
      S_RI_CODE: begin
        consume_o = ri_code;
        consume_bits_o = {1'b0, ri_length_i};
      end
      S_RAW: begin
        consume_o = raw_fire;
        consume_bits_o = {bits_i, 3'b000};
      end
      default: begin
        consume_o = 1'b0;
      end
    endcase
  end

  // moves other than run symbols
  assign move_bits_o = (state_q == S_RI_CODE) ? {1'b0, ri_length_i} :
      ((state_q == S_RAW) ? {bits_i, 3'b000} : {POS_SUM_W{1'b0}});

  // line state machine

  // a payload that cannot be decoded ends the line as lost
  assign done_ready = words_taken_i && !run_index_busy_i;
  assign malformed_o = error_q || !exhausted_i;
  assign line_end_o = (state_q == S_DONE) && done_ready;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      raw_pending_q <= 1'b0;
      error_q <= 1'b0;
      x_q <= {X_W{1'b0}};
      next_x_q <= {X_W{1'b0}};
      lb_wr_en_o <= 1'b0;
    end else begin
      lb_wr_en_o <= 1'b0;

      case (state_q)
        S_IDLE: begin
          if (line_go_i) begin
            state_q <= S_SLOT;
          end
        end

        S_SLOT: begin
          if (line_start_o) begin
            raw_pending_q <= 1'b0;
            error_q <= 1'b0;
            x_q <= {X_W{1'b0}};
            next_x_q <= {X_W{1'b0}};
            state_q <= raw_i ? S_RAW : S_REG;
          end
        end

        S_REG: begin
          if (n_fire_i) begin
            next_x_q <= next_x_q + 1'b1;
          end
          if (d_fire_i) begin
            if (loop_run_i) begin
              if (run_overflow_i) begin
                error_q <= 1'b1;
                state_q <= S_DONE;
              end else if (ri_setup_i) begin
                next_x_q <= x_q + 1'b1;
                state_q  <= S_RI_CODE;
              end else begin
                state_q <= S_RUN;
              end
            end else begin
              lb_wr_en_o <= 1'b1;
              x_q <= x_q + 1'b1;
              if (loop_error_i) begin
                error_q <= 1'b1;
              end
              if (x_q == sw_i - 1'b1) begin
                state_q <= S_DONE;
              end
            end
          end
        end

        S_RUN: begin
          if (run_overflow_i) begin
            error_q <= 1'b1;
            state_q <= S_DONE;
          end
          if (fill_i) begin
            lb_wr_en_o <= 1'b1;
            x_q <= chunk_end_i;
          end
          if (run_line_end_i) begin
            state_q <= S_DONE;
          end
          if (ri_setup_i) begin
            next_x_q <= target_x_i + 1'b1;
            state_q  <= S_RI_CODE;
          end
        end

        S_RI_CODE: begin
          if (n_fire_i) begin
            next_x_q <= next_x_q + 1'b1;
          end
          if (ri_code) begin
            if (ri_error_i) begin
              error_q <= 1'b1;
            end
            state_q <= S_RI_REC;
          end
        end

        S_RI_REC: begin
          if (n_fire_i) begin
            next_x_q <= next_x_q + 1'b1;
          end
          lb_wr_en_o <= 1'b1;
          x_q <= x_q + 1'b1;
          state_q <= (x_q == sw_i - 1'b1) ? S_DONE : S_REG;
        end

        S_RAW: begin
          if (raw_fire) begin
            lb_wr_en_o <= 1'b1;
            x_q <= x_q + {{(X_W - 4) {1'b0}}, 4'd8};
            if (x_q + {{(X_W - 4) {1'b0}}, 4'd8} == sw_i) begin
              state_q <= S_DONE;
            end
          end
        end

        S_DONE: begin
          if (line_close_i) begin
            if (raw_i && !malformed_o) begin
              raw_pending_q <= 1'b1;
            end
            state_q <= S_IDLE;
          end
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // Ra loop register
  always @(posedge clk_i) begin
    if ((state_q == S_REG) && n_fire_i && (next_x_q == {X_W{1'b0}})) begin
      ra_q <= n_ra0_i;
    end else if (loop_done_i) begin
      ra_q <= loop_rx_i;
    end else if (ri_fire) begin
      ra_q <= ri_rx_i;
    end
  end

  // reconstructed pixel writes: one pixel value for every position of the mask, or a raw word
  reg [PX_W-1:0] wr_pixel_q;
  reg [WORD_W-1:0] wr_raw_word_q;
  reg wr_raw_q;
  wire fill_word;
  wire [WORD_W-1:0] fill_value;

  assign lb_wr_data_o = wr_raw_q ? wr_raw_word_q : {PX_PER_WORD{wr_pixel_q}};

  always @(posedge clk_i) begin
    wr_raw_q <= (state_q == S_RAW) || fill_word;
  end

  // under the transform each run pixel is clamp(Ra' + g(x), 0, MAXVAL), a word of its own
  genvar f;
  generate
    if (XF != 0) begin : g_fill
      assign fill_word = (state_q == S_RUN) && xform_i;
      for (f = 0; f < PX_PER_WORD; f = f + 1) begin : g_pixel
        wire [PX_W+1:0] sum;
        assign sum = {run_diff_i[NB_W-1], run_diff_i} + {2'b00, fill_base_i[f*PX_W+:PX_W]};
        assign fill_value[f*PX_W+:PX_W] = sum[PX_W+1] ? {PX_W{1'b0}} :
            ((sum[PX_W:0] > {1'b0, maxval_i}) ? maxval_i : sum[PX_W-1:0]);
      end
    end else begin : g_no_fill
      assign fill_word  = 1'b0;
      assign fill_value = {WORD_W{1'b0}};
      wire unused_fill;
      assign unused_fill = ^{xform_i, maxval_i, run_diff_i, fill_base_i};
    end
  endgenerate

  always @(posedge clk_i) begin
    lb_wr_word_o <= x_q[X_W-2:3];
    case (state_q)
      S_RUN: begin
        lb_wr_mask_o  <= fill_mask_i;
        wr_pixel_q    <= ra_q;
        wr_raw_word_q <= fill_value;
      end
      S_RI_REC: begin
        lb_wr_mask_o <= 8'd1 << x_q[2:0];
        wr_pixel_q   <= ri_rx_i;
      end
      S_RAW: begin
        lb_wr_mask_o  <= 8'hff;
        wr_raw_word_q <= raw_word;
      end
      default: begin
        lb_wr_mask_o <= 8'd1 << x_q[2:0];
        wr_pixel_q   <= loop_rx_i;
      end
    endcase
  end

endmodule
