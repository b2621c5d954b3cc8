module fb_riupd (
    a_i,
    n_i,
    nn_i,
    err_i,
    ritype_i,
    a_o,
    n_o,
    nn_o
);

  `include "fb_defs.vh"

  localparam [CTX_N_W-1:0] RESET_COUNT = CTX_RESET[CTX_N_W-1:0];

  localparam integer A_SUM_W = CTX_A_W + 1;

  input wire [CTX_A_W-1:0] a_i;
  input wire [CTX_N_W-1:0] n_i;
  input wire [CTX_N_W-1:0] nn_i;
  input wire [ERR_W-1:0] err_i;
  input wire ritype_i;
  output wire [CTX_A_W-1:0] a_o;
  output wire [CTX_N_W-1:0] n_o;
  output wire [CTX_N_W-1:0] nn_o;

  wire negative;
  wire [ERR_W-1:0] magnitude;
  wire [A_SUM_W-1:0] a_sum;
  wire [CTX_N_W-1:0] nn_sum;
  wire halve;

  assign negative = err_i[ERR_W-1];
  assign magnitude = negative ? (~err_i + 1'b1) : err_i;

  // (EMErrval + 1 - RItype) >> 1 equals |Errval| - RItype for either map value
  assign a_sum = {1'b0, a_i} + {{(A_SUM_W - ERR_W) {1'b0}}, magnitude} -
      {{(A_SUM_W - 1) {1'b0}}, ritype_i};
  assign nn_sum = nn_i + {{(CTX_N_W - 1) {1'b0}}, negative};

  assign halve = (n_i == RESET_COUNT);
  assign a_o = halve ? a_sum[CTX_A_W:1] : a_sum[CTX_A_W-1:0];
  assign nn_o = halve ? (nn_sum >> 1) : nn_sum;
  assign n_o = (halve ? (n_i >> 1) : n_i) + 1'b1;

endmodule
