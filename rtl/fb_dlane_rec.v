module fb_dlane_rec #(
    parameter integer MAX_BITS = 16
) (
    px_i,
    magnitude_i,
    subtract_i,
    near_i,
    maxval_i,
    range_scaled_i,
    rx_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer SUM_W = SCALED_W + 2;

  input wire [PX_W-1:0] px_i;
  input wire [SCALED_W-1:0] magnitude_i;
  input wire subtract_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  output reg [PX_W-1:0] rx_o;

  wire signed [SUM_W-1:0] px;
  wire signed [SUM_W-1:0] step;
  wire signed [SUM_W-1:0] range;
  wire signed [SUM_W-1:0] near;
  wire signed [SUM_W-1:0] maxval;
  wire signed [SUM_W-1:0] px_up;
  wire signed [SUM_W-1:0] px_down;
  wire signed [SUM_W-1:0] plain;
  wire signed [SUM_W-1:0] lifted;
  wire signed [SUM_W-1:0] lowered;
  wire wrap_up;
  wire wrap_down;

  assign px = {{(SUM_W - PX_W) {1'b0}}, px_i};
  assign step = {{(SUM_W - SCALED_W) {magnitude_i[SCALED_W-1]}}, magnitude_i};
  assign range = {{(SUM_W - SCALED_W) {1'b0}}, range_scaled_i};
  assign near = {{(SUM_W - NEAR_W) {1'b0}}, near_i};
  assign maxval = {{(SUM_W - PX_W) {1'b0}}, maxval_i};
  assign px_up = px + range;
  assign px_down = px - range;

  // the sum and both modulo wraps are formed side by side, then one is chosen and clamped, as the
  // reconstruction leaf does in sequence
  assign plain = subtract_i ? (px - step) : (px + step);
  assign lifted = subtract_i ? (px_up - step) : (px_up + step);
  assign lowered = subtract_i ? (px_down - step) : (px_down + step);

  assign wrap_up = plain < -near;
  assign wrap_down = plain > (maxval + near);

  always @(*) begin
    if (wrap_up) begin
      rx_o = (lifted < 0) ? {PX_W{1'b0}} : ((lifted > maxval) ? maxval_i : lifted[PX_W-1:0]);
    end else if (wrap_down) begin
      rx_o = (lowered < 0) ? {PX_W{1'b0}} : ((lowered > maxval) ? maxval_i : lowered[PX_W-1:0]);
    end else begin
      rx_o = (plain < 0) ? {PX_W{1'b0}} : ((plain > maxval) ? maxval_i : plain[PX_W-1:0]);
    end
  end

endmodule
