module fb_ctxbias #(
    parameter integer MAX_BITS = 16
) (
    err_scaled_i,
    range_scaled_i,
    half_scaled_i,
    dec_thr_i,
    inc_thr_i,
    c_i,
    step_down_o,
    step_up_o
);

  `include "fb_defs.vh"

  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer THR_W = CTX_B_W + 3;
  localparam integer CMP_W = SCALED_W + 2;
  localparam signed [CTX_C_W-1:0] C_MIN = -(1 << (CTX_C_W - 1));
  localparam signed [CTX_C_W-1:0] C_MAX = (1 << (CTX_C_W - 1)) - 1;

  input wire [SCALED_W-1:0] err_scaled_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [SCALED_W-1:0] half_scaled_i;
  input wire [THR_W-1:0] dec_thr_i;
  input wire [THR_W-1:0] inc_thr_i;
  input wire [CTX_C_W-1:0] c_i;
  output wire step_down_o;
  output wire step_up_o;

  wire signed [CMP_W-1:0] error;
  wire signed [CMP_W-1:0] range_value;
  wire signed [CMP_W-1:0] half_value;
  wire signed [CMP_W-1:0] dec_thr;
  wire signed [CMP_W-1:0] inc_thr;
  wire wraps_up;
  wire wraps_down;
  wire falls;
  wire rises;

  assign error = {{2{err_scaled_i[SCALED_W-1]}}, err_scaled_i};
  assign range_value = {2'b00, range_scaled_i};
  assign half_value = {2'b00, half_scaled_i};
  assign dec_thr = {{(CMP_W - THR_W) {dec_thr_i[THR_W-1]}}, dec_thr_i};
  assign inc_thr = {{(CMP_W - THR_W) {inc_thr_i[THR_W-1]}}, inc_thr_i};

  // the error arrives before modulo reduction; the reduction moves the thresholds instead,
  // so the compares do not wait for it
  assign wraps_up = error < (half_value - range_value);
  assign wraps_down = error >= half_value;
  assign falls = wraps_up ? (error <= dec_thr - range_value) :
      (wraps_down ? (error <= dec_thr + range_value) : (error <= dec_thr));
  assign rises = wraps_up ? (error >= inc_thr - range_value) :
      (wraps_down ? (error >= inc_thr + range_value) : (error >= inc_thr));

  // C saturates at its range, so the next C is C - 1, C or C + 1 as these say
  assign step_down_o = falls && ($signed(c_i) != C_MIN);
  assign step_up_o = !falls && rises && ($signed(c_i) != C_MAX);

endmodule
