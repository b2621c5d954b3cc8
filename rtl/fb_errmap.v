module fb_errmap #(
    parameter integer MAX_BITS = 16
) (
    interrupt_i,
    errval_i,
    k_i,
    near_zero_i,
    ctx_b_i,
    ctx_n_i,
    ctx_nn_i,
    ritype_i,
    merrval_o
);

  `include "fb_defs.vh"

  input wire interrupt_i;
  input wire [ERR_W-1:0] errval_i;
  input wire [GOLOMB_K_W-1:0] k_i;
  input wire near_zero_i;
  input wire [CTX_B_W-1:0] ctx_b_i;
  input wire [CTX_N_W-1:0] ctx_n_i;
  input wire [CTX_N_W-1:0] ctx_nn_i;
  input wire ritype_i;
  output reg [ERR_W-1:0] merrval_o;

  localparam integer SUM_W = CTX_B_W + 2;

  wire error_negative;
  wire error_positive;
  wire [ERR_W-1:0] doubled;
  wire [ERR_W-1:0] twice_magnitude;
  wire k_zero;
  wire signed [SUM_W-1:0] twice_b;
  wire signed [SUM_W-1:0] minus_n;
  wire invert;
  wire [CTX_N_W:0] twice_nn;
  wire nn_small;
  wire map_bit;

  assign error_negative = errval_i[ERR_W-1];
  assign error_positive = !error_negative && (errval_i != {ERR_W{1'b0}});
  assign doubled = {errval_i[ERR_W-2:0], 1'b0};
  assign twice_magnitude = error_negative ? (~doubled + 1'b1) : doubled;
  assign k_zero = (k_i == {GOLOMB_K_W{1'b0}});

  // regular pixels: inverted mapping when 2B <= -N at NEAR 0 and k 0
  assign twice_b = {{(SUM_W - CTX_B_W - 1) {ctx_b_i[CTX_B_W-1]}}, ctx_b_i, 1'b0};
  assign minus_n = -$signed({{(SUM_W - CTX_N_W) {1'b0}}, ctx_n_i});
  assign invert = near_zero_i && k_zero && (twice_b <= minus_n);

  // run interruption
  assign twice_nn = {ctx_nn_i, 1'b0};
  assign nn_small = (twice_nn < {1'b0, ctx_n_i});
  assign map_bit = (k_zero && error_positive && nn_small) ||
      (error_negative && (!nn_small || !k_zero));

  always @(*) begin
    if (interrupt_i) begin
      merrval_o = twice_magnitude - {{(ERR_W - 1) {1'b0}}, ritype_i} -
          {{(ERR_W - 1) {1'b0}}, map_bit};
    end else if (invert) begin
      // 2E + 1 for E >= 0, -2(E + 1) = 2|E| - 2 for E < 0
      merrval_o = error_negative ? (twice_magnitude - {{(ERR_W - 2) {1'b0}}, 2'd2}) : (twice_magnitude + 1'b1);
    end else begin
      merrval_o = error_negative ? (twice_magnitude - 1'b1) : twice_magnitude;
    end
  end

endmodule
