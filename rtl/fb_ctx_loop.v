module fb_ctx_loop #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    advance_i,
    near_i,
    maxval_i,
    maxval_res_i,
    range_scaled_i,
    half_scaled_i,
    inverse_i,
    t1_i,
    t2_i,
    t3_i,
    issue_i,
    issue_ix_i,
    issue_rb_i,
    issue_rc_i,
    issue_ix_res_i,
    issue_rb_res_i,
    issue_rc_res_i,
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
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2;
  localparam integer BOUNDS_W = 8 * CMP_W;
  localparam integer ROW_CTX_W = CTX_BANKS * CTX_W;
  localparam integer THR_W = CTX_B_W + 3;
  localparam integer Q_W = 4;
  localparam integer SUM_W = PX_W + 2;
  localparam [CTX_BANK_W-1:0] CENTER_BANK = 4;
  localparam integer POS_BITS = 3;

  input wire clk_i;
  input wire rst_ni;
  input wire advance_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [MOD_W-1:0] maxval_res_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [SCALED_W-1:0] half_scaled_i;
  input wire [SCALED_W-1:0] inverse_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  input wire issue_i;
  input wire [PX_W-1:0] issue_ix_i;
  input wire [PX_W-1:0] issue_rb_i;
  input wire [PX_W-1:0] issue_rc_i;
  input wire [MOD_W-1:0] issue_ix_res_i;
  input wire [MOD_W-1:0] issue_rb_res_i;
  input wire [MOD_W-1:0] issue_rc_res_i;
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

  // copies of the line constants for each stage, loaded from the line registers during the
  // line head and kept apart, so that no register drives the whole loop from afar
  (* keep *) reg [NEAR_W-1:0] res_near_q;
  (* keep *) reg [NEAR_W-1:0] bound_near_q;
  (* keep *) reg [THRESH_W-1:0] bound_t1_q;
  (* keep *) reg [THRESH_W-1:0] bound_t2_q;
  (* keep *) reg [THRESH_W-1:0] bound_t3_q;
  (* keep *) reg [NEAR_W-1:0] loop_near_q;
  (* keep *) reg [PX_W-1:0] loop_maxval_q;
  (* keep *) reg [MOD_W-1:0] loop_maxval_res_q;
  (* keep *) reg [NEAR_W-1:0] update_near_q;
  (* keep *) reg [SCALED_W-1:0] update_range_q;
  (* keep *) reg [SCALED_W-1:0] update_half_q;
  (* keep *) reg [SCALED_W-1:0] update_inverse_q;

  always @(posedge clk_i) begin
    res_near_q <= near_i;
    bound_near_q <= near_i;
    bound_t1_q <= t1_i;
    bound_t2_q <= t2_i;
    bound_t3_q <= t3_i;
    loop_near_q <= near_i;
    loop_maxval_q <= maxval_i;
    loop_maxval_res_q <= maxval_res_i;
    update_near_q <= near_i;
    update_range_q <= range_scaled_i;
    update_half_q <= half_scaled_i;
    update_inverse_q <= inverse_i;
  end

  // residue arithmetic modulo 2 * NEAR + 1
  wire [MOD_W-1:0] bound_modulus;
  wire [MOD_W-1:0] modulus;
  wire [MOD_W-1:0] update_modulus;

  assign bound_modulus = {bound_near_q, 1'b1};
  assign modulus = {loop_near_q, 1'b1};
  assign update_modulus = {update_near_q, 1'b1};

  function [MOD_W-1:0] mod_add;
    input [MOD_W-1:0] left;
    input [MOD_W-1:0] right;
    input [MOD_W-1:0] base;
    reg [  MOD_W:0] sum;
    reg [MOD_W-1:0] wrapped;
    begin
      sum = {1'b0, left} + {1'b0, right};
      wrapped = sum[MOD_W-1:0] - base;
      mod_add = (sum >= {1'b0, base}) ? wrapped : sum[MOD_W-1:0];
    end
  endfunction

  function [MOD_W-1:0] mod_neg;
    input [MOD_W-1:0] value;
    input [MOD_W-1:0] base;
    begin
      mod_neg = (value == {MOD_W{1'b0}}) ? {MOD_W{1'b0}} : (base - value);
    end
  endfunction

  // stage P1: the context row arrives, residues of C and the bounds are formed
  reg p1_valid_q;
  reg [PX_W-1:0] p1_ix_q;
  reg [PX_W-1:0] p1_rb_q;
  reg [PX_W-1:0] p1_rc_q;
  reg [MOD_W-1:0] p1_ix_res_q;
  reg [MOD_W-1:0] p1_rb_res_q;
  reg [MOD_W-1:0] p1_rc_res_q;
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
      p1_ix_res_q <= issue_ix_res_i;
      p1_rb_res_q <= issue_rb_res_i;
      p1_rc_res_q <= issue_rc_res_i;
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
      .MAX_BITS(MAX_BITS)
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
      fb_resid #(
          .VALUE_W(CTX_C_W),
          .SIGNED (1)
      ) u_c_res (
          .value_i(row_ctx_i[bank_index*CTX_W+CTX_C_LSB+:CTX_C_W]),
          .near_i (res_near_q),
          .res_o  (p1_c_res[bank_index*MOD_W+:MOD_W])
      );
    end
  endgenerate

  // stage L: the loop, closed through Ra in one cycle
  reg l_valid_q;
  reg [PX_W-1:0] l_ix_q;
  reg [PX_W-1:0] l_rb_q;
  reg [PX_W-1:0] l_rc_q;
  reg [PX_X_W-1:0] l_x_q;
  reg l_first_q;
  reg l_zero_q;
  reg l_negative_q;
  reg [CTX_ROW_W-1:0] l_row_q;
  reg [MOD_W-1:0] l_ix_res_q;
  reg [MOD_W-1:0] l_rb_res_q;
  reg [MOD_W-1:0] l_bc_res_q;
  reg [BOUNDS_W-1:0] l_bounds_q;
  reg [ROW_CTX_W-1:0] l_ctx_q;
  reg [CTX_BANKS*MOD_W-1:0] l_c_res_q;
  reg [PX_W-1:0] ra_q;
  reg [MOD_W-1:0] ra_res_q;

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
      l_x_q <= p1_x_q;
      l_first_q <= p1_first_q;
      l_zero_q <= p1_zero_q;
      l_negative_q <= p1_negative_q;
      l_row_q <= p1_row_q;
      l_ix_res_q <= p1_ix_res_q;
      l_rb_res_q <= p1_rb_res_q;
      l_bc_res_q <= mod_add(p1_rb_res_q, mod_neg(p1_rc_res_q, bound_modulus), bound_modulus);
      l_bounds_q <= p1_bounds;
      l_ctx_q <= row_ctx_i;
      l_c_res_q <= p1_c_res;
    end
  end

  wire [PX_W-1:0] ra_now;
  wire [MOD_W-1:0] ra_res_now;
  wire [Q_W-1:0] q3;
  wire q3_zero;
  wire q3_negative;
  wire [Q_W-1:0] q3_magnitude;
  wire negative;
  wire [CTX_BANK_W-1:0] bank;
  wire run_start;

  // x = 0 takes Ra from the row above
  assign ra_now = l_first_q ? l_rb_q : ra_q;
  assign ra_res_now = l_first_q ? l_rb_res_q : ra_res_q;

  fb_gradq_sel #(
      .MAX_BITS(MAX_BITS)
  ) u_q3 (
      .value_i(ra_now),
      .bounds_i(l_bounds_q),
      .q_o(q3)
  );

  // sign merging: (q1, q2) decided the sign ahead unless both are zero
  assign q3_zero = (q3 == {Q_W{1'b0}});
  assign q3_negative = q3[Q_W-1];
  assign q3_magnitude = q3_negative ? (~q3 + 1'b1) : q3;
  assign negative = l_zero_q ? q3_negative : l_negative_q;
  assign bank = (l_zero_q || (negative == q3_negative)) ? (CENTER_BANK + q3_magnitude) :
      (CENTER_BANK - q3_magnitude);
  assign run_start = l_zero_q && q3_zero;

  // negated residues of the candidates' C, from registers and off the loop
  wire [CTX_BANKS*MOD_W-1:0] l_c_neg_res;

  generate
    for (bank_index = 0; bank_index < CTX_BANKS; bank_index = bank_index + 1) begin : g_c_neg
      assign l_c_neg_res[bank_index*MOD_W+:MOD_W] = mod_neg(
          l_c_res_q[bank_index*MOD_W+:MOD_W], modulus
      );
    end
  endgenerate

  // stage U and write registers, declared here for forwarding
  reg u_valid_q;
  reg [CTX_BANK_W-1:0] u_bank_q;
  reg [CTX_ROW_W-1:0] u_row_q;
  reg [CTX_W-1:0] u_ctx_q;
  reg [MOD_W-1:0] u_c_res_q;
  reg [THR_W-1:0] u_dec_thr_q;
  reg [THR_W-1:0] u_inc_thr_q;
  reg [SCALED_W-1:0] u_err_scaled_q;
  reg w_valid_q;
  reg [CTX_BANK_W-1:0] w_bank_q;
  reg [CTX_ROW_W-1:0] w_row_q;
  reg [CTX_W-1:0] w_ctx_q;
  reg [MOD_W-1:0] w_c_res_q;

  wire [SCALED_W-1:0] u_err_reduced;
  wire [CTX_C_W-1:0] u_c_fast;
  wire u_step_down;
  wire u_step_up;
  wire [CTX_W-1:0] u_ctx_new;

  fb_modred #(
      .WIDTH(SCALED_W)
  ) u_modred (
      .err_i  (u_err_scaled_q),
      .range_i(update_range_q[SCALED_W-2:0]),
      .half_i (update_half_q[SCALED_W-2:0]),
      .err_o  (u_err_reduced)
  );

  // C of the previous pixel's context by two compares, for the loop
  fb_ctxbias #(
      .MAX_BITS(MAX_BITS)
  ) u_bias (
      .err_scaled_i(u_err_scaled_q),
      .range_scaled_i(update_range_q),
      .half_scaled_i(update_half_q),
      .dec_thr_i(u_dec_thr_q),
      .inc_thr_i(u_inc_thr_q),
      .c_i(u_ctx_q[CTX_C_LSB+:CTX_C_W]),
      .c_o(u_c_fast),
      .step_down_o(u_step_down),
      .step_up_o(u_step_up)
  );

  wire [MOD_W-1:0] u_c_res_down;
  wire [MOD_W-1:0] u_c_res_up;
  wire [MOD_W-1:0] u_c_res_new;
  wire [MOD_W-1:0] one_res;

  assign one_res = (update_near_q == {NEAR_W{1'b0}}) ? {MOD_W{1'b0}} : {{(MOD_W - 1) {1'b0}}, 1'b1};
  assign u_c_res_down = mod_add(u_c_res_q, mod_neg(one_res, update_modulus), update_modulus);
  assign u_c_res_up = mod_add(u_c_res_q, one_res, update_modulus);
  assign u_c_res_new = u_step_down ? u_c_res_down : (u_step_up ? u_c_res_up : u_c_res_q);

  // candidate context: previous pixel, then the write in flight, then the row
  wire hit_u;
  wire hit_w;
  reg [CTX_W-1:0] row_choice;
  reg [MOD_W-1:0] row_c_res;
  reg [MOD_W-1:0] row_c_neg_res;
  wire [CTX_C_W-1:0] c_now;
  wire [MOD_W-1:0] c_signed_res;
  wire [CTX_W-1:0] ctx_now;
  wire [MOD_W-1:0] c_res_now;

  // row matches come from registers, so only the bank is late
  wire u_row_match;
  wire w_row_match;

  assign u_row_match = u_valid_q && (u_row_q == l_row_q);
  assign w_row_match = w_valid_q && (w_row_q == l_row_q);
  assign hit_u = u_row_match && (u_bank_q == bank);
  assign hit_w = w_row_match && (w_bank_q == bank);

  integer candidate;
  always @(*) begin
    row_choice = l_ctx_q[0+:CTX_W];
    row_c_res = l_c_res_q[0+:MOD_W];
    row_c_neg_res = l_c_neg_res[0+:MOD_W];
    for (candidate = 1; candidate < CTX_BANKS; candidate = candidate + 1) begin
      if (bank == candidate[CTX_BANK_W-1:0]) begin
        row_choice = l_ctx_q[candidate*CTX_W+:CTX_W];
        row_c_res = l_c_res_q[candidate*MOD_W+:MOD_W];
        row_c_neg_res = l_c_neg_res[candidate*MOD_W+:MOD_W];
      end
    end
  end

  assign c_now = hit_u ? u_c_fast : (hit_w ? w_ctx_q[CTX_C_LSB+:CTX_C_W] :
      row_choice[CTX_C_LSB+:CTX_C_W]);
  assign c_signed_res = hit_u ? (negative ? mod_neg(
      u_c_res_new, modulus
  ) : u_c_res_new) : (hit_w ? (negative ? mod_neg(
      w_c_res_q, modulus
  ) : w_c_res_q) : (negative ? row_c_neg_res : row_c_res));
  assign ctx_now = hit_u ? u_ctx_new : (hit_w ? w_ctx_q : row_choice);
  assign c_res_now = hit_u ? u_c_res_new : (hit_w ? w_c_res_q : row_c_res);

  // prediction and its residue
  wire [PX_W-1:0] med;
  reg [MOD_W-1:0] med_res;
  wire signed [SUM_W-1:0] corrected;
  wire signed [SUM_W-1:0] c_wide;
  wire below;
  wire above;
  wire [PX_W-1:0] px;
  wire [MOD_W-1:0] px_res;

  fb_med #(
      .MAX_BITS(MAX_BITS)
  ) u_med (
      .ra_i(ra_now),
      .rb_i(l_rb_q),
      .rc_i(l_rc_q),
      .px_o(med)
  );

  // mirrors the cases of the predictor
  always @(*) begin
    if (l_rb_q >= l_rc_q) begin
      if (ra_now <= l_rc_q) begin
        med_res = mod_add(ra_res_now, l_bc_res_q, modulus);
      end else begin
        med_res = (ra_now >= l_rb_q) ? ra_res_now : l_rb_res_q;
      end
    end else begin
      if (ra_now >= l_rc_q) begin
        med_res = mod_add(ra_res_now, l_bc_res_q, modulus);
      end else begin
        med_res = (ra_now >= l_rb_q) ? l_rb_res_q : ra_res_now;
      end
    end
  end

  assign c_wide = {{(SUM_W - CTX_C_W) {c_now[CTX_C_W-1]}}, c_now};
  assign corrected = negative ? ($signed({2'b00, med}) - c_wide) : ($signed({2'b00, med}) + c_wide);
  assign below = corrected < 0;
  assign above = corrected > $signed({2'b00, loop_maxval_q});
  assign px = below ? {PX_W{1'b0}} : (above ? loop_maxval_q : corrected[PX_W-1:0]);
  assign px_res = below ? {MOD_W{1'b0}} : (above ? loop_maxval_res_q : mod_add(
      med_res, c_signed_res, modulus
  ));

  // reconstruction within NEAR, congruent to the prediction. Its offset from Ix is found from
  // (Ix - Px) mod 2 NEAR + 1, which is formed for every candidate C and both signs beside q3,
  // then for the three cases of the predictor, so only selects follow the clamp of Px
  localparam integer RES_W = MOD_W + 1;
  localparam integer CANDIDATES = CTX_BANKS + 2;

  function signed [RES_W-1:0] offset_of;
    input [MOD_W-1:0] difference;
    input [NEAR_W-1:0] near;
    input [MOD_W-1:0] base;
    begin
      offset_of = ({1'b0, difference} > {2'b00, near}) ? ({1'b0, difference} - {1'b0, base}) :
          {1'b0, difference};
    end
  endfunction

  wire [CANDIDATES*MOD_W-1:0] candidate_res;
  wire [CANDIDATES*MOD_W-1:0] ix_less_c;
  wire [CANDIDATES*MOD_W-1:0] ix_plus_c;
  reg [MOD_W-1:0] row_less_c;
  reg [MOD_W-1:0] row_plus_c;
  wire [MOD_W-1:0] chosen_less_c;
  wire [MOD_W-1:0] chosen_plus_c;
  wire [MOD_W-1:0] ix_less_signed_c;
  wire [MOD_W-1:0] med_sum_res;
  wire signed [RES_W-1:0] offset_sum;
  wire signed [RES_W-1:0] offset_ra;
  wire signed [RES_W-1:0] offset_rb;
  reg signed [RES_W-1:0] offset_med;
  wire signed [RES_W-1:0] offset_below;
  wire signed [RES_W-1:0] offset_above;
  wire signed [RES_W-1:0] offset;

  assign candidate_res = {w_c_res_q, u_c_res_new, l_c_res_q};

  generate
    for (bank_index = 0; bank_index < CANDIDATES; bank_index = bank_index + 1) begin : g_ix_c
      assign ix_less_c[bank_index*MOD_W+:MOD_W] = mod_add(
          l_ix_res_q, mod_neg(candidate_res[bank_index*MOD_W+:MOD_W], modulus), modulus
      );
      assign ix_plus_c[bank_index*MOD_W+:MOD_W] = mod_add(
          l_ix_res_q, candidate_res[bank_index*MOD_W+:MOD_W], modulus
      );
    end
  endgenerate

  always @(*) begin
    row_less_c = ix_less_c[0+:MOD_W];
    row_plus_c = ix_plus_c[0+:MOD_W];
    for (candidate = 1; candidate < CTX_BANKS; candidate = candidate + 1) begin
      if (bank == candidate[CTX_BANK_W-1:0]) begin
        row_less_c = ix_less_c[candidate*MOD_W+:MOD_W];
        row_plus_c = ix_plus_c[candidate*MOD_W+:MOD_W];
      end
    end
  end

  assign chosen_less_c = hit_u ? ix_less_c[CTX_BANKS*MOD_W+:MOD_W] :
      (hit_w ? ix_less_c[(CTX_BANKS+1)*MOD_W+:MOD_W] : row_less_c);
  assign chosen_plus_c = hit_u ? ix_plus_c[CTX_BANKS*MOD_W+:MOD_W] :
      (hit_w ? ix_plus_c[(CTX_BANKS+1)*MOD_W+:MOD_W] : row_plus_c);
  assign ix_less_signed_c = negative ? chosen_plus_c : chosen_less_c;

  assign med_sum_res = mod_add(ra_res_now, l_bc_res_q, modulus);
  assign offset_sum = offset_of(
      mod_add(ix_less_signed_c, mod_neg(med_sum_res, modulus), modulus), loop_near_q, modulus
  );
  assign offset_ra = offset_of(
      mod_add(ix_less_signed_c, mod_neg(ra_res_now, modulus), modulus), loop_near_q, modulus
  );
  assign offset_rb = offset_of(
      mod_add(ix_less_signed_c, mod_neg(l_rb_res_q, modulus), modulus), loop_near_q, modulus
  );

  // the cases of the predictor once more
  always @(*) begin
    if (l_rb_q >= l_rc_q) begin
      if (ra_now <= l_rc_q) begin
        offset_med = offset_sum;
      end else begin
        offset_med = (ra_now >= l_rb_q) ? offset_ra : offset_rb;
      end
    end else begin
      if (ra_now >= l_rc_q) begin
        offset_med = offset_sum;
      end else begin
        offset_med = (ra_now >= l_rb_q) ? offset_rb : offset_ra;
      end
    end
  end

  assign offset_below = offset_of(l_ix_res_q, loop_near_q, modulus);
  assign offset_above = offset_of(
      mod_add(l_ix_res_q, mod_neg(loop_maxval_res_q, modulus), modulus), loop_near_q, modulus
  );
  assign offset = below ? offset_below : (above ? offset_above : offset_med);

  wire [PX_W-1:0] rx;
  wire [MOD_W-1:0] rx_res;
  wire [SCALED_W-1:0] err_scaled;
  wire signed [SCALED_W-1:0] offset_wide;
  wire signed [SCALED_W-1:0] ix_wide;
  wire signed [SCALED_W-1:0] px_wide;
  wire signed [SCALED_W-1:0] rx_raw;
  wire signed [SCALED_W-1:0] error_step;
  wire signed [SCALED_W-1:0] error_step_negated;
  wire rx_below;
  wire rx_above;

  assign offset_wide = {{(SCALED_W - RES_W) {offset[RES_W-1]}}, offset};
  assign ix_wide = {2'b00, l_ix_q};
  assign px_wide = {2'b00, px};
  assign rx_raw = ix_wide - offset_wide;
  assign rx_below = rx_raw < 0;
  assign rx_above = rx_raw > $signed({2'b00, loop_maxval_q});
  assign rx = rx_below ? {PX_W{1'b0}} : (rx_above ? loop_maxval_q : rx_raw[PX_W-1:0]);
  assign rx_res = rx_below ? {MOD_W{1'b0}} : (rx_above ? loop_maxval_res_q : px_res);

  // quantized error times 2 * NEAR + 1, sign applied, before modulo reduction
  assign error_step = ix_wide - px_wide - offset_wide;
  assign error_step_negated = px_wide + offset_wide - ix_wide;
  assign err_scaled = negative ? error_step_negated : error_step;

  wire l_regular;
  assign l_regular = l_valid_q && !run_start;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ra_q <= {PX_W{1'b0}};
      ra_res_q <= {MOD_W{1'b0}};
    end else if (ra_load_i) begin
      ra_q <= ra_value_i;
      ra_res_q <= ra_res_i;
    end else if (advance_i && l_regular) begin
      ra_q <= rx;
      ra_res_q <= rx_res;
    end else if (advance_i && fast_i) begin
      ra_q <= l_ix_q;
      ra_res_q <= l_ix_res_q;
    end
  end

  // thresholds of the resolved context for the next pixel's fast C
  wire [THR_W-1:0] dec_thr;
  wire [THR_W-1:0] inc_thr;

  fb_ctxthr u_thr (
      .b_i(ctx_now[CTX_B_LSB+:CTX_B_W]),
      .n_i(ctx_now[CTX_N_LSB+:CTX_N_W]),
      .dec_thr_o(dec_thr),
      .inc_thr_o(inc_thr)
  );

  assign verdict_o = l_valid_q && l_zero_q;
  assign verdict_run_o = run_start;
  // found beside q3, so that a run stopping at its first pixel is known as early as the run
  assign verdict_differs_o = (l_ix_q != ra_now);
  assign run_value_o = ra_now;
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
      u_row_q <= l_row_q;
      u_ctx_q <= ctx_now;
      u_c_res_q <= c_res_now;
      u_dec_thr_q <= dec_thr;
      u_inc_thr_q <= inc_thr;
      u_err_scaled_q <= err_scaled;
    end
  end

  // the reduced error is an exact multiple of 2 * NEAR + 1, so the odd inverse divides it
  wire [SCALED_W-1:0] quotient;
  wire [ERR_W-1:0] u_err;

  assign quotient = u_err_reduced * update_inverse_q;

  generate
    if (ERR_W > SCALED_W) begin : g_error_extend
      assign u_err = {{(ERR_W - SCALED_W) {quotient[SCALED_W-1]}}, quotient};
    end else begin : g_error_cut
      assign u_err = quotient[ERR_W-1:0];
    end
  endgenerate

  fb_ctxupd #(
      .MAX_BITS(MAX_BITS)
  ) u_update (
      .ctx_i(u_ctx_q),
      .err_i(u_err),
      .err_scaled_i(u_err_reduced),
      .ctx_o(u_ctx_new)
  );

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
      w_bank_q  <= u_bank_q;
      w_row_q   <= u_row_q;
      w_ctx_q   <= u_ctx_new;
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
