module fb_ctx_loop #(
    parameter integer MAX_BITS = 16,
    parameter integer XFORM = 0
) (
    clk_i,
    rst_ni,
    advance_i,
    near_i,
    maxval_i,
    maxval_res_i,
    range_scaled_i,
    half_scaled_i,
    range_i,
    inverse_i,
    t1_i,
    t2_i,
    t3_i,
    issue_i,
    issue_ix_i,
    issue_rb_i,
    issue_rc_i,
    issue_delta_i,
    issue_rbx_i,
    issue_gm_i,
    issue_ix_res_i,
    issue_rb_res_i,
    issue_rc_res_i,
    issue_delta_res_i,
    issue_rbx_res_i,
    issue_gm_res_i,
    issue_e_word_i,
    issue_g_word_i,
    issue_b_word_i,
    issue_g_res_word_i,
    issue_x_i,
    issue_first_i,
    issue_zero_i,
    issue_negative_i,
    issue_row_i,
    flush_i,
    keep_i,
    fast_i,
    row_ctx_i,
    wr_en_o,
    wr_bank_o,
    wr_row_o,
    wr_ctx_o,
    ra_load_i,
    ra_value_i,
    ra_res_i,
    verdict_o,
    verdict_run_o,
    verdict_differs_o,
    run_value_o,
    run_gm_o,
    run_gm_res_o,
    first_f_o,
    first_h_o,
    first_bg_o,
    first_hres_o,
    run_res_o,
    recon_valid_o,
    recon_x_o,
    recon_value_o,
    sym_valid_o,
    sym_o,
    zero_pending_o,
    old_word_pending_o,
    word_i,
    busy_o
);

  `include "fb_defs.vh"
  `include "fb_sym.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2;
  localparam integer BOUNDS_W = 8 * CMP_W;
  localparam integer ROW_CTX_W = CTX_BANKS * CTX_W;
  localparam integer Q_W = 4;
  localparam integer BOUNDS = 8;
  localparam integer LEVELS = BOUNDS + 1;
  localparam integer CENTER = 4;
  localparam integer VARIANTS = 3;
  localparam integer CANDIDATES = CTX_BANKS + 1 + VARIANTS;
  localparam integer CAND_W = CTX_BANKS;
  localparam integer CAND_U_DOWN = CTX_BANKS + 1;
  localparam integer CAND_U_KEEP = CTX_BANKS + 2;
  localparam integer CAND_U_UP = CTX_BANKS + 3;
  localparam integer POS_BITS = 3;
  localparam integer C_STEPS = $clog2(CTX_C_W);
  localparam integer C_WEIGHTS_W = CTX_C_W * (NEAR_W + 1);
  localparam integer C_MULTIPLES_W = ((1 << C_STEPS) - 1) * (NEAR_W + 1 + C_STEPS + 1);
  localparam integer NB_W = PX_W + 2 * XFORM;
  localparam integer BP_W = PX_W + XFORM;
  localparam integer BP_WORD_W = PX_PER_WORD * BP_W;
  localparam integer NB_WORD_W = PX_PER_WORD * NB_W;
  localparam integer RES_WORD_W = PX_PER_WORD * MOD_W;

  input wire clk_i;
  input wire rst_ni;
  input wire advance_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [MOD_W-1:0] maxval_res_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [SCALED_W-1:0] half_scaled_i;
  input wire [RANGE_W-1:0] range_i;
  input wire [SCALED_W-1:0] inverse_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  input wire issue_i;
  input wire [PX_W-1:0] issue_ix_i;
  input wire [NB_W-1:0] issue_rb_i;
  input wire [NB_W-1:0] issue_rc_i;
  input wire [NB_W-1:0] issue_delta_i;
  input wire [NB_W-1:0] issue_rbx_i;
  input wire [PX_W-1:0] issue_gm_i;
  input wire [MOD_W-1:0] issue_ix_res_i;
  input wire [MOD_W-1:0] issue_rb_res_i;
  input wire [MOD_W-1:0] issue_rc_res_i;
  input wire [MOD_W-1:0] issue_delta_res_i;
  input wire [MOD_W-1:0] issue_rbx_res_i;
  input wire [MOD_W-1:0] issue_gm_res_i;
  input wire [BP_WORD_W-1:0] issue_e_word_i;
  input wire [PX_PER_WORD*PX_W-1:0] issue_g_word_i;
  input wire [BP_WORD_W-1:0] issue_b_word_i;
  input wire [RES_WORD_W-1:0] issue_g_res_word_i;
  input wire [PX_X_W-1:0] issue_x_i;
  input wire issue_first_i;
  input wire issue_zero_i;
  input wire issue_negative_i;
  input wire [CTX_ROW_W-1:0] issue_row_i;
  input wire flush_i;
  input wire keep_i;
  input wire fast_i;
  input wire [ROW_CTX_W-1:0] row_ctx_i;
  output wire wr_en_o;
  output wire [CTX_BANK_W-1:0] wr_bank_o;
  output wire [CTX_ROW_W-1:0] wr_row_o;
  output wire [CTX_W-1:0] wr_ctx_o;
  input wire ra_load_i;
  input wire [PX_W-1:0] ra_value_i;
  input wire [MOD_W-1:0] ra_res_i;
  output wire verdict_o;
  output wire verdict_run_o;
  output wire verdict_differs_o;
  output wire [PX_W-1:0] run_value_o;
  output wire [PX_W-1:0] run_gm_o;
  output wire [MOD_W-1:0] run_gm_res_o;
  output wire [NB_WORD_W-1:0] first_f_o;
  output wire [NB_WORD_W-1:0] first_h_o;
  output wire [NB_WORD_W-1:0] first_bg_o;
  output wire [RES_WORD_W-1:0] first_hres_o;
  output wire [MOD_W-1:0] run_res_o;
  output wire recon_valid_o;
  output wire [PX_X_W-1:0] recon_x_o;
  output wire [PX_W-1:0] recon_value_o;
  output wire sym_valid_o;
  output wire [SYM_W-1:0] sym_o;
  output wire zero_pending_o;
  output wire old_word_pending_o;
  input wire [PX_X_W-POS_BITS-1:0] word_i;
  output wire busy_o;

  // weights of the bits of C and multiples of 2 * NEAR + 1 for the residues of the row's C
  wire [C_WEIGHTS_W-1:0] line_c_weights;
  wire [C_MULTIPLES_W-1:0] line_c_multiples;

  fb_resid_table #(
      .VALUE_W(CTX_C_W),
      .SIGNED (1)
  ) u_c_table (
      .near_i(near_i),
      .weights_o(line_c_weights),
      .multiples_o(line_c_multiples)
  );

  // copies of the line constants for each stage, loaded from the line registers during the
  // line head and kept apart, so that no register drives the whole loop from afar
  (* keep *) reg [C_WEIGHTS_W-1:0] res_weights_q;
  (* keep *) reg [C_MULTIPLES_W-1:0] res_multiples_q;
  (* keep *) reg [NEAR_W-1:0] bound_near_q;
  (* keep *) reg [THRESH_W-1:0] bound_t1_q;
  (* keep *) reg [THRESH_W-1:0] bound_t2_q;
  (* keep *) reg [THRESH_W-1:0] bound_t3_q;
  (* keep *) reg [NEAR_W-1:0] loop_near_q;
  (* keep *) reg [MOD_W-1:0] loop_maxval_res_q;
  (* keep *) reg [SCALED_W-1:0] update_range_q;
  (* keep *) reg [SCALED_W-1:0] update_half_q;
  (* keep *) reg [RANGE_W-1:0] update_plain_range_q;
  (* keep *) reg [SCALED_W-1:0] update_inverse_q;

  always @(posedge clk_i) begin
    res_weights_q <= line_c_weights;
    res_multiples_q <= line_c_multiples;
    bound_near_q <= near_i;
    bound_t1_q <= t1_i;
    bound_t2_q <= t2_i;
    bound_t3_q <= t3_i;
    loop_near_q <= near_i;
    loop_maxval_res_q <= maxval_res_i;
    update_range_q <= range_scaled_i;
    update_half_q <= half_scaled_i;
    update_plain_range_q <= range_i;
    update_inverse_q <= inverse_i;
  end

  // MAXVAL copy beside the clamps
  wire [PX_W-1:0] loop_maxval;

  fb_maxval_copy #(
      .MAX_BITS(PX_W)
  ) u_loop_maxval (
      .clk_i(clk_i),
      .maxval_i(maxval_i),
      .maxval_o(loop_maxval)
  );

  // residue arithmetic modulo 2 * NEAR + 1
  wire [MOD_W-1:0] bound_modulus;

  assign bound_modulus = {bound_near_q, 1'b1};

  `include "fb_mod.vh"

  // stage P1: the context row arrives, residues of C and the bounds are formed
  reg p1_valid_q;
  reg [PX_W-1:0] p1_ix_q;
  reg [NB_W-1:0] p1_rb_q;
  reg [NB_W-1:0] p1_rc_q;
  reg [NB_W-1:0] p1_delta_q;
  reg [NB_W-1:0] p1_rbx_q;
  reg [PX_W-1:0] p1_gm_q;
  reg [MOD_W-1:0] p1_ix_res_q;
  reg [MOD_W-1:0] p1_rb_res_q;
  reg [MOD_W-1:0] p1_rc_res_q;
  reg [MOD_W-1:0] p1_delta_res_q;
  reg [MOD_W-1:0] p1_rbx_res_q;
  reg [MOD_W-1:0] p1_gm_res_q;
  reg [BP_WORD_W-1:0] p1_e_word_q;
  reg [PX_PER_WORD*PX_W-1:0] p1_g_word_q;
  reg [BP_WORD_W-1:0] p1_b_word_q;
  reg [RES_WORD_W-1:0] p1_g_res_word_q;
  reg [PX_X_W-1:0] p1_x_q;
  reg p1_first_q;
  reg p1_zero_q;
  reg p1_negative_q;
  reg [CTX_ROW_W-1:0] p1_row_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (advance_i) begin
      p1_valid_q <= issue_i || (p1_valid_q && keep_i);
    end
  end

  always @(posedge clk_i) begin
    if (advance_i && issue_i) begin
      p1_ix_q <= issue_ix_i;
      p1_rb_q <= issue_rb_i;
      p1_rc_q <= issue_rc_i;
      p1_delta_q <= issue_delta_i;
      p1_rbx_q <= issue_rbx_i;
      p1_gm_q <= issue_gm_i;
      p1_ix_res_q <= issue_ix_res_i;
      p1_rb_res_q <= issue_rb_res_i;
      p1_rc_res_q <= issue_rc_res_i;
      p1_delta_res_q <= issue_delta_res_i;
      p1_rbx_res_q <= issue_rbx_res_i;
      p1_gm_res_q <= issue_gm_res_i;
      p1_e_word_q <= issue_e_word_i;
      p1_g_word_q <= issue_g_word_i;
      p1_b_word_q <= issue_b_word_i;
      p1_g_res_word_q <= issue_g_res_word_i;
      p1_x_q <= issue_x_i;
      p1_first_q <= issue_first_i;
      p1_zero_q <= issue_zero_i;
      p1_negative_q <= issue_negative_i;
      p1_row_q <= issue_row_i;
    end
  end

  wire [BOUNDS_W-1:0] p1_bounds;
  wire [CTX_BANKS*MOD_W-1:0] p1_c_res;

  fb_gradq_bound #(
      .MAX_BITS(MAX_BITS),
      .XFORM(XFORM)
  ) u_bound (
      .ref_i(p1_rc_q),
      .near_i(bound_near_q),
      .t1_i(bound_t1_q),
      .t2_i(bound_t2_q),
      .t3_i(bound_t3_q),
      .bounds_o(p1_bounds)
  );

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < CTX_BANKS; bank_index = bank_index + 1) begin : g_c_res
      fb_resid_sum #(
          .VALUE_W(CTX_C_W)
      ) u_c_res (
          .value_i(row_ctx_i[bank_index*CTX_W+CTX_C_LSB+:CTX_C_W]),
          .weights_i(res_weights_q),
          .multiples_i(res_multiples_q),
          .res_o(p1_c_res[bank_index*MOD_W+:MOD_W])
      );
    end
  endgenerate

  // a run that starts at this pixel takes its first step from Ra in the loop stage; its word is
  // shifted by g(x - 1) here, so that the step compares Ra with registers as it does without the
  // transform: Ix - g + g(x - 1), Rb' + g(x - 1), and g - g(x - 1) for the run's values
  wire [NB_WORD_W-1:0] p1_first_f;
  wire [NB_WORD_W-1:0] p1_first_h;
  wire [NB_WORD_W-1:0] p1_first_bg;
  wire [RES_WORD_W-1:0] p1_first_hres;

  genvar word_pixel;
  generate
    for (word_pixel = 0; word_pixel < PX_PER_WORD; word_pixel = word_pixel + 1) begin : g_first
      if (XFORM != 0) begin : g_shift
        wire [BP_W-1:0] e_value;
        wire [BP_W-1:0] b_value;

        assign e_value = p1_e_word_q[word_pixel*BP_W+:BP_W];
        assign b_value = p1_b_word_q[word_pixel*BP_W+:BP_W];
        assign p1_first_f[word_pixel*NB_W+:NB_W] = {e_value[BP_W-1], e_value} + {2'b00, p1_gm_q};
        assign p1_first_bg[word_pixel*NB_W+:NB_W] = {b_value[BP_W-1], b_value} + {2'b00, p1_gm_q};
        assign p1_first_h[word_pixel*NB_W+:NB_W] = {2'b00, p1_g_word_q[word_pixel*PX_W+:PX_W]} -
            {2'b00, p1_gm_q};
        assign p1_first_hres[word_pixel*MOD_W+:MOD_W] = mod_add(
            p1_g_res_word_q[word_pixel*MOD_W+:MOD_W], mod_neg(p1_gm_res_q, bound_modulus), bound_modulus
        );
      end else begin : g_plain
        assign p1_first_f[word_pixel*NB_W+:NB_W] = p1_e_word_q[word_pixel*BP_W+:BP_W];
        assign p1_first_bg[word_pixel*NB_W+:NB_W] = p1_b_word_q[word_pixel*BP_W+:BP_W];
        assign p1_first_h[word_pixel*NB_W+:NB_W] = {NB_W{1'b0}};
        assign p1_first_hres[word_pixel*MOD_W+:MOD_W] = {MOD_W{1'b0}};
      end
    end
  endgenerate

  generate
    if (XFORM == 0) begin : g_first_plain
      /* verilator lint_off UNUSEDSIGNAL */
      wire base_unused;
      assign base_unused = ^{p1_g_word_q, p1_g_res_word_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // stage L: the loop, closed through Ra in one cycle
  reg l_valid_q;
  reg [PX_W-1:0] l_ix_q;
  reg [NB_W-1:0] l_rb_q;
  reg [NB_W-1:0] l_rc_q;
  reg [NB_W-1:0] l_bc_diff_q;
  reg [NB_W-1:0] l_delta_q;
  reg [NB_W-1:0] l_rbx_q;
  reg [PX_W-1:0] l_gm_q;
  reg [MOD_W-1:0] l_delta_res_q;
  reg [MOD_W-1:0] l_rbx_res_q;
  reg [MOD_W-1:0] l_gm_res_q;
  reg [NB_W-1:0] l_ix_shift_q;
  reg [NB_WORD_W-1:0] l_first_f_q;
  reg [NB_WORD_W-1:0] l_first_h_q;
  reg [NB_WORD_W-1:0] l_first_bg_q;
  reg [RES_WORD_W-1:0] l_first_hres_q;
  reg [PX_X_W-1:0] l_x_q;
  reg l_zero_q;
  reg l_negative_q;
  reg [CTX_ROW_W-1:0] l_row_q;
  reg [MOD_W-1:0] l_ix_res_q;
  reg [MOD_W-1:0] l_bc_res_q;
  reg [BOUNDS_W-1:0] l_bounds_q;
  reg [ROW_CTX_W-1:0] l_ctx_q;
  reg [CTX_BANKS*MOD_W-1:0] l_c_res_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
    end else if (advance_i) begin
      l_valid_q <= p1_valid_q && !flush_i;
    end
  end

  always @(posedge clk_i) begin
    if (advance_i && p1_valid_q) begin
      l_ix_q <= p1_ix_q;
      l_rb_q <= p1_rb_q;
      l_rc_q <= p1_rc_q;
      l_bc_diff_q <= p1_rb_q - p1_rc_q + p1_delta_q;
      l_delta_q <= p1_delta_q;
      l_rbx_q <= p1_rbx_q;
      l_gm_q <= p1_gm_q;
      l_delta_res_q <= p1_delta_res_q;
      l_rbx_res_q <= p1_rbx_res_q;
      l_gm_res_q <= p1_gm_res_q;
      l_ix_shift_q <= {{(NB_W - PX_W) {1'b0}}, p1_ix_q} - p1_delta_q;
      l_first_f_q <= p1_first_f;
      l_first_h_q <= p1_first_h;
      l_first_bg_q <= p1_first_bg;
      l_first_hres_q <= p1_first_hres;
      l_x_q <= p1_x_q;
      l_zero_q <= p1_zero_q;
      l_negative_q <= p1_negative_q;
      l_row_q <= p1_row_q;
      l_ix_res_q <= p1_ix_res_q;
      l_bc_res_q <= mod_add(mod_add(p1_rb_res_q, mod_neg(p1_rc_res_q, bound_modulus), bound_modulus),
                            p1_delta_res_q, bound_modulus);
      l_bounds_q <= p1_bounds;
      l_ctx_q <= row_ctx_i;
      l_c_res_q <= p1_c_res;
    end
  end

  // Ra has three copies that load together: one for the q3 compares, one for the
  // reconstruction and one for the run unit, so that none of them drives all three. The first
  // pixel of a line takes Ra from the row above, loaded as it enters the loop stage: lines never
  // overlap in the loop, so no other pixel writes Ra then
  reg [PX_W-1:0] ra_q;
  reg [MOD_W-1:0] ra_res_q;
  (* keep *) reg [PX_W-1:0] ra_bound_q;
  (* keep *) reg [PX_W-1:0] ra_run_q;
  wire [PX_W-1:0] ra_now;
  wire [PX_W-1:0] ra_bound_now;
  wire [PX_W-1:0] ra_run_now;
  wire [MOD_W-1:0] ra_res_now;

  assign ra_now = ra_q;
  assign ra_bound_now = ra_bound_q;
  assign ra_run_now = ra_run_q;
  assign ra_res_now = ra_res_q;

  // q3 as a one-hot level from the compares, then the bank one-hot after sign merging:
  // (q1, q2) decided the sign ahead unless both are zero
  wire [BOUNDS-1:0] reached;
  wire [Q_W-1:0] unused_q3;
  reg [LEVELS-1:0] level;
  reg level_seen;
  reg [CTX_BANKS-1:0] bank_hot;
  wire q3_negative;
  wire negative;
  wire run_start;
  integer level_index;

  fb_gradq_sel #(
      .MAX_BITS(MAX_BITS)
  ) u_q3 (
      .value_i(ra_bound_now),
      .bounds_i(l_bounds_q),
      .reached_o(reached),
      .q_o(unused_q3)
  );

  always @(*) begin
    level_seen = 1'b0;
    for (level_index = 0; level_index < BOUNDS; level_index = level_index + 1) begin
      level[level_index] = reached[level_index] && !level_seen;
      level_seen = level_seen || reached[level_index];
    end
    level[BOUNDS] = !level_seen;
    for (level_index = 0; level_index < CTX_BANKS; level_index = level_index + 1) begin
      if (l_zero_q) begin
        bank_hot[level_index] = (level_index < CENTER) ? 1'b0 : (level[level_index] ||
            level[2*CENTER-level_index]);
      end else if (l_negative_q) begin
        bank_hot[level_index] = level[2*CENTER-level_index];
      end else begin
        bank_hot[level_index] = level[level_index];
      end
    end
  end

  assign q3_negative = |level[CENTER-1:0];
  assign negative = l_zero_q ? q3_negative : l_negative_q;
  assign run_start = l_zero_q && level[CENTER];

  // binary bank for the store and the checkers
  reg [CTX_BANK_W-1:0] bank;

  always @(*) begin
    bank = {CTX_BANK_W{1'b0}};
    for (level_index = 0; level_index < CTX_BANKS; level_index = level_index + 1) begin
      if (bank_hot[level_index]) begin
        bank = bank | level_index[CTX_BANK_W-1:0];
      end
    end
  end

  // stage U and write registers, declared here for forwarding; the banks are kept one-hot too
  reg u_valid_q;
  reg [CTX_BANK_W-1:0] u_bank_q;
  reg [CTX_BANKS-1:0] u_bank_hot_q;
  reg [CTX_ROW_W-1:0] u_row_q;
  reg [CTX_W-1:0] u_ctx_q;
  reg [MOD_W-1:0] u_c_res_q;
  reg [MOD_W-1:0] u_c_res_down_q;
  reg [MOD_W-1:0] u_c_res_up_q;
  reg [SCALED_W-1:0] u_err_scaled_q;
  reg w_valid_q;
  reg [CTX_BANK_W-1:0] w_bank_q;
  reg [CTX_BANKS-1:0] w_bank_hot_q;
  reg [CTX_ROW_W-1:0] w_row_q;
  reg [CTX_W-1:0] w_ctx_q;
  reg [MOD_W-1:0] w_c_res_q;

  wire [ERR_W-1:0] u_err;
  wire [CTX_W-1:0] u_ctx_new;
  wire [MOD_W-1:0] u_c_res_new;
  wire u_step_down;
  wire u_step_up;
  wire [VARIANTS*CTX_C_W-1:0] u_variant_c;
  wire [VARIANTS*MOD_W-1:0] u_variant_c_res;

  fb_ctx_fwd #(
      .MAX_BITS(MAX_BITS)
  ) u_fwd (
      .err_scaled_i(u_err_scaled_q),
      .range_scaled_i(update_range_q),
      .half_scaled_i(update_half_q),
      .range_i(update_plain_range_q),
      .inverse_i(update_inverse_q),
      .ctx_i(u_ctx_q),
      .c_res_i(u_c_res_q),
      .c_res_down_i(u_c_res_down_q),
      .c_res_up_i(u_c_res_up_q),
      .err_o(u_err),
      .ctx_o(u_ctx_new),
      .c_res_o(u_c_res_new),
      .step_down_o(u_step_down),
      .step_up_o(u_step_up),
      .variant_c_o(u_variant_c),
      .variant_c_res_o(u_variant_c_res)
  );

  // candidate context: previous pixel, then the write in flight, then the row. The row
  // matches come from registers, so only the bank is late, and the previous pixel's C is
  // one of three values picked by its two compares
  wire hit_u;
  wire hit_w;
  wire [CANDIDATES-1:0] select;
  reg [CTX_W-1:0] row_choice;
  wire [CTX_W-1:0] ctx_now;
  wire [CANDIDATES*CTX_C_W-1:0] cand_c;
  wire [CANDIDATES*MOD_W-1:0] cand_c_res;
  integer candidate;

  assign hit_u = u_valid_q && (u_row_q == l_row_q) && |(u_bank_hot_q & bank_hot);
  assign hit_w = w_valid_q && (w_row_q == l_row_q) && |(w_bank_hot_q & bank_hot);
  assign select[CTX_BANKS-1:0] = (hit_u || hit_w) ? {CTX_BANKS{1'b0}} : bank_hot;
  assign select[CAND_W] = hit_w && !hit_u;
  assign select[CAND_U_DOWN] = hit_u && u_step_down;
  assign select[CAND_U_KEEP] = hit_u && !u_step_down && !u_step_up;
  assign select[CAND_U_UP] = hit_u && u_step_up;

  generate
    for (bank_index = 0; bank_index < CTX_BANKS; bank_index = bank_index + 1) begin : g_cand
      assign cand_c[bank_index*CTX_C_W+:CTX_C_W] = l_ctx_q[bank_index*CTX_W+CTX_C_LSB+:CTX_C_W];
    end
  endgenerate

  assign cand_c[CTX_BANKS*CTX_C_W+:CTX_C_W] = w_ctx_q[CTX_C_LSB+:CTX_C_W];
  assign cand_c[CAND_U_DOWN*CTX_C_W+:VARIANTS*CTX_C_W] = u_variant_c;
  assign cand_c_res = {u_variant_c_res, w_c_res_q, l_c_res_q};

  always @(*) begin
    row_choice = {CTX_W{1'b0}};
    for (candidate = 0; candidate < CTX_BANKS; candidate = candidate + 1) begin
      if (bank_hot[candidate]) begin
        row_choice = row_choice | l_ctx_q[candidate*CTX_W+:CTX_W];
      end
    end
  end

  assign ctx_now = hit_u ? u_ctx_new : (hit_w ? w_ctx_q : row_choice);

  // prediction, reconstruction and the scaled error
  wire [PX_W-1:0] rx;
  wire [MOD_W-1:0] rx_res;
  wire [SCALED_W-1:0] err_scaled;
  wire [CTX_C_W-1:0] c_now;
  wire [MOD_W-1:0] c_res_now;

  fb_ctx_recon #(
      .MAX_BITS(MAX_BITS),
      .XFORM(XFORM)
  ) u_recon (
      .ra_i(ra_now),
      .ra_res_i(ra_res_now),
      .ix_i(l_ix_q),
      .rb_i(l_rb_q),
      .rc_i(l_rc_q),
      .bc_diff_i(l_bc_diff_q),
      .delta_i(l_delta_q),
      .rbx_i(l_rbx_q),
      .ix_res_i(l_ix_res_q),
      .bc_res_i(l_bc_res_q),
      .delta_res_i(l_delta_res_q),
      .rbx_res_i(l_rbx_res_q),
      .near_i(loop_near_q),
      .maxval_i(loop_maxval),
      .maxval_res_i(loop_maxval_res_q),
      .cand_c_i(cand_c),
      .cand_c_res_i(cand_c_res),
      .select_i(select),
      .negative_i(negative),
      .rx_o(rx),
      .rx_res_o(rx_res),
      .err_scaled_o(err_scaled),
      .c_o(c_now),
      .c_res_o(c_res_now)
  );

  wire l_regular;
  assign l_regular = l_valid_q && !run_start;

  // residues of C - 1 and C + 1 for the next pixel's forwarding, formed after the select
  wire [MOD_W-1:0] modulus;
  wire [MOD_W-1:0] one_res;

  assign modulus = {loop_near_q, 1'b1};
  assign one_res = (loop_near_q == {NEAR_W{1'b0}}) ? {MOD_W{1'b0}} : {{(MOD_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ra_q <= {PX_W{1'b0}};
      ra_bound_q <= {PX_W{1'b0}};
      ra_run_q <= {PX_W{1'b0}};
      ra_res_q <= {MOD_W{1'b0}};
    end else if (advance_i && p1_valid_q && p1_first_q) begin
      ra_q <= p1_rb_q[PX_W-1:0];
      ra_bound_q <= p1_rb_q[PX_W-1:0];
      ra_run_q <= p1_rb_q[PX_W-1:0];
      ra_res_q <= p1_rb_res_q;
    end else if (ra_load_i) begin
      ra_q <= ra_value_i;
      ra_bound_q <= ra_value_i;
      ra_run_q <= ra_value_i;
      ra_res_q <= ra_res_i;
    end else if (advance_i && l_regular) begin
      ra_q <= rx;
      ra_bound_q <= rx;
      ra_run_q <= rx;
      ra_res_q <= rx_res;
    end else if (advance_i && fast_i) begin
      ra_q <= l_ix_q;
      ra_bound_q <= l_ix_q;
      ra_run_q <= l_ix_q;
      ra_res_q <= l_ix_res_q;
    end
  end


  assign verdict_o = l_valid_q && l_zero_q;
  assign verdict_run_o = run_start;
  // found beside q3, so that a run stopping at its first pixel is known as early as the run. With
  // the transform the run's first sample is Ra + g(x) - g(x - 1), clamped: inside the range it
  // differs from Ix when Ix - g(x) + g(x - 1) differs from Ra
  generate
    if (XFORM != 0) begin : g_differs_shift
      wire [NB_W-1:0] first_sample;
      wire first_under;
      wire first_over;

      assign first_sample = {2'b00, ra_run_now} + l_delta_q;
      assign first_under = first_sample[NB_W-1];
      assign first_over = !first_sample[NB_W-1] && (first_sample[NB_W-2:0] > {1'b0, loop_maxval});
      assign verdict_differs_o = first_under ? (l_ix_q != {PX_W{1'b0}}) :
          (first_over ? (l_ix_q != loop_maxval) : (l_ix_shift_q != {2'b00, ra_run_now}));
    end else begin : g_differs_plain
      assign verdict_differs_o = (l_ix_q != ra_run_now);
      /* verilator lint_off UNUSEDSIGNAL */
      wire shift_unused;
      assign shift_unused = ^l_ix_shift_q;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate
  assign run_value_o = ra_run_now;
  assign run_gm_o = l_gm_q;
  assign run_gm_res_o = l_gm_res_q;
  assign first_f_o = l_first_f_q;
  assign first_h_o = l_first_h_q;
  assign first_bg_o = l_first_bg_q;
  assign first_hres_o = l_first_hres_q;
  assign run_res_o = ra_res_now;
  // a run that stops at its first pixel at NEAR 0 reconstructs it as its source value here
  assign recon_valid_o = l_regular || fast_i;
  assign recon_x_o = l_x_q;
  assign recon_value_o = fast_i ? l_ix_q : rx;

  // stage U: full update of the context, symbol out
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
    end else if (advance_i) begin
      u_valid_q <= l_regular;
    end
  end

  always @(posedge clk_i) begin
    if (advance_i && l_regular) begin
      u_bank_q <= bank;
      u_bank_hot_q <= bank_hot;
      u_row_q <= l_row_q;
      u_ctx_q <= ctx_now;
      u_ctx_q[CTX_C_LSB+:CTX_C_W] <= c_now;
      u_c_res_q <= c_res_now;
      u_c_res_down_q <= mod_add(c_res_now, mod_neg(one_res, modulus), modulus);
      u_c_res_up_q <= mod_add(c_res_now, one_res, modulus);
      u_err_scaled_q <= err_scaled;
    end
  end

  assign sym_valid_o = u_valid_q;
  assign sym_o[SYM_TYPE_LSB+:SYM_TYPE_W] = SYM_REGULAR;
  assign sym_o[SYM_ERR_LSB+:ERR_W] = u_err;
  assign sym_o[SYM_A_LSB+:CTX_A_W] = u_ctx_q[CTX_A_LSB+:CTX_A_W];
  assign sym_o[SYM_N_LSB+:CTX_N_W] = u_ctx_q[CTX_N_LSB+:CTX_N_W];
  assign sym_o[SYM_B_LSB+:CTX_B_W] = u_ctx_q[CTX_B_LSB+:CTX_B_W];
  assign sym_o[SYM_PAYLOAD_W-1:SYM_B_LSB+CTX_B_W] = {(SYM_PAYLOAD_W - SYM_B_LSB - CTX_B_W) {1'b0}};

  // write register: the update reaches the store one cycle later
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (advance_i) begin
      w_valid_q <= u_valid_q;
    end
  end

  always @(posedge clk_i) begin
    if (advance_i && u_valid_q) begin
      w_bank_q <= u_bank_q;
      w_bank_hot_q <= u_bank_hot_q;
      w_row_q <= u_row_q;
      w_ctx_q <= u_ctx_new;
      w_c_res_q <= u_c_res_new;
    end
  end

  assign wr_en_o = w_valid_q;
  assign wr_bank_o = w_bank_q;
  assign wr_row_o = w_row_q;
  assign wr_ctx_o = w_ctx_q;
  assign zero_pending_o = (p1_valid_q && p1_zero_q) || (l_valid_q && l_zero_q);
  assign old_word_pending_o = (p1_valid_q && p1_zero_q && (p1_x_q[PX_X_W-1:POS_BITS] != word_i)) ||
      (l_valid_q && l_zero_q && (l_x_q[PX_X_W-1:POS_BITS] != word_i));
  // the last write needs no wait: it lands before the next line's first read
  assign busy_o = p1_valid_q || l_valid_q || u_valid_q;

endmodule
