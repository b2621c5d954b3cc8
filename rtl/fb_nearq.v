module fb_nearq #(
    parameter integer MAX_BITS = 16
) (
    ix_i,
    ix_res_i,
    px_i,
    px_res_i,
    negative_i,
    near_i,
    maxval_i,
    maxval_res_i,
    rx_o,
    rx_res_o,
    err_scaled_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer RES_W = MOD_W + 1;

  input wire [PX_W-1:0] ix_i;
  input wire [MOD_W-1:0] ix_res_i;
  input wire [PX_W-1:0] px_i;
  input wire [MOD_W-1:0] px_res_i;
  input wire negative_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [MOD_W-1:0] maxval_res_i;
  output wire [PX_W-1:0] rx_o;
  output wire [MOD_W-1:0] rx_res_o;
  output wire [SCALED_W-1:0] err_scaled_o;

  wire signed [RES_W-1:0] modulus;
  wire signed [RES_W-1:0] near;
  wire signed [RES_W-1:0] res_diff;
  wire signed [RES_W-1:0] res_wrapped;
  wire signed [RES_W-1:0] offset;
  wire signed [SCALED_W-1:0] offset_wide;
  wire signed [SCALED_W-1:0] ix_wide;
  wire signed [SCALED_W-1:0] px_wide;
  wire signed [SCALED_W-1:0] maxval_wide;
  wire signed [SCALED_W-1:0] rx_raw;
  wire signed [SCALED_W-1:0] error_step;
  wire signed [SCALED_W-1:0] error_step_negated;
  wire below;
  wire above;

  // the reconstruction is the value within NEAR of Ix that is congruent to Px
  assign modulus = {1'b0, near_i, 1'b1};
  assign near = {2'b00, near_i};
  assign res_diff = $signed({1'b0, ix_res_i}) - $signed({1'b0, px_res_i});
  assign res_wrapped = (res_diff < 0) ? (res_diff + modulus) : res_diff;
  assign offset = (res_wrapped > near) ? (res_wrapped - modulus) : res_wrapped;
  assign offset_wide = {{(SCALED_W - RES_W) {offset[RES_W-1]}}, offset};

  assign ix_wide = {2'b00, ix_i};
  assign px_wide = {2'b00, px_i};
  assign maxval_wide = {2'b00, maxval_i};
  assign rx_raw = ix_wide - offset_wide;
  assign below = rx_raw < 0;
  assign above = rx_raw > maxval_wide;

  assign rx_o = below ? {PX_W{1'b0}} : (above ? maxval_i : rx_raw[PX_W-1:0]);
  assign rx_res_o = below ? {MOD_W{1'b0}} : (above ? maxval_res_i : px_res_i);

  // quantized error times 2 * NEAR + 1, sign applied, before modulo reduction; both signs are
  // formed at once because the sign can arrive late
  assign error_step = ix_wide - px_wide - offset_wide;
  assign error_step_negated = px_wide + offset_wide - ix_wide;
  assign err_scaled_o = negative_i ? error_step_negated : error_step;

endmodule
