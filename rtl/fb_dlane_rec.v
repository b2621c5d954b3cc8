module fb_dlane_rec #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    med_i,
    c_i,
    sign_i,
    half_i,
    negative_i,
    near_i,
    maxval_i,
    range_scaled_i,
    rx_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer SUM_W = SCALED_W + 2;
  localparam integer HALF_W = ERR_W - 1;
  localparam integer TERMS = 8;

  input wire clk_i;
  input wire [PX_W-1:0] med_i;
  input wire [CTX_C_W-1:0] c_i;
  input wire sign_i;
  input wire [HALF_W-1:0] half_i;
  input wire negative_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  output reg [PX_W-1:0] rx_o;

  // line constants, copied beside this candidate
  (* keep *) reg [NEAR_W-1:0] near_q;
  (* keep *) reg [PX_W-1:0] maxval_q;
  (* keep *) reg [SCALED_W-1:0] range_scaled_q;

  always @(posedge clk_i) begin
    near_q <= near_i;
    maxval_q <= maxval_i;
    range_scaled_q <= range_scaled_i;
  end

  // prediction: the median corrected by C with the context's sign, clamped to the range; the test
  // against MAXVAL is a second sum beside the first, so both bounds are sign bits
  wire [PX_W+1:0] c_flipped;
  wire [PX_W+1:0] sign_wide;
  wire [PX_W+1:0] over_offset;
  wire [PX_W+1:0] px_raw;
  wire [PX_W+1:0] px_over;
  wire [PX_W-1:0] prediction;
  wire subtract;

  assign c_flipped = {{(PX_W + 2 - CTX_C_W) {c_i[CTX_C_W-1]}}, c_i} ^ {(PX_W + 2) {sign_i}};
  assign sign_wide = {{(PX_W + 1) {1'b0}}, sign_i};
  assign over_offset = ~{2'b00, maxval_q} + sign_wide;
  assign px_raw = {2'b00, med_i} + c_flipped + sign_wide;
  assign px_over = {2'b00, med_i} + c_flipped + over_offset;
  assign prediction = px_raw[PX_W+1] ? {PX_W{1'b0}} :
      (!px_over[PX_W+1] ? maxval_q : px_raw[PX_W-1:0]);
  assign subtract = sign_i ^ negative_i;

  wire [SUM_W-1:0] half;
  wire [SUM_W-1:0] flip;
  wire [SUM_W-1:0] step;
  wire [SUM_W-1:0] row[0:5];
  wire [SUM_W-1:0] twos;
  wire [SUM_W-1:0] px;
  wire [SUM_W-1:0] level1[0:1];
  wire [SUM_W-1:0] level2[0:1];
  wire [SUM_W-1:0] level3[0:1];
  wire [SUM_W-1:0] level4[0:1];
  wire [SUM_W-1:0] sum_save;
  wire [SUM_W-1:0] carry_save;
  wire [SUM_W-1:0] near;
  wire [SUM_W-1:0] maxval;
  wire [SUM_W-1:0] range;
  wire [SUM_W-1:0] offset[0:TERMS-1];
  wire [SUM_W-1:0] total[0:TERMS-1];
  wire [PX_W-1:0] clamped[0:2];
  wire wrap_up;
  wire wrap_down;

  function automatic [SUM_W-1:0] full_sum;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    begin
      full_sum = a ^ b ^ c;
    end
  endfunction

  function automatic [SUM_W-1:0] full_carry;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    begin
      full_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  generate
    if (SUM_W > HALF_W) begin : g_half_wide
      assign half = {{(SUM_W - HALF_W) {1'b0}}, half_i};
    end else if (SUM_W == HALF_W) begin : g_half_equal
      assign half = half_i;
    end else begin : g_half_narrow
      assign half = half_i[SUM_W-1:0];
      wire unused_half;
      assign unused_half = ^half_i[HALF_W-1:SUM_W];
    end
  endgenerate

  // the error times 2 NEAR + 1 as six rows in carry-save form; the error's sign, the direction and
  // the prediction come late, so they enter last, and a subtraction inverts both rows and adds two
  assign flip = {SUM_W{subtract}};
  assign step = {{(SUM_W - NEAR_W - 1) {1'b0}}, near_q, 1'b1};
  assign row[0] = half;
  assign row[1] = near_q[0] ? (half << 1) : {SUM_W{1'b0}};
  assign row[2] = near_q[1] ? (half << 2) : {SUM_W{1'b0}};
  assign row[3] = near_q[2] ? (half << 3) : {SUM_W{1'b0}};
  assign row[4] = near_q[3] ? (half << 4) : {SUM_W{1'b0}};
  assign row[5] = negative_i ? step : {SUM_W{1'b0}};
  assign twos = {{(SUM_W - 2) {1'b0}}, subtract, 1'b0};
  assign px = {{(SUM_W - PX_W) {1'b0}}, prediction};

  assign level1[0] = full_sum(row[0], row[1], row[2]);
  assign level1[1] = full_carry(row[0], row[1], row[2]);
  assign level2[0] = full_sum(level1[0], level1[1], row[3]);
  assign level2[1] = full_carry(level1[0], level1[1], row[3]);
  assign level3[0] = full_sum(level2[0], level2[1], row[4]);
  assign level3[1] = full_carry(level2[0], level2[1], row[4]);
  assign level4[0] = full_sum(level3[0], level3[1], row[5]) ^ flip;
  assign level4[1] = full_carry(level3[0], level3[1], row[5]) ^ flip;
  assign sum_save = full_sum(level4[0], level4[1], px);
  assign carry_save = full_carry(level4[0], level4[1], px);

  // every sum and bound test of the modulo wrap and clamp, side by side
  assign near = {{(SUM_W - NEAR_W) {1'b0}}, near_q};
  assign maxval = {{(SUM_W - PX_W) {1'b0}}, maxval_q};
  assign range = {{(SUM_W - SCALED_W) {1'b0}}, range_scaled_q};
  assign offset[0] = {SUM_W{1'b0}};
  assign offset[1] = near;
  assign offset[2] = ~(maxval + near);
  assign offset[3] = ~maxval;
  assign offset[4] = range;
  assign offset[5] = range + ~maxval;
  assign offset[6] = -range;
  assign offset[7] = ~(range + maxval);

  genvar g;
  generate
    for (g = 0; g < TERMS; g = g + 1) begin : g_total
      assign total[g] = sum_save + carry_save + (offset[g] + twos);
    end
  endgenerate

  assign wrap_up = total[1][SUM_W-1];
  assign wrap_down = !total[2][SUM_W-1];

  assign clamped[0] = total[0][SUM_W-1] ? {PX_W{1'b0}} :
      (!total[3][SUM_W-1] ? maxval_q : total[0][PX_W-1:0]);
  assign clamped[1] = total[4][SUM_W-1] ? {PX_W{1'b0}} :
      (!total[5][SUM_W-1] ? maxval_q : total[4][PX_W-1:0]);
  assign clamped[2] = total[6][SUM_W-1] ? {PX_W{1'b0}} :
      (!total[7][SUM_W-1] ? maxval_q : total[6][PX_W-1:0]);

  always @(*) begin
    if (wrap_up) begin
      rx_o = clamped[1];
    end else if (wrap_down) begin
      rx_o = clamped[2];
    end else begin
      rx_o = clamped[0];
    end
  end

endmodule
