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
  wire [ERR_W-1:0] magnitude;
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

  // accumulate
  assign magnitude = err_i[ERR_W-1] ? (~err_i + 1'b1) : err_i;
  assign a_sum = {1'b0, a_old} + {{(A_SUM_W - ERR_W) {1'b0}}, magnitude};
  assign b_sum = {{(SUM_W - CTX_B_W) {b_old[CTX_B_W-1]}}, b_old} +
      {err_scaled_i[SCALED_W-1], err_scaled_i};

  // halving at RESET, B rounded toward minus infinity
  assign halve = (n_old == RESET_COUNT);
  assign a_kept = halve ? a_sum[CTX_A_W:1] : a_sum[CTX_A_W-1:0];
  assign b_kept = halve ? (b_sum >>> 1) : b_sum;
  assign n_kept = (halve ? (n_old >> 1) : n_old) + 1'b1;
  assign n_next = {{(SUM_W - CTX_N_W) {1'b0}}, n_kept};

  // bias correction
  always @(*) begin
    b_new = b_kept;
    c_new = c_old;
    if (b_kept <= -n_next) begin
      b_new = b_kept + n_next;
      if (c_old != C_MIN) begin
        c_new = c_old - 1'b1;
      end
      if (b_new <= -n_next) begin
        b_new = 1 - n_next;
      end
    end else if (b_kept > 0) begin
      b_new = b_kept - n_next;
      if (c_old != C_MAX) begin
        c_new = c_old + 1'b1;
      end
      if (b_new > 0) begin
        b_new = 0;
      end
    end
  end

  assign ctx_o[CTX_A_LSB+:CTX_A_W] = a_kept;
  assign ctx_o[CTX_B_LSB+:CTX_B_W] = b_new[CTX_B_W-1:0];
  assign ctx_o[CTX_C_LSB+:CTX_C_W] = c_new;
  assign ctx_o[CTX_N_LSB+:CTX_N_W] = n_kept;

endmodule
