module fb_resid_sum #(
    parameter integer VALUE_W = 16
) (
    value_i,
    weights_i,
    multiples_i,
    res_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer STEPS = $clog2(VALUE_W);
  localparam integer SUM_W = MOD_W + STEPS + 1;
  localparam integer MULTIPLES = 1 << STEPS;

  input wire [VALUE_W-1:0] value_i;
  input wire [VALUE_W*MOD_W-1:0] weights_i;
  input wire [(MULTIPLES-1)*SUM_W-1:0] multiples_i;
  output wire [MOD_W-1:0] res_o;

  wire [SUM_W-1:0] sum;

  fb_resid_weigh #(
      .VALUE_W(VALUE_W)
  ) u_weigh (
      .value_i(value_i),
      .weights_i(weights_i),
      .sum_o(sum)
  );

  fb_resid_reduce #(
      .VALUE_W(VALUE_W)
  ) u_reduce (
      .sum_i(sum),
      .multiples_i(multiples_i),
      .res_o(res_o)
  );

endmodule
