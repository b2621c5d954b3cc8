module fb_resid_table #(
    parameter integer VALUE_W = 16,
    parameter integer SIGNED  = 0
) (
    near_i,
    weights_o,
    multiples_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer NEARS = NEAR_MAX + 1;
  localparam integer STEPS = $clog2(VALUE_W);
  localparam integer SUM_W = MOD_W + STEPS + 1;
  localparam integer MULTIPLES = 1 << STEPS;

  input wire [NEAR_W-1:0] near_i;
  output wire [VALUE_W*MOD_W-1:0] weights_o;
  output wire [(MULTIPLES-1)*SUM_W-1:0] multiples_o;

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

  wire [  VALUE_W*MOD_W-1:0] weight_table  [0:NEARS-1];
  wire [(MULTIPLES-1)*SUM_W-1:0] multiple_table[0:NEARS-1];

  genvar near_index;
  genvar bit_index;
  genvar multiple_index;
  generate
    for (near_index = 0; near_index < NEARS; near_index = near_index + 1) begin : g_near
      for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin : g_bit
        assign weight_table[near_index][bit_index*MOD_W+:MOD_W] = bit_weight(near_index, bit_index);
      end
      // multiples 1 to MULTIPLES - 1 of the modulus
      for (
          multiple_index = 1; multiple_index < MULTIPLES; multiple_index = multiple_index + 1
      ) begin : g_multiple
        localparam integer MULTIPLE = multiple_index * (2 * near_index + 1);
        assign multiple_table[near_index][(multiple_index-1)*SUM_W+:SUM_W] = MULTIPLE[SUM_W-1:0];
      end
    end
  endgenerate

  assign weights_o   = weight_table[near_i];
  assign multiples_o = multiple_table[near_i];

endmodule
