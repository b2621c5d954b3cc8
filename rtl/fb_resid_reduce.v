module fb_resid_reduce #(
    parameter integer VALUE_W = 16
) (
    sum_i,
    multiples_i,
    res_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer STEPS = $clog2(VALUE_W);
  localparam integer SUM_W = MOD_W + STEPS + 1;
  localparam integer MULTIPLES = 1 << STEPS;

  input wire [SUM_W-1:0] sum_i;
  input wire [(MULTIPLES-1)*SUM_W-1:0] multiples_i;
  output wire [MOD_W-1:0] res_o;

  reg [MOD_W-1:0] below;
  reg [MULTIPLES:0] reached;
  integer index;

  // the sum of weights is below VALUE_W times the modulus: all multiples are compared at once,
  // and the compares form a thermometer, so the largest multiple reached is picked one-hot
  always @(*) begin
    reached = {(MULTIPLES + 1) {1'b0}};
    for (index = 1; index < MULTIPLES; index = index + 1) begin
      reached[index] = (sum_i >= multiples_i[(index-1)*SUM_W+:SUM_W]);
    end
    below = {MOD_W{1'b0}};
    for (index = 1; index < MULTIPLES; index = index + 1) begin
      if (reached[index] && !reached[index+1]) begin
        below = below | multiples_i[(index-1)*SUM_W+:MOD_W];
      end
    end
  end

  // the difference is below the modulus, so five bits of each side suffice
  assign res_o = sum_i[MOD_W-1:0] - below;

endmodule
