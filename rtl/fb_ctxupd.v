module fb_ctxupd #(
    parameter integer MAX_BITS = 16
) (
    ctx_i,
    err_i,
    err_scaled_i,
    ctx_o
);

  `include "fb_defs.vh"

  localparam [CTX_N_W-1:0] RESET_COUNT = CTX_RESET[CTX_N_W-1:0];

  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer SUM_W = SCALED_W + 1;
  localparam integer A_SUM_W = CTX_A_W + 1;
  localparam signed [CTX_C_W-1:0] C_MIN = -(1 << (CTX_C_W - 1));
  localparam signed [CTX_C_W-1:0] C_MAX = (1 << (CTX_C_W - 1)) - 1;

  input wire [CTX_W-1:0] ctx_i;
  input wire [ERR_W-1:0] err_i;
  input wire [SCALED_W-1:0] err_scaled_i;
  output wire [CTX_W-1:0] ctx_o;

  wire [CTX_A_W-1:0] a_old;
  wire signed [CTX_B_W-1:0] b_old;
  wire signed [CTX_C_W-1:0] c_old;
  wire [CTX_N_W-1:0] n_old;
  wire [A_SUM_W-1:0] a_sum;
  wire signed [SUM_W-1:0] b_sum;
  wire halve;
  wire [CTX_A_W-1:0] a_kept;
  wire signed [SUM_W-1:0] b_kept;
  wire signed [SUM_W-1:0] n_next;
  wire [CTX_N_W-1:0] n_kept;
  reg signed [SUM_W-1:0] b_new;
  reg signed [CTX_C_W-1:0] c_new;

  assign a_old = ctx_i[CTX_A_LSB+:CTX_A_W];
  assign b_old = ctx_i[CTX_B_LSB+:CTX_B_W];
  assign c_old = ctx_i[CTX_C_LSB+:CTX_C_W];
  assign n_old = ctx_i[CTX_N_LSB+:CTX_N_W];

  // accumulate: A adds the magnitude of the error, both signs formed beside the test of its sign
  wire [A_SUM_W-1:0] error_wide;
  wire [A_SUM_W-1:0] a_plus;
  wire [A_SUM_W-1:0] a_minus;

  assign error_wide = {{(A_SUM_W - ERR_W) {err_i[ERR_W-1]}}, err_i};
  assign a_plus = {1'b0, a_old} + error_wide;
  assign a_minus = {1'b0, a_old} - error_wide;
  assign a_sum = err_i[ERR_W-1] ? a_minus : a_plus;
  assign b_sum = {{(SUM_W - CTX_B_W) {b_old[CTX_B_W-1]}}, b_old} +
      {err_scaled_i[SCALED_W-1], err_scaled_i};

  // halving at RESET, B rounded toward minus infinity
  assign halve = (n_old == RESET_COUNT);
  assign a_kept = halve ? a_sum[CTX_A_W:1] : a_sum[CTX_A_W-1:0];
  assign b_kept = halve ? (b_sum >>> 1) : b_sum;
  assign n_kept = (halve ? (n_old >> 1) : n_old) + 1'b1;
  assign n_next = {{(SUM_W - CTX_N_W) {1'b0}}, n_kept};

  // bias correction. Each bound of B is compared with the kept B at once, the second bound
  // of each side moved by N, so no compare waits for a sum
  wire falls;
  wire rises;
  wire falls_far;
  wire rises_far;

  assign falls = b_kept <= -n_next;
  assign rises = b_kept > 0;
  assign falls_far = b_kept <= -(n_next + n_next);
  assign rises_far = b_kept > n_next;

  always @(*) begin
    b_new = b_kept;
    c_new = c_old;
    if (falls) begin
      b_new = falls_far ? (1 - n_next) : (b_kept + n_next);
      if (c_old != C_MIN) begin
        c_new = c_old - 1'b1;
      end
    end else if (rises) begin
      b_new = rises_far ? {SUM_W{1'b0}} : (b_kept - n_next);
      if (c_old != C_MAX) begin
        c_new = c_old + 1'b1;
      end
    end
  end

  // the corrected B lies within the range of its field
  wire [SUM_W-CTX_B_W-1:0] unused_b_top;
  assign unused_b_top = b_new[SUM_W-1:CTX_B_W];

  assign ctx_o[CTX_A_LSB+:CTX_A_W] = a_kept;
  assign ctx_o[CTX_B_LSB+:CTX_B_W] = b_new[CTX_B_W-1:0];
  assign ctx_o[CTX_C_LSB+:CTX_C_W] = c_new;
  assign ctx_o[CTX_N_LSB+:CTX_N_W] = n_kept;

endmodule
