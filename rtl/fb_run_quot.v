module fb_run_quot #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    load_i,
    type_i,
    negative_i,
    ix_i,
    ix_res_i,
    same_i,
    same_res_i,
    above_i,
    above_res_i,
    near_i,
    inverse_i,
    range_i,
    range_scaled_i,
    half_scaled_i,
    err_scaled_i,
    quotient_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer RES_W = MOD_W + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer RANGE_W = MAX_BITS + 1;

  input wire clk_i;
  input wire load_i;
  input wire type_i;
  input wire negative_i;
  input wire [PX_W-1:0] ix_i;
  input wire [MOD_W-1:0] ix_res_i;
  input wire [PX_W-1:0] same_i;
  input wire [MOD_W-1:0] same_res_i;
  input wire [PX_W-1:0] above_i;
  input wire [MOD_W-1:0] above_res_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [SCALED_W-1:0] inverse_i;
  input wire [RANGE_W-1:0] range_i;
  input wire [SCALED_W-2:0] range_scaled_i;
  input wire [SCALED_W-2:0] half_scaled_i;
  input wire [SCALED_W-1:0] err_scaled_i;
  output wire [SCALED_W-1:0] quotient_o;

  // the scaled error is Ix - Px - offset with the sign applied, so its product with the odd
  // inverse is taken term by term from the registered pixels while the reconstruction is
  // formed, and only the sum of the terms is left to the cycle that codes the symbol. Px is
  // Ra or Rb by the interruption type, which picks among the products last because it
  // leaves its register late
  function [NEAR_W:0] offset_of;
    input [MOD_W-1:0] pixel_res;
    input [MOD_W-1:0] pred_res;
    input [NEAR_W-1:0] near;
    reg signed [RES_W-1:0] modulus;
    reg signed [RES_W-1:0] res_diff;
    reg signed [RES_W-1:0] res_wrapped;
    reg low;
    begin
      modulus = {1'b0, near, 1'b1};
      res_diff = $signed({1'b0, pixel_res}) - $signed({1'b0, pred_res});
      res_wrapped = (res_diff < 0) ? (res_diff + modulus) : res_diff;
      low = res_wrapped > $signed({2'b00, near});
      offset_of = {low, low ? (modulus[NEAR_W-1:0] - res_wrapped[NEAR_W-1:0]) :
          res_wrapped[NEAR_W-1:0]};
    end
  endfunction

  // sum of shifted copies of the inverse, written out so that only the offset's own bits are
  // added
  function [SCALED_W-1:0] narrow_product;
    input [NEAR_W-1:0] size;
    input [SCALED_W-1:0] inverse;
    integer bit_index;
    begin
      narrow_product = {SCALED_W{1'b0}};
      for (bit_index = 0; bit_index < NEAR_W; bit_index = bit_index + 1) begin
        if (size[bit_index]) begin
          narrow_product = narrow_product + (inverse << bit_index);
        end
      end
    end
  endfunction

  // offsets of the reconstruction from Ix, as in the shared quantizer, with their sign kept
  // apart; their size is at most NEAR, so only narrow products are formed
  wire [NEAR_W:0] offset_same;
  wire [NEAR_W:0] offset_above;
  wire [SCALED_W-1:0] offset_same_term;
  wire [SCALED_W-1:0] offset_above_term;

  assign offset_same = offset_of(ix_res_i, same_res_i, near_i);
  assign offset_above = offset_of(ix_res_i, above_res_i, near_i);
  assign offset_same_term = narrow_product(offset_same[NEAR_W-1:0], inverse_i);
  assign offset_above_term = narrow_product(offset_above[NEAR_W-1:0], inverse_i);

  // pixel terms, each held in its own register, so that the choices below act on registers
  // and cannot be moved ahead of the products
  wire [SCALED_W-1:0] ix_term;
  wire [SCALED_W-1:0] same_term;
  wire [SCALED_W-1:0] above_term;

  assign ix_term = {2'b00, ix_i} * inverse_i;
  assign same_term = {2'b00, same_i} * inverse_i;
  assign above_term = {2'b00, above_i} * inverse_i;

  reg [SCALED_W-1:0] ix_q;
  reg [SCALED_W-1:0] same_q;
  reg [SCALED_W-1:0] above_q;
  reg [SCALED_W-1:0] offset_same_q;
  reg [SCALED_W-1:0] offset_above_q;
  reg offset_same_low_q;
  reg offset_above_low_q;

  // the reduction modulo the range adds or takes away the scaled range, which is the range
  // itself in the quotient. The bound below which the error is raised is a line constant, kept
  // in a register of its own, so that only two compares of the registered error remain
  reg [SCALED_W-1:0] err_scaled_q;
  reg signed [SCALED_W-1:0] low_value_q;

  always @(posedge clk_i) begin
    low_value_q <= $signed({1'b0, half_scaled_i}) - $signed({1'b0, range_scaled_i});
  end

  always @(posedge clk_i) begin
    if (load_i) begin
      ix_q <= ix_term;
      same_q <= same_term;
      above_q <= above_term;
      offset_same_q <= offset_same_term;
      offset_above_q <= offset_above_term;
      offset_same_low_q <= offset_same[NEAR_W];
      offset_above_low_q <= offset_above[NEAR_W];
      err_scaled_q <= err_scaled_i;
    end
  end

  // a negative error swaps Ix and Px, and only type 0 can be negative. The offset is taken
  // away from Ix - Px, or added where it is negative or the sign turns the difference round
  wire [SCALED_W-1:0] plus_term;
  wire [SCALED_W-1:0] minus_term;
  wire [SCALED_W-1:0] offset_term;
  wire offset_add;

  assign plus_term = negative_i ? above_q : ix_q;
  assign minus_term = negative_i ? ix_q : (type_i ? same_q : above_q);
  assign offset_term = type_i ? offset_same_q : offset_above_q;
  assign offset_add = (type_i ? offset_same_low_q : offset_above_low_q) ^ negative_i;

  wire signed [SCALED_W-1:0] error;
  wire raise;
  wire lower;
  wire [SCALED_W-1:0] range_wide;
  wire [SCALED_W-1:0] correction;

  assign error = err_scaled_q;
  assign raise = (error < 0) && (error < low_value_q);
  assign lower = (error >= 0) && (error >= $signed({1'b0, half_scaled_i}));
  assign range_wide = {{(SCALED_W - RANGE_W) {1'b0}}, range_i};
  assign correction = raise ? range_wide : (lower ? (~range_wide + 1'b1) : {SCALED_W{1'b0}});
  assign quotient_o = plus_term - minus_term + (offset_add ? offset_term : (~offset_term + 1'b1)) +
      correction;

endmodule
