module fb_ctxloop_fv #(
    parameter int MAX_BITS = 8,
    parameter int XFORM = 0,
    localparam int NB_W = MAX_BITS + 2 * XFORM,
    localparam int BP_W = MAX_BITS + XFORM
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic [4:0] bits_i,
    input logic [3:0] near_i,
    input logic [15:0] t1_i,
    input logic [15:0] t2_i,
    input logic [15:0] t3_i,
    input logic issue_want_i,
    input logic [MAX_BITS-1:0] issue_ix_i,
    input logic [NB_W-1:0] issue_rb_i,
    input logic [NB_W-1:0] issue_rc_i,
    input logic [NB_W-1:0] issue_delta_i,
    input logic [NB_W-1:0] issue_rbx_i,
    input logic [MAX_BITS-1:0] issue_gm_i,
    input logic [4:0] issue_delta_res_i,
    input logic [4:0] issue_rbx_res_i,
    input logic [4:0] issue_gm_res_i,
    input logic [8*BP_W-1:0] issue_e_word_i,
    input logic [8*MAX_BITS-1:0] issue_g_word_i,
    input logic [8*BP_W-1:0] issue_b_word_i,
    input logic [8*5-1:0] issue_g_res_word_i,
    input logic [4:0] issue_ix_res_i,
    input logic [4:0] issue_rb_res_i,
    input logic [4:0] issue_rc_res_i,
    input logic [8:0] issue_x_i,
    input logic issue_first_i,
    input logic issue_zero_i,
    input logic issue_negative_i,
    input logic [5:0] issue_row_i,
    input logic clear_i,
    input logic [43:0] clear_ctx_i,
    input logic [9*44-1:0] other_ctx_i,
    input logic keep_want_i,
    input logic fast_i,
    input logic [5:0] word_i,
    input logic ra_load_i,
    input logic [MAX_BITS-1:0] ra_value_i,
    input logic [4:0] ra_res_i,
    input logic [3:0] watch_bank,
    input logic [5:0] watch_row
);

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int SCALED_W = MAX_BITS + 2;
  localparam int A_LSB = 0;
  localparam int B_LSB = 21;
  localparam int C_LSB = 29;
  localparam int N_LSB = 37;

  // line constants as the lane derives them
  logic [MAX_BITS-1:0] maxval;
  logic [4:0] unused_mod;
  logic [MAX_BITS:0] range_plain;
  logic [MAX_BITS:0] unused_range_half;
  logic [SCALED_W-1:0] range_scaled;
  logic [SCALED_W-1:0] half_scaled;
  logic [4:0] unused_qbpp;
  logic [6:0] unused_limit;
  logic [20:0] unused_init_a;
  logic [SCALED_W-1:0] inverse;
  logic [4:0] maxval_res;

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(bits_i),
      .near_i(near_i),
      .maxval_o(maxval),
      .mod_o(unused_mod),
      .range_o(range_plain),
      .range_half_o(unused_range_half),
      .range_scaled_o(range_scaled),
      .half_scaled_o(half_scaled),
      .qbpp_o(unused_qbpp),
      .limit_o(unused_limit),
      .init_a_o(unused_init_a),
      .inverse_o(inverse)
  );

  fb_resid_ref #(
      .VALUE_W(MAX_BITS)
  ) u_maxval_res (
      .value_i(maxval),
      .near_i (near_i),
      .res_o  (maxval_res)
  );

  // the loop, with the store replaced by its proved port contract
  logic [BANKS*CTX_W-1:0] row_ctx;
  logic wr_en;
  logic [3:0] wr_bank;
  logic [5:0] wr_row;
  logic [CTX_W-1:0] wr_ctx;
  logic verdict;
  logic verdict_run;
  logic [MAX_BITS-1:0] unused_run_value;
  logic [4:0] unused_run_res;
  logic unused_recon_valid;
  logic [8:0] unused_recon_x;
  logic [MAX_BITS-1:0] unused_recon_value;
  logic sym_valid;
  logic [63:0] unused_sym_low;
  logic unused_zero_pending;
  logic unused_old_word_pending;
  logic unused_verdict_differs;
  logic keep;
  logic busy;
  logic issue;
  logic flush;

  assign flush = verdict && verdict_run;
  assign keep  = flush && keep_want_i;
  assign issue = issue_want_i && !flush;

  // the transform's inputs are free with the transform built in, and held at their grayscale values
  // without it
  logic [NB_W-1:0] delta;
  logic [NB_W-1:0] rbx;
  logic [MAX_BITS-1:0] gm;
  logic [4:0] delta_res;
  logic [4:0] rbx_res;
  logic [4:0] gm_res;
  logic [8*BP_W-1:0] e_word;
  logic [8*MAX_BITS-1:0] g_word;
  logic [8*BP_W-1:0] b_word;
  logic [8*5-1:0] g_res_word;

  if (XFORM != 0) begin : g_xform
    assign delta = issue_delta_i;
    assign rbx = issue_rbx_i;
    assign gm = issue_gm_i;
    assign delta_res = issue_delta_res_i;
    assign rbx_res = issue_rbx_res_i;
    assign gm_res = issue_gm_res_i;
    assign e_word = issue_e_word_i;
    assign g_word = issue_g_word_i;
    assign b_word = issue_b_word_i;
    assign g_res_word = issue_g_res_word_i;
  end else begin : g_plain
    assign delta = '0;
    assign rbx = issue_rb_i;
    assign gm = '0;
    assign delta_res = '0;
    assign rbx_res = issue_rb_res_i;
    assign gm_res = '0;
    assign e_word = '0;
    assign g_word = '0;
    assign b_word = '0;
    assign g_res_word = '0;
  end

  fb_ctx_loop #(
      .MAX_BITS(MAX_BITS),
      .XFORM(XFORM)
  ) u_loop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance_i),
      .near_i(near_i),
      .maxval_i(maxval),
      .maxval_res_i(maxval_res),
      .range_scaled_i(range_scaled),
      .half_scaled_i(half_scaled),
      .range_i(range_plain),
      .inverse_i(inverse),
      .t1_i(t1_i),
      .t2_i(t2_i),
      .t3_i(t3_i),
      .issue_i(issue),
      .issue_ix_i(issue_ix_i),
      .issue_rb_i(issue_rb_i),
      .issue_rc_i(issue_rc_i),
      .issue_delta_i(delta),
      .issue_rbx_i(rbx),
      .issue_gm_i(gm),
      .issue_ix_res_i(issue_ix_res_i),
      .issue_rb_res_i(issue_rb_res_i),
      .issue_rc_res_i(issue_rc_res_i),
      .issue_delta_res_i(delta_res),
      .issue_rbx_res_i(rbx_res),
      .issue_gm_res_i(gm_res),
      .issue_e_word_i(e_word),
      .issue_g_word_i(g_word),
      .issue_b_word_i(b_word),
      .issue_g_res_word_i(g_res_word),
      .issue_x_i(issue_x_i),
      .issue_first_i(issue_first_i),
      .issue_zero_i(issue_zero_i),
      .issue_negative_i(issue_negative_i),
      .issue_row_i(issue_row_i),
      .flush_i(flush),
      .keep_i(keep),
      .fast_i(fast_i),
      .row_ctx_i(row_ctx),
      .wr_en_o(wr_en),
      .wr_bank_o(wr_bank),
      .wr_row_o(wr_row),
      .wr_ctx_o(wr_ctx),
      .ra_load_i(ra_load_i),
      .ra_value_i(ra_value_i),
      .ra_res_i(ra_res_i),
      .verdict_o(verdict),
      .verdict_run_o(verdict_run),
      .verdict_differs_o(unused_verdict_differs),
      .run_value_o(unused_run_value),
      .run_gm_o(),
      .run_gm_res_o(),
      .first_f_o(),
      .first_h_o(),
      .first_bg_o(),
      .first_hres_o(),
      .run_res_o(unused_run_res),
      .recon_valid_o(unused_recon_valid),
      .recon_x_o(unused_recon_x),
      .recon_value_o(unused_recon_value),
      .sym_valid_o(sym_valid),
      .sym_o(),
      .zero_pending_o(unused_zero_pending),
      .old_word_pending_o(unused_old_word_pending),
      .word_i(word_i),
      .busy_o(busy)
  );

  // environment
  logic first_cycle = 1'b1;
  logic [4:0] bits_q;
  logic [3:0] near_q;
  logic [47:0] thresholds_q;
  logic [3:0] watch_bank_q;
  logic [5:0] watch_row_q;

  always @(posedge clk_i) begin
    first_cycle <= 1'b0;
    bits_q <= bits_i;
    near_q <= near_i;
    thresholds_q <= {t1_i, t2_i, t3_i};
    watch_bank_q <= watch_bank;
    watch_row_q <= watch_row;
  end

  function automatic logic well_formed(input logic [CTX_W-1:0] ctx);
    logic [6:0] n;
    logic signed [7:0] b;
    n = ctx[N_LSB+:7];
    b = ctx[B_LSB+:8];
    return n >= 7'd1 && n <= 7'd64 && b <= 8'sd0 && $signed({b[7], b}) > -$signed({2'b00, n});
  endfunction

  always @(*) begin
    if (first_cycle) assume (!rst_ni);
    if (!first_cycle) assume (watch_bank == watch_bank_q && watch_row == watch_row_q);
    // line constants change between lines only, with the loop empty
    if (!first_cycle && (busy || u_loop.w_valid_q)) begin
      assume (bits_i == bits_q && near_i == near_q && {t1_i, t2_i, t3_i} == thresholds_q);
    end
    assume (bits_i >= 8 && bits_i <= MAX_BITS);
    assume (watch_bank < BANKS && watch_row < ROWS);
    // rows as the lane forms them: row 0 exactly when q1 = q2 = 0
    assume (issue_row_i < ROWS && ((issue_row_i == 0) == issue_zero_i));
    // contexts restart only with the loop empty, the last write at the latest in the clear cycle
    if (clear_i) assume (!busy && !issue_want_i && !(u_loop.w_valid_q && !advance_i));
    assume (well_formed(clear_ctx_i));
  end

  // the store as its contract gives it, for the watched context: a sequential array whose row in
  // view shows this cycle's write; after a reset or a clear it holds any well-formed context
  logic [CTX_W-1:0] stored;
  logic [5:0] view_row;
  logic [CTX_W-1:0] stored_view;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_row <= '0;
    end else if (advance_i && issue) begin
      view_row <= issue_row_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stored <= clear_ctx_i;
    end else if (wr_en && wr_bank == watch_bank && wr_row == watch_row) begin
      stored <= wr_ctx;
    end
  end

  assign stored_view = (wr_en && !clear_i && wr_bank == watch_bank && wr_row == watch_row) ? wr_ctx : stored;

  always @(*) begin
    row_ctx = other_ctx_i;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank == watch_bank && view_row == watch_row) row_ctx[bank*CTX_W+:CTX_W] = stored_view;
    end
  end

  // reference: every regular pixel of the watched context updates it in program order
  logic [CTX_W-1:0] reference;
  logic [CTX_W-1:0] reference_next;

  fb_ctxupd #(
      .MAX_BITS(MAX_BITS)
  ) u_reference_update (
      .ctx_i(reference),
      .err_i(u_loop.u_err),
      .err_scaled_i(u_loop.u_fwd.err_reduced),
      .ctx_o(reference_next)
  );

  logic u_watched;
  assign u_watched = u_loop.u_valid_q && u_loop.u_bank_q == watch_bank && u_loop.u_row_q == watch_row;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      reference <= clear_ctx_i;
    end else if (advance_i && u_watched) begin
      reference <= reference_next;
    end
  end

  // the C that predicted the pixel, taken as it leaves the loop stage
  logic [7:0] c_used;
  always_ff @(posedge clk_i) begin
    if (advance_i && u_loop.l_regular) begin
      c_used <= u_loop.c_now;
    end
  end

  // residues of C modulo 2 NEAR + 1, carried beside each copy
  logic [4:0] reference_c_res;
  logic [4:0] w_c_res_expected;
  logic [4:0] l_c_res_expected;
  logic [CTX_W-1:0] l_ctx_watched;
  logic [4:0] l_c_res_watched;

  always @(*) begin
    l_ctx_watched   = u_loop.l_ctx_q[0+:CTX_W];
    l_c_res_watched = u_loop.l_c_res_q[0+:5];
    for (int bank = 1; bank < BANKS; bank++) begin
      if (bank == watch_bank) begin
        l_ctx_watched   = u_loop.l_ctx_q[bank*CTX_W+:CTX_W];
        l_c_res_watched = u_loop.l_c_res_q[bank*5+:5];
      end
    end
  end

  fb_resid_ref #(
      .VALUE_W(8),
      .SIGNED (1)
  ) u_reference_res (
      .value_i(reference[C_LSB+:8]),
      .near_i (near_i),
      .res_o  (reference_c_res)
  );

  fb_resid_ref #(
      .VALUE_W(8),
      .SIGNED (1)
  ) u_w_res (
      .value_i(u_loop.w_ctx_q[C_LSB+:8]),
      .near_i (near_i),
      .res_o  (w_c_res_expected)
  );

  fb_resid_ref #(
      .VALUE_W(8),
      .SIGNED (1)
  ) u_l_res (
      .value_i(l_ctx_watched[C_LSB+:8]),
      .near_i (near_i),
      .res_o  (l_c_res_expected)
  );

  always @(*) begin
    if (rst_ni && u_watched) begin
      assert (u_loop.u_ctx_q == reference);
      assert (c_used == reference[C_LSB+:8]);
      assert (u_loop.u_c_res_q == reference_c_res);
    end
  end

  // reachability of the cases the proof is about
  logic l_watched;
  logic cleared;
  assign l_watched = u_loop.l_regular && u_loop.bank == watch_bank && u_loop.l_row_q == watch_row;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) cleared <= 1'b0;
    else if (clear_i) cleared <= 1'b1;
  end

  always @(*) begin
    if (rst_ni) begin
      cover (l_watched && u_loop.hit_u && u_loop.u_ctx_q[N_LSB+:7] == 7'd64);
      cover (l_watched && u_loop.hit_w && !u_loop.hit_u);
      cover (l_watched && u_loop.hit_u && u_loop.hit_w);
      cover (cleared && u_watched && u_loop.u_ctx_q[N_LSB+:7] == 7'd1);
    end
  end

  // with the transform, a forwarded hit on a pixel whose neighbours are negative differences
  if (XFORM != 0) begin : g_xform_cover
    always @(*) begin
      if (rst_ni) cover (l_watched && u_loop.hit_u && u_loop.l_rb_q[NB_W-1] && u_loop.l_delta_q != '0);
    end
  end

  // inductive strengthening: where each copy of the watched context stands against the reference
  function automatic logic [4:0] mod_add5(input logic [4:0] left, input logic [4:0] right,
                                          input logic [4:0] base);
    logic [5:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum >= {1'b0, base}) ? 5'(sum - {1'b0, base}) : sum[4:0];
  endfunction

  function automatic logic [4:0] mod_neg5(input logic [4:0] value, input logic [4:0] base);
    return (value == 5'd0) ? 5'd0 : base - value;
  endfunction

  logic [4:0] modulus;
  logic [4:0] one_res;
  assign modulus = {u_loop.loop_near_q, 1'b1};
  assign one_res = (u_loop.loop_near_q == 4'd0) ? 5'd0 : 5'd1;

  logic w_watched;
  logic [CTX_W-1:0] w_input;

  assign w_watched = u_loop.w_valid_q && u_loop.w_bank_q == watch_bank && u_loop.w_row_q == watch_row;

  always_ff @(posedge clk_i) begin
    if (advance_i && u_loop.u_valid_q) w_input <= u_loop.u_ctx_q;
  end

  always @(*) begin
    if (rst_ni) begin
      assert (well_formed(reference));
      assert (w_watched ? u_loop.w_ctx_q == reference : stored == reference);
      if (u_loop.l_valid_q && u_loop.l_row_q == watch_row) begin
        assert (l_ctx_watched == (w_watched ? w_input : reference));
      end
      if (u_loop.p1_valid_q) assert (view_row == u_loop.p1_row_q);
      if (!first_cycle) assert (u_loop.loop_near_q == near_q);
      if (u_loop.u_valid_q) begin
        assert (u_loop.u_c_res_down_q == mod_add5(u_loop.u_c_res_q, mod_neg5(one_res, modulus), modulus));
        assert (u_loop.u_c_res_up_q == mod_add5(u_loop.u_c_res_q, one_res, modulus));
      end
      if (u_loop.u_valid_q) assert (u_loop.u_bank_hot_q == BANKS'(1) << u_loop.u_bank_q);
      if (u_loop.w_valid_q) assert (u_loop.w_bank_hot_q == BANKS'(1) << u_loop.w_bank_q);
      if (w_watched) assert (u_loop.w_c_res_q == w_c_res_expected);
      if (u_loop.l_valid_q && u_loop.l_row_q == watch_row)
        assert (l_c_res_watched == l_c_res_expected);
    end
  end

endmodule
