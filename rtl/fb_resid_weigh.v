module fb_resid_weigh #(
    parameter integer VALUE_W = 16
) (
    value_i,
    weights_i,
    sum_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer STEPS = $clog2(VALUE_W);
  localparam integer SUM_W = MOD_W + STEPS + 1;

  input wire [VALUE_W-1:0] value_i;
  input wire [VALUE_W*MOD_W-1:0] weights_i;
  output reg [SUM_W-1:0] sum_o;

  integer index;

  // each set bit adds its weight, which is 2^i mod (2 * NEAR + 1) or for a sign bit its negative
  always @(*) begin
    sum_o = {SUM_W{1'b0}};
    for (index = 0; index < VALUE_W; index = index + 1) begin
      if (value_i[index]) begin
        sum_o = sum_o + {{(SUM_W - MOD_W) {1'b0}}, weights_i[index*MOD_W+:MOD_W]};
      end
    end
  end

endmodule
