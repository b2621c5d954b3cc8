module fb_ctx_fwd #(
    parameter integer MAX_BITS = 16
) (
    err_scaled_i,
    range_scaled_i,
    half_scaled_i,
    range_i,
    inverse_i,
    ctx_i,
    c_res_i,
    c_res_down_i,
    c_res_up_i,
    err_o,
    ctx_o,
    c_res_o,
    step_down_o,
    step_up_o,
    variant_c_o,
    variant_c_res_o
);

  `include "fb_defs.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer THR_W = CTX_B_W + 3;
  localparam integer VARIANTS = 3;

  input wire [SCALED_W-1:0] err_scaled_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [SCALED_W-1:0] half_scaled_i;
  input wire [RANGE_W-1:0] range_i;
  input wire [SCALED_W-1:0] inverse_i;
  input wire [CTX_W-1:0] ctx_i;
  input wire [MOD_W-1:0] c_res_i;
  input wire [MOD_W-1:0] c_res_down_i;
  input wire [MOD_W-1:0] c_res_up_i;
  output wire [ERR_W-1:0] err_o;
  output wire [CTX_W-1:0] ctx_o;
  output wire [MOD_W-1:0] c_res_o;
  output wire step_down_o;
  output wire step_up_o;
  output wire [VARIANTS*CTX_C_W-1:0] variant_c_o;
  output wire [VARIANTS*MOD_W-1:0] variant_c_res_o;

  // C of the next use of this context by two compares, against thresholds of the old B and N
  wire [THR_W-1:0] dec_thr;
  wire [THR_W-1:0] inc_thr;

  fb_ctxthr u_thr (
      .b_i(ctx_i[CTX_B_LSB+:CTX_B_W]),
      .n_i(ctx_i[CTX_N_LSB+:CTX_N_W]),
      .dec_thr_o(dec_thr),
      .inc_thr_o(inc_thr)
  );

  fb_ctxbias #(
      .MAX_BITS(MAX_BITS)
  ) u_bias (
      .err_scaled_i(err_scaled_i),
      .range_scaled_i(range_scaled_i),
      .half_scaled_i(half_scaled_i),
      .dec_thr_i(dec_thr),
      .inc_thr_i(inc_thr),
      .c_i(ctx_i[CTX_C_LSB+:CTX_C_W]),
      .step_down_o(step_down_o),
      .step_up_o(step_up_o)
  );

  // the three values C can take, with their residues, known from registers alone
  wire [CTX_C_W-1:0] c_old;

  assign c_old = ctx_i[CTX_C_LSB+:CTX_C_W];
  assign c_res_o = step_down_o ? c_res_down_i : (step_up_o ? c_res_up_i : c_res_i);
  assign variant_c_o = {c_old + 1'b1, c_old, c_old - 1'b1};
  assign variant_c_res_o = {c_res_up_i, c_res_i, c_res_down_i};

  // full update
  wire [SCALED_W-1:0] err_reduced;
  wire [SCALED_W-1:0] quotient;

  fb_modred #(
      .WIDTH(SCALED_W)
  ) u_modred (
      .err_i  (err_scaled_i),
      .range_i(range_scaled_i[SCALED_W-2:0]),
      .half_i (half_scaled_i[SCALED_W-2:0]),
      .err_o  (err_reduced)
  );

  // the reduced error is an exact multiple of 2 * NEAR + 1, so the odd inverse divides it. The
  // product is taken of the error before its reduction, which only adds or takes away the
  // scaled range; that turns into the range itself in the quotient, so the reduction is found
  // beside the product and applied after it
  wire signed [SCALED_W-1:0] error;
  wire signed [SCALED_W-1:0] low_value;
  wire raise;
  wire lower;
  wire [SCALED_W-1:0] product;
  wire [SCALED_W-1:0] range_wide;
  wire [SCALED_W-1:0] correction;

  assign error = err_scaled_i;
  assign low_value = $signed({1'b0, half_scaled_i[SCALED_W-2:0]}) -
      $signed({1'b0, range_scaled_i[SCALED_W-2:0]});
  assign raise = (error < 0) && (error < low_value);
  assign lower = (error >= 0) && (error >= $signed({1'b0, half_scaled_i[SCALED_W-2:0]}));
  assign product = err_scaled_i * inverse_i;
  assign range_wide = {{(SCALED_W - RANGE_W) {1'b0}}, range_i};
  assign correction = raise ? range_wide : (lower ? (~range_wide + 1'b1) : {SCALED_W{1'b0}});
  assign quotient = product + correction;

  generate
    if (ERR_W > SCALED_W) begin : g_error_extend
      assign err_o = {{(ERR_W - SCALED_W) {quotient[SCALED_W-1]}}, quotient};
    end else if (ERR_W == SCALED_W) begin : g_error_same
      assign err_o = quotient;
    end else begin : g_error_cut
      wire [SCALED_W-ERR_W-1:0] unused_quotient_top;
      assign unused_quotient_top = quotient[SCALED_W-1:ERR_W];
      assign err_o = quotient[ERR_W-1:0];
    end
  endgenerate

  fb_ctxupd #(
      .MAX_BITS(MAX_BITS)
  ) u_update (
      .ctx_i(ctx_i),
      .err_i(err_o),
      .err_scaled_i(err_reduced),
      .ctx_o(ctx_o)
  );

endmodule
