module fb_errunmap (
    merrval_i,
    k_i,
    ctx_n_i,
    ctx_nn_i,
    ritype_i,
    errval_o
);

  `include "fb_defs.vh"

  input wire [ERR_W-1:0] merrval_i;
  input wire [GOLOMB_K_W-1:0] k_i;
  input wire [CTX_N_W-1:0] ctx_n_i;
  input wire [CTX_N_W-1:0] ctx_nn_i;
  input wire ritype_i;
  output wire [ERR_W-1:0] errval_o;

  wire k_zero;
  wire [ERR_W:0] interrupt_sum;
  wire map_bit;
  wire [ERR_W-1:0] interrupt_magnitude;
  wire [CTX_N_W:0] twice_nn;
  wire nn_small;
  wire interrupt_negative;

  // run interruption, EMErrval + RItype = 2|E| - map
  assign k_zero = (k_i == {GOLOMB_K_W{1'b0}});
  assign interrupt_sum = {1'b0, merrval_i} + {{ERR_W{1'b0}}, ritype_i};
  assign map_bit = interrupt_sum[0];
  assign interrupt_magnitude = interrupt_sum[ERR_W:1] + {{(ERR_W - 1) {1'b0}}, map_bit};
  assign twice_nn = {ctx_nn_i, 1'b0};
  assign nn_small = (twice_nn < {1'b0, ctx_n_i});
  assign interrupt_negative = map_bit ^ (k_zero && nn_small);

  assign errval_o = interrupt_negative ? (~interrupt_magnitude + 1'b1) : interrupt_magnitude;

endmodule
