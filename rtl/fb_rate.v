module fb_rate #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    enc_start_i,
    ctx_near_req_i,
    ctx_near_parity_i,
    rate_near_ack_o,
    rate_near_o,
    pack_line_done_i,
    pack_line_bits_i,
    pack_line_parity_i,
    pack_store_beats_i
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  localparam integer FILL_W = 20;
  localparam [FILL_W-1:0] FILL_MAX = {FILL_W{1'b1}};

  input wire clk_i;
  input wire rst_ni;

  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire enc_start_i;

  input wire [LANES-1:0] ctx_near_req_i;
  input wire [LANES-1:0] ctx_near_parity_i;
  output wire [LANES-1:0] rate_near_ack_o;
  output wire [LANES*NEAR_W-1:0] rate_near_o;

  input wire [LANES-1:0] pack_line_done_i;
  input wire [LANES*PKT_LEN_W-1:0] pack_line_bits_i;
  input wire [LANES-1:0] pack_line_parity_i;
  input wire [LANES*STORE_BEATS_W-1:0] pack_store_beats_i;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire request_parity;
      wire locked;
      wire [NEAR_W-1:0] ceiling;
      wire rate_enable;
      wire [EC_RATE_THRESH_W-1:0] fill_low;
      wire [EC_RATE_THRESH_W-1:0] fill_high;
      wire [EC_WATERMARK_W-1:0] watermark;
      wire [STORE_BEATS_W-1:0] store_beats;
      wire answer;
      wire step_up;
      wire step_down;
      reg [NEAR_W-1:0] near_q;
      reg ack_q;
      reg [NEAR_W-1:0] near_out_q;
      reg [NEAR_W-1:0] near_stepped;
      reg [NEAR_W-1:0] near_answer;
      reg [FILL_W-1:0] fill_q;

      // settings of the requested line's frame
      assign request_parity = ctx_near_parity_i[lane];
      assign locked = enc_cfg_i[request_parity*ENC_CFG_W+EC_LOCK_LSB+lane];
      assign ceiling = enc_cfg_i[request_parity*ENC_CFG_W+EC_CEIL_LSB+:NEAR_W];
      assign rate_enable = enc_cfg_i[request_parity*ENC_CFG_W+EC_RATE_EN_BIT];
      assign fill_low = enc_cfg_i[request_parity*ENC_CFG_W+EC_RATE_LO_LSB+:EC_RATE_THRESH_W];
      assign fill_high = enc_cfg_i[request_parity*ENC_CFG_W+EC_RATE_HI_LSB+:EC_RATE_THRESH_W];
      assign watermark = enc_cfg_i[request_parity*ENC_CFG_W+EC_WATERMARK_LSB+:EC_WATERMARK_W];
      assign store_beats = pack_store_beats_i[lane*STORE_BEATS_W+:STORE_BEATS_W];

      // one step a line, never above the ceiling
      assign step_up = (fill_q > {{(FILL_W - EC_RATE_THRESH_W) {1'b0}}, fill_high}) ||
          (store_beats > watermark);
      assign step_down = (fill_q < {{(FILL_W - EC_RATE_THRESH_W) {1'b0}}, fill_low}) &&
          (store_beats < watermark);

      always @(*) begin
        near_stepped = near_q;
        if (step_up && near_q != NEAR_MAX[NEAR_W-1:0]) begin
          near_stepped = near_q + 1'b1;
        end else if (!step_up && step_down && near_q != {NEAR_W{1'b0}}) begin
          near_stepped = near_q - 1'b1;
        end
        if (near_stepped > ceiling) begin
          near_stepped = ceiling;
        end
        if (locked) begin
          near_answer = {NEAR_W{1'b0}};
        end else if (!rate_enable) begin
          near_answer = ceiling;
        end else begin
          near_answer = near_stepped;
        end
      end

      // the request is held until the ack, so no answer in the cycle of an ack
      assign answer = ctx_near_req_i[lane] && !ack_q;
      assign rate_near_ack_o[lane] = ack_q;
      assign rate_near_o[lane*NEAR_W+:NEAR_W] = near_out_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ack_q <= 1'b0;
          near_out_q <= {NEAR_W{1'b0}};
          near_q <= {NEAR_W{1'b0}};
        end else begin
          ack_q <= answer;
          if (answer) begin
            near_out_q <= near_answer;
          end
          if (enc_start_i) begin
            near_q <= {NEAR_W{1'b0}};
          end else if (answer) begin
            if (!locked && rate_enable) begin
              near_q <= near_stepped;
            end
          end
        end
      end

      // virtual buffer, never below zero
      wire line_parity;
      wire [EC_BUDGET_W-1:0] budget;
      wire [FILL_W:0] fill_added;
      wire [FILL_W:0] fill_drained;

      assign line_parity = pack_line_parity_i[lane];
      assign budget = enc_cfg_i[line_parity*ENC_CFG_W+EC_BUDGET_LSB+:EC_BUDGET_W];
      assign fill_added = {1'b0, fill_q} +
          {{(FILL_W + 1 - PKT_LEN_W) {1'b0}}, pack_line_bits_i[lane*PKT_LEN_W+:PKT_LEN_W]};
      assign fill_drained = fill_added - {{(FILL_W + 1 - EC_BUDGET_W) {1'b0}}, budget};

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fill_q <= {FILL_W{1'b0}};
        end else if (enc_start_i) begin
          fill_q <= {FILL_W{1'b0}};
        end else if (pack_line_done_i[lane]) begin
          if (fill_added < {{(FILL_W + 1 - EC_BUDGET_W) {1'b0}}, budget}) begin
            fill_q <= {FILL_W{1'b0}};
          end else if (fill_drained[FILL_W]) begin
            fill_q <= FILL_MAX;
          end else begin
            fill_q <= fill_drained[FILL_W-1:0];
          end
        end
      end
    end
  endgenerate

endmodule
