module fb_resid_ref #(
    parameter integer VALUE_W = 16,
    parameter integer SIGNED  = 0
) (
    value_i,
    near_i,
    res_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer STEPS = $clog2(VALUE_W);
  localparam integer SUM_W = MOD_W + STEPS + 1;
  localparam integer MULTIPLES = 1 << STEPS;

  input wire [VALUE_W-1:0] value_i;
  input wire [NEAR_W-1:0] near_i;
  output wire [MOD_W-1:0] res_o;

  wire [VALUE_W*MOD_W-1:0] weights;
  wire [(MULTIPLES-1)*SUM_W-1:0] multiples;

  fb_resid_table #(
      .VALUE_W(VALUE_W),
      .SIGNED (SIGNED)
  ) u_table (
      .near_i(near_i),
      .weights_o(weights),
      .multiples_o(multiples)
  );

  fb_resid_sum #(
      .VALUE_W(VALUE_W)
  ) u_sum (
      .value_i(value_i),
      .weights_i(weights),
      .multiples_i(multiples),
      .res_o(res_o)
  );

endmodule
