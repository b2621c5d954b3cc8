module fb_resid #(
    parameter integer VALUE_W = 16,
    parameter integer SIGNED  = 0
) (
    value_i,
    near_i,
    res_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer NEARS = NEAR_MAX + 1;
  localparam integer STEPS = $clog2(VALUE_W);
  localparam integer SUM_W = MOD_W + STEPS + 1;

  input wire [VALUE_W-1:0] value_i;
  input wire [NEAR_W-1:0] near_i;
  output wire [MOD_W-1:0] res_o;

  // weight of bit i is 2^i mod (2 * NEAR + 1), the sign bit's is its negative
  function [MOD_W-1:0] bit_weight;
    input integer near;
    input integer position;
    reg [MOD_W:0] modulus;
    reg [MOD_W:0] power;
    integer step;
    begin
      modulus = {1'b0, near[NEAR_W-1:0], 1'b1};
      power   = (near == 0) ? {(MOD_W + 1) {1'b0}} : {{MOD_W{1'b0}}, 1'b1};
      for (step = 0; step < position; step = step + 1) begin
        power = power << 1;
        if (power >= modulus) begin
          power = power - modulus;
        end
      end
      if ((SIGNED != 0) && (position == VALUE_W - 1) && (power != {(MOD_W + 1) {1'b0}})) begin
        power = modulus - power;
      end
      bit_weight = power[MOD_W-1:0];
    end
  endfunction

  localparam integer MULTIPLES = 1 << STEPS;

  wire [  VALUE_W*MOD_W-1:0] weight_table  [0:NEARS-1];
  wire [  VALUE_W*MOD_W-1:0] weights;
  wire [MULTIPLES*SUM_W-1:0] multiple_table[0:NEARS-1];
  wire [MULTIPLES*SUM_W-1:0] multiples;

  genvar near_index;
  genvar bit_index;
  genvar multiple_index;
  generate
    for (near_index = 0; near_index < NEARS; near_index = near_index + 1) begin : g_near
      for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin : g_bit
        assign weight_table[near_index][bit_index*MOD_W+:MOD_W] = bit_weight(near_index, bit_index);
      end
      for (
          multiple_index = 0; multiple_index < MULTIPLES; multiple_index = multiple_index + 1
      ) begin : g_multiple
        localparam integer MULTIPLE = multiple_index * (2 * near_index + 1);
        assign multiple_table[near_index][multiple_index*SUM_W+:SUM_W] = MULTIPLE[SUM_W-1:0];
      end
    end
  endgenerate

  assign weights   = weight_table[near_i];
  assign multiples = multiple_table[near_i];

  reg [SUM_W-1:0] sum;
  reg [MOD_W-1:0] below;
  reg [MULTIPLES:0] reached;
  integer index;

  // the sum of weights is below VALUE_W times the modulus: all multiples are compared at once,
  // and the compares form a thermometer, so the largest multiple reached is picked one-hot
  always @(*) begin
    sum = {SUM_W{1'b0}};
    for (index = 0; index < VALUE_W; index = index + 1) begin
      if (value_i[index]) begin
        sum = sum + {{(SUM_W - MOD_W) {1'b0}}, weights[index*MOD_W+:MOD_W]};
      end
    end
    reached = {(MULTIPLES + 1) {1'b0}};
    for (index = 1; index < MULTIPLES; index = index + 1) begin
      reached[index] = (sum >= multiples[index*SUM_W+:SUM_W]);
    end
    below = {MOD_W{1'b0}};
    for (index = 1; index < MULTIPLES; index = index + 1) begin
      if (reached[index] && !reached[index+1]) begin
        below = below | multiples[index*SUM_W+:MOD_W];
      end
    end
  end

  // the difference is below the modulus, so five bits of each side suffice
  assign res_o = sum[MOD_W-1:0] - below;

endmodule
