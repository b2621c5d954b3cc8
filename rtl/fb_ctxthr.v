module fb_ctxthr (
    b_i,
    n_i,
    dec_thr_o,
    inc_thr_o
);

  `include "fb_defs.vh"

  localparam [CTX_N_W-1:0] RESET_COUNT = CTX_RESET[CTX_N_W-1:0];

  localparam integer THR_W = CTX_B_W + 3;
  localparam integer HALVED_DEC_VALUE = -(CTX_RESET + 1);
  localparam signed [THR_W-1:0] HALVED_DEC = HALVED_DEC_VALUE[THR_W-1:0];
  localparam signed [THR_W-1:0] ONE = 1;
  localparam signed [THR_W-1:0] TWO = 2;

  input wire [CTX_B_W-1:0] b_i;
  input wire [CTX_N_W-1:0] n_i;
  output wire [THR_W-1:0] dec_thr_o;
  output wire [THR_W-1:0] inc_thr_o;

  wire signed [THR_W-1:0] bias;
  wire signed [THR_W-1:0] count;
  wire halve;

  assign bias = {{(THR_W - CTX_B_W) {b_i[CTX_B_W-1]}}, b_i};
  assign count = {{(THR_W - CTX_N_W) {1'b0}}, n_i};
  assign halve = (n_i == RESET_COUNT);

  // thresholds on the scaled error: C falls when err <= dec, rises when err >= inc;
  // with halving, B/2 <= -(RESET/2 + 1) and B/2 > 0 become B <= -(RESET + 1) and B >= 2
  assign dec_thr_o = halve ? (HALVED_DEC - bias) : (-count - ONE - bias);
  assign inc_thr_o = halve ? (TWO - bias) : (ONE - bias);

endmodule
