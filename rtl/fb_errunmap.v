module fb_errunmap #(
    parameter integer MAX_BITS = 16
) (
    interrupt_i,
    merrval_i,
    k_i,
    near_zero_i,
    ctx_b_i,
    ctx_n_i,
    ctx_nn_i,
    ritype_i,
    errval_o
);

  `include "fb_defs.vh"

  input wire interrupt_i;
  input wire [ERR_W-1:0] merrval_i;
  input wire [GOLOMB_K_W-1:0] k_i;
  input wire near_zero_i;
  input wire [CTX_B_W-1:0] ctx_b_i;
  input wire [CTX_N_W-1:0] ctx_n_i;
  input wire [CTX_N_W-1:0] ctx_nn_i;
  input wire ritype_i;
  output reg [ERR_W-1:0] errval_o;

  localparam integer SUM_W = CTX_B_W + 2;

  wire k_zero;
  wire signed [SUM_W-1:0] twice_b;
  wire signed [SUM_W-1:0] minus_n;
  wire invert;
  wire [ERR_W-1:0] half_down;
  wire [ERR_W-1:0] half_up;
  wire [ERR_W:0] interrupt_sum;
  wire map_bit;
  wire [ERR_W-1:0] interrupt_magnitude;
  wire [CTX_N_W:0] twice_nn;
  wire nn_small;
  wire interrupt_negative;

  assign k_zero = (k_i == {GOLOMB_K_W{1'b0}});

  // regular pixels
  assign twice_b = {{(SUM_W - CTX_B_W - 1) {ctx_b_i[CTX_B_W-1]}}, ctx_b_i, 1'b0};
  assign minus_n = -$signed({{(SUM_W - CTX_N_W) {1'b0}}, ctx_n_i});
  assign invert = near_zero_i && k_zero && (twice_b <= minus_n);
  assign half_down = {1'b0, merrval_i[ERR_W-1:1]};
  assign half_up = half_down + {{(ERR_W - 1) {1'b0}}, merrval_i[0]};

  // run interruption, EMErrval + RItype = 2|E| - map
  assign interrupt_sum = {1'b0, merrval_i} + {{ERR_W{1'b0}}, ritype_i};
  assign map_bit = interrupt_sum[0];
  assign interrupt_magnitude = interrupt_sum[ERR_W:1] + {{(ERR_W - 1) {1'b0}}, map_bit};
  assign twice_nn = {ctx_nn_i, 1'b0};
  assign nn_small = (twice_nn < {1'b0, ctx_n_i});
  assign interrupt_negative = map_bit ^ (k_zero && nn_small);

  always @(*) begin
    if (interrupt_i) begin
      errval_o = interrupt_negative ? (~interrupt_magnitude + 1'b1) : interrupt_magnitude;
    end else if (invert) begin
      // odd: (M - 1) / 2, even: -(M / 2) - 1
      errval_o = merrval_i[0] ? half_down : ~half_down;
    end else begin
      // odd: -((M + 1) / 2), even: M / 2
      errval_o = merrval_i[0] ? (~half_up + 1'b1) : half_down;
    end
  end

endmodule
