module fb_dlane_code #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    window_i,
    zeros_i,
    tail_i,
    near_i,
    qbpp_i,
    escape_zeros_i,
    escape_shift_i,
    too_long_o,
    half_o,
    odd_o,
    magnitude_o,
    product_o,
    product_minus_o,
    product_sum_o,
    product_carry_o
);

  `include "fb_defs.vh"

  localparam integer WIN_W = 64;
  localparam integer ZEROS_W = 7;
  localparam integer K_MAX = 16;
  localparam integer SLOTS = K_MAX + 2;
  localparam integer HALF_W = ERR_W - 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer SUM_W = SCALED_W + 2;

  input wire clk_i;
  input wire [WIN_W-1:0] window_i;
  input wire [ZEROS_W-1:0] zeros_i;
  input wire [K_MAX-1:0] tail_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [GOLOMB_K_W-1:0] qbpp_i;
  input wire [ZEROS_W-1:0] escape_zeros_i;
  input wire [ZEROS_W-1:0] escape_shift_i;

  output wire too_long_o;
  output wire [SLOTS*HALF_W-1:0] half_o;
  output wire [SLOTS-1:0] odd_o;
  output wire [SLOTS*ERR_W-1:0] magnitude_o;
  output wire [SLOTS*SCALED_W-1:0] product_o;
  output wire [SLOTS*SCALED_W-1:0] product_minus_o;
  output wire [SLOTS*SUM_W-1:0] product_sum_o;
  output wire [SLOTS*SUM_W-1:0] product_carry_o;

  // line constants, copied beside the code values
  (* keep *) reg [NEAR_W-1:0] near_q;
  (* keep *) reg [GOLOMB_K_W-1:0] qbpp_q;
  (* keep *) reg [ZEROS_W-1:0] escape_zeros_q;
  (* keep *) reg [ZEROS_W-1:0] escape_shift_q;

  always @(posedge clk_i) begin
    near_q <= near_i;
    qbpp_q <= qbpp_i;
    escape_zeros_q <= escape_zeros_i;
    escape_shift_q <= escape_shift_i;
  end

  // escape field
  wire [K_MAX-1:0] qbpp_mask;
  wire [WIN_W-1:0] escape_window;
  wire [K_MAX-1:0] escape_raw;

  // the field is cut from the window, incremented and registered; an escape waits a cycle for it, so
  // the cut and the increment stay out of the loop
  reg [ERR_W-1:0] escape_value_q;

  assign too_long_o = zeros_i > escape_zeros_q;
  assign qbpp_mask = ~({K_MAX{1'b1}} << qbpp_q);
  assign escape_window = window_i >> escape_shift_q;
  assign escape_raw = escape_window[K_MAX-1:0] & qbpp_mask;

  always @(posedge clk_i) begin
    escape_value_q <= {{(ERR_W - K_MAX) {1'b0}}, escape_raw} + 1'b1;
  end

  wire unused_window;
  assign unused_window = ^escape_window[WIN_W-1:K_MAX];

  // every value the code can have, one a k and one for the escape; each is split into the error's
  // half and sign bit and multiplied by 2 NEAR + 1 before any context picks it
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      wire [ERR_W+K_MAX-1:0] regular;
      wire [ERR_W-1:0] code;
      wire [HALF_W-1:0] half;
      wire [SUM_W-1:0] half_wide;
      wire [SUM_W-1:0] half_inverted;

      if (g == 0) begin : g_k0
        assign regular = {{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i};
      end else if (g <= K_MAX) begin : g_k
        assign regular = ({{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i} << g) |
            {{(ERR_W + K_MAX - g) {1'b0}}, tail_i[K_MAX-1-:g]};
      end else begin : g_escape
        assign regular = {{K_MAX{1'b0}}, escape_value_q};
      end
      assign code = regular[ERR_W-1:0];
      wire unused_regular;
      assign unused_regular = ^regular[ERR_W+K_MAX-1:ERR_W];
      assign half = code[ERR_W-1:1];

      if (SUM_W > HALF_W) begin : g_wide
        assign half_wide = {{(SUM_W - HALF_W) {1'b0}}, half};
      end else begin : g_narrow
        assign half_wide = half[SUM_W-1:0];
      end
      assign half_inverted = ~half_wide;

      // half (2 NEAR + 1) as a sum and as sum and carry rows for the reconstruction, and
      // Errval (2 NEAR + 1) of the negative sign
      wire [SUM_W-1:0] row[0:4];
      wire [SUM_W-1:0] level1[0:1];
      wire [SUM_W-1:0] level2[0:1];
      wire [SUM_W-1:0] level3[0:1];
      wire [SUM_W-1:0] plain;
      wire [SUM_W-1:0] minus;

      assign row[0] = half_wide;
      assign row[1] = near_q[0] ? (half_wide << 1) : {SUM_W{1'b0}};
      assign row[2] = near_q[1] ? (half_wide << 2) : {SUM_W{1'b0}};
      assign row[3] = near_q[2] ? (half_wide << 3) : {SUM_W{1'b0}};
      assign row[4] = near_q[3] ? (half_wide << 4) : {SUM_W{1'b0}};
      assign level1[0] = row[0] ^ row[1] ^ row[2];
      assign level1[1] = ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
      assign level2[0] = level1[0] ^ level1[1] ^ row[3];
      assign level2[1] = ((level1[0] & level1[1]) | (level1[0] & row[3]) | (level1[1] & row[3])) << 1;
      assign level3[0] = level2[0] ^ level2[1] ^ row[4];
      assign level3[1] = ((level2[0] & level2[1]) | (level2[0] & row[4]) | (level2[1] & row[4])) << 1;
      assign product_sum_o[g*SUM_W+:SUM_W] = level3[0];
      assign product_carry_o[g*SUM_W+:SUM_W] = level3[1];

      assign plain = row[0] + row[1] + row[2] + row[3] + row[4];
      assign minus = half_inverted + (near_q[0] ? (half_inverted << 1) : {SUM_W{1'b0}}) +
          (near_q[1] ? (half_inverted << 2) : {SUM_W{1'b0}}) +
          (near_q[2] ? (half_inverted << 3) : {SUM_W{1'b0}}) +
          (near_q[3] ? (half_inverted << 4) : {SUM_W{1'b0}});
      assign product_o[g*SCALED_W+:SCALED_W] = plain[SCALED_W-1:0];
      assign product_minus_o[g*SCALED_W+:SCALED_W] = minus[SCALED_W-1:0];
      wire unused_product;
      assign unused_product = ^{plain[SUM_W-1:SCALED_W], minus[SUM_W-1:SCALED_W]};

      assign half_o[g*HALF_W+:HALF_W] = half;
      assign odd_o[g] = code[0];
      assign magnitude_o[g*ERR_W+:ERR_W] = {1'b0, half} + 1'b1;
    end
  endgenerate

endmodule
