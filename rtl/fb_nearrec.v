module fb_nearrec #(
    parameter integer MAX_BITS = 16
) (
    px_i,
    err_scaled_i,
    negative_i,
    near_i,
    maxval_i,
    range_scaled_i,
    rx_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer SUM_W = SCALED_W + 1;

  input wire [PX_W-1:0] px_i;
  input wire [SCALED_W-1:0] err_scaled_i;
  input wire negative_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  output wire [PX_W-1:0] rx_o;

  wire signed [SUM_W-1:0] px_wide;
  wire signed [SUM_W-1:0] step;
  wire signed [SUM_W-1:0] near;
  wire signed [SUM_W-1:0] maxval_wide;
  wire signed [SUM_W-1:0] range_wide;
  wire signed [SUM_W-1:0] raw;
  wire signed [SUM_W-1:0] wrapped;

  assign px_wide = {3'b000, px_i};
  assign step = {err_scaled_i[SCALED_W-1], err_scaled_i};
  assign near = {{(SUM_W - NEAR_W) {1'b0}}, near_i};
  assign maxval_wide = {3'b000, maxval_i};
  assign range_wide = {1'b0, range_scaled_i};

  assign raw = negative_i ? (px_wide - step) : (px_wide + step);
  assign wrapped = (raw < -near) ? (raw + range_wide) :
      ((raw > maxval_wide + near) ? (raw - range_wide) : raw);
  assign rx_o = (wrapped < 0) ? {PX_W{1'b0}} :
      ((wrapped > maxval_wide) ? maxval_i : wrapped[PX_W-1:0]);

endmodule
