module fb_ctx_walk #(
    parameter integer MAX_BITS = 16,
    parameter integer XFORM = 0
) (
    clk_i,
    rst_ni,
    advance_i,
    line_start_i,
    head_i,
    code_i,
    words_i,
    near_i,
    band_i,
    p0_i,
    p0_load_i,
    t1_i,
    t2_i,
    t3_i,
    lb_line_start_i,
    lb_word_valid_i,
    lb_word_ready_o,
    lb_word_src_i,
    lb_word_above_i,
    lb_word_cur0_i,
    lb_word_above0_i,
    window_ready_o,
    first_pixel_o,
    line_walked_o,
    issue_o,
    ix_o,
    rb_o,
    rc_o,
    delta_o,
    rbx_o,
    gm_o,
    ix_res_o,
    rb_res_o,
    rc_res_o,
    delta_res_o,
    rbx_res_o,
    x_o,
    zero_o,
    negative_o,
    row_o,
    word_o,
    recon_x_i,
    verdict_i,
    verdict_run_i,
    verdict_differs_i,
    zero_pending_i,
    old_word_pending_i,
    run_taken_o,
    run_fast_o,
    run_slow_o,
    run_keep_o,
    run_last_o,
    run_word_valid_o,
    run_src_o,
    run_above_o,
    run_src_res_o,
    run_above_res_o,
    run_g_o,
    run_g_res_o,
    run_e_o,
    issue_e_word_o,
    issue_g_word_o,
    issue_b_word_o,
    issue_g_res_word_o,
    gm_res_o,
    word_last_o,
    pos_o,
    run_resume_i,
    run_eol_i,
    run_busy_i,
    run_matched_i,
    run_stopped_i,
    run_step_i
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer WORD_W = PX_PER_WORD * MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer POS_W = 3;
  localparam integer STEP_W = 4;
  localparam integer Q_W = 4;
  localparam integer RES_WORD_W = PX_PER_WORD * MOD_W;
  localparam integer RES_STEPS = $clog2(PX_W);
  localparam integer RES_SUM_W = MOD_W + RES_STEPS + 1;
  localparam integer WEIGHTS_W = PX_W * MOD_W;
  localparam integer MULTIPLES_W = ((1 << RES_STEPS) - 1) * RES_SUM_W;
  // with the transform the row above holds differences with component 0, one bit wider, and the
  // neighbours reach the loop shifted by component 0's values, two bits wider
  localparam integer BP_W = PX_W + XFORM;
  localparam integer BP_WORD_W = PX_PER_WORD * BP_W;
  localparam integer NB_W = PX_W + 2 * XFORM;

  input wire clk_i;
  input wire rst_ni;
  input wire advance_i;
  input wire line_start_i;
  input wire head_i;
  input wire code_i;
  input wire [WORDS_W-1:0] words_i;
  input wire [NEAR_W-1:0] near_i;
  input wire band_i;
  input wire [PX_W-1:0] p0_i;
  input wire p0_load_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  input wire lb_line_start_i;
  input wire lb_word_valid_i;
  output wire lb_word_ready_o;
  input wire [WORD_W-1:0] lb_word_src_i;
  input wire [WORD_W-1:0] lb_word_above_i;
  input wire [WORD_W-1:0] lb_word_cur0_i;
  input wire [WORD_W-1:0] lb_word_above0_i;
  output wire window_ready_o;
  output wire [PX_W-1:0] first_pixel_o;
  output wire line_walked_o;
  output wire issue_o;
  output wire [PX_W-1:0] ix_o;
  output wire [NB_W-1:0] rb_o;
  output wire [NB_W-1:0] rc_o;
  output wire [NB_W-1:0] delta_o;
  output wire [NB_W-1:0] rbx_o;
  output wire [PX_W-1:0] gm_o;
  output wire [MOD_W-1:0] ix_res_o;
  output wire [MOD_W-1:0] rb_res_o;
  output wire [MOD_W-1:0] rc_res_o;
  output wire [MOD_W-1:0] delta_res_o;
  output wire [MOD_W-1:0] rbx_res_o;
  output wire [PX_X_W-1:0] x_o;
  output wire zero_o;
  output wire negative_o;
  output wire [CTX_ROW_W-1:0] row_o;
  output wire [WORD_ADDR_W-1:0] word_o;
  input wire [PX_X_W-1:0] recon_x_i;
  input wire verdict_i;
  input wire verdict_run_i;
  input wire verdict_differs_i;
  input wire zero_pending_i;
  input wire old_word_pending_i;
  output wire run_taken_o;
  output wire run_fast_o;
  output wire run_slow_o;
  output wire run_keep_o;
  output wire run_last_o;
  output wire run_word_valid_o;
  output wire [WORD_W-1:0] run_src_o;
  output wire [BP_WORD_W-1:0] run_above_o;
  output wire [RES_WORD_W-1:0] run_src_res_o;
  output wire [RES_WORD_W-1:0] run_above_res_o;
  output wire [WORD_W-1:0] run_g_o;
  output wire [RES_WORD_W-1:0] run_g_res_o;
  output wire [BP_WORD_W-1:0] run_e_o;
  output wire [BP_WORD_W-1:0] issue_e_word_o;
  output wire [WORD_W-1:0] issue_g_word_o;
  output wire [BP_WORD_W-1:0] issue_b_word_o;
  output wire [RES_WORD_W-1:0] issue_g_res_word_o;
  output wire [MOD_W-1:0] gm_res_o;
  output wire word_last_o;
  output wire [POS_W-1:0] pos_o;
  input wire run_resume_i;
  input wire run_eol_i;
  input wire run_busy_i;
  input wire [STEP_W-1:0] run_matched_i;
  input wire run_stopped_i;
  input wire [STEP_W-1:0] run_step_i;

  localparam WALK_REGULAR = 1'b0;
  localparam WALK_RUN = 1'b1;

  // copies of the line constants beside their readers, loaded from the line registers during
  // the line head; kept apart so that no register drives every residue unit of the lane
  // the word residues read the weights of each bit and the multiples of 2 * NEAR + 1 from
  // registers, one set for the source and one for the row above, instead of decoding NEAR
  // in every unit
  (* keep *) reg [WEIGHTS_W-1:0] src_weights_q;
  (* keep *) reg [MULTIPLES_W-1:0] src_multiples_q;
  (* keep *) reg [WEIGHTS_W-1:0] above_weights_q;
  (* keep *) reg [MULTIPLES_W-1:0] above_multiples_q;
  wire [WEIGHTS_W-1:0] line_weights;
  wire [MULTIPLES_W-1:0] line_multiples;

  fb_resid_table #(
      .VALUE_W(PX_W)
  ) u_table (
      .near_i(near_i),
      .weights_o(line_weights),
      .multiples_o(line_multiples)
  );
  (* keep *) reg [NEAR_W-1:0] grad_near_q;
  (* keep *) reg [THRESH_W-1:0] grad_t1_q;
  (* keep *) reg [THRESH_W-1:0] grad_t2_q;
  (* keep *) reg [THRESH_W-1:0] grad_t3_q;
  (* keep *) reg lossless_q;
  (* keep *) reg [NEAR_W-1:0] shift_near_q;

  always @(posedge clk_i) begin
    src_weights_q <= line_weights;
    src_multiples_q <= line_multiples;
    above_weights_q <= line_weights;
    above_multiples_q <= line_multiples;
    grad_near_q <= near_i;
    grad_t1_q   <= t1_i;
    grad_t2_q   <= t2_i;
    grad_t3_q   <= t3_i;
    lossless_q  <= (near_i == {NEAR_W{1'b0}});
    shift_near_q <= near_i;
  end

  // residue arithmetic modulo 2 * NEAR + 1
  wire [MOD_W-1:0] modulus;

  assign modulus = {shift_near_q, 1'b1};

  `include "fb_mod.vh"

  function [MOD_W-1:0] mod_sub;
    input [MOD_W-1:0] left;
    input [MOD_W-1:0] right;
    input [MOD_W-1:0] base;
    begin
      mod_sub = mod_add(left, mod_neg(right, base), base);
    end
  endfunction

  // walker state; the pointer and the ahead flag have kept copies that drive the pixel and
  // residue selects of the source and the row above, to split their fan-out
  reg walk_q;
  reg ahead_q;
  (* keep *) reg ahead_src_q;
  (* keep *) reg ahead_above_q;
  reg [WORDS_W-1:0] word_q;
  reg [POS_W-1:0] pos_q;
  (* keep *) reg [POS_W-1:0] pos_src_q;
  (* keep *) reg [POS_W-1:0] pos_above_q;
  reg [1:0] window_count_q;
  reg [WORDS_W-1:0] words_in_q;
  reg stage_valid_q;
  reg [WORD_W-1:0] stage_src_q;
  reg [WORD_W-1:0] stage_above_q;
  reg [WORD_W-1:0] stage_above0_q;
  reg [WORD_W-1:0] stage_g_q;
  reg [PX_PER_WORD*RES_SUM_W-1:0] stage_src_sum_q;
  reg [PX_PER_WORD*RES_SUM_W-1:0] stage_above_sum_q;
  reg [PX_PER_WORD*RES_SUM_W-1:0] stage_above0_sum_q;
  reg [PX_PER_WORD*RES_SUM_W-1:0] stage_g_sum_q;
  reg [WORD_W-1:0] window_src_q[0:1];
  reg [BP_WORD_W-1:0] window_above_q[0:1];
  reg [WORD_W-1:0] window_g_q[0:1];
  reg [BP_WORD_W-1:0] window_e_q[0:1];
  reg [BP_W-1:0] left_above_q;
  reg [PX_W-1:0] left_g_q;
  reg [RES_WORD_W-1:0] window_src_res_q[0:1];
  reg [RES_WORD_W-1:0] window_above_res_q[0:1];
  reg [RES_WORD_W-1:0] window_g_res_q[0:1];
  reg [MOD_W-1:0] left_res_q;
  reg [MOD_W-1:0] left_g_res_q;
  wire line_walked;

  assign line_walked = (word_q == words_i);

  // pixel window of two words; the pointer is in the first, or in the second while a pixel of
  // the first may still start a run (ahead)
  wire [PX_X_W-1:0] x_now;
  wire word_is_last;
  wire pixel_ready;
  wire [STEP_W-1:0] step;
  wire [POS_W:0] pos_sum;
  wire word_cross;
  wire set_ahead;
  wire release_word;
  wire pop;
  wire [1:0] pop_count;
  wire take;
  wire push;
  wire [WORD_W-1:0] current_src;
  wire [BP_WORD_W-1:0] current_above;
  wire [WORD_W-1:0] current_g;

  assign x_now = {word_q[WORD_ADDR_W-1:0], pos_q};
  assign word_is_last = (word_q == words_i - 1'b1);
  assign pixel_ready = !line_walked && (ahead_q ?
      ((window_count_q == 2'd2) && (pos_q != {POS_W{1'b1}})) :
      ((window_count_q != 2'd0) &&
      ((pos_q != {POS_W{1'b1}}) || word_is_last || (window_count_q == 2'd2))));
  // a word waits one cycle in the stage, where its residues are formed, before the window
  assign push = stage_valid_q && (window_count_q != 2'd2);
  assign lb_word_ready_o = (head_i || code_i) && !lb_line_start_i &&
      (words_in_q != words_i) && (!stage_valid_q || push);
  assign take = lb_word_valid_i && lb_word_ready_o;
  assign pos_sum = {1'b0, pos_q} + step;
  assign word_cross = pos_sum[POS_W];
  assign current_src = ahead_src_q ? window_src_q[1] : window_src_q[0];
  assign current_above = ahead_above_q ? window_above_q[1] : window_above_q[0];
  assign current_g = ahead_above_q ? window_g_q[1] : window_g_q[0];

  function [PX_W-1:0] pixel_of;
    input [WORD_W-1:0] word;
    input [POS_W-1:0] index;
    begin
      pixel_of = word[index*PX_W+:PX_W];
    end
  endfunction

  function [BP_W-1:0] above_of;
    input [BP_WORD_W-1:0] word;
    input [POS_W-1:0] index;
    begin
      above_of = word[index*BP_W+:BP_W];
    end
  endfunction

  // residues of each word, in two steps: the weights of its set bits are summed as it enters
  // the stage, and the sums are reduced as it leaves for the window, so that the pixel selects
  // and the run's interruption pixel only pick registered residues
  wire [PX_PER_WORD*RES_SUM_W-1:0] take_src_sum;
  wire [PX_PER_WORD*RES_SUM_W-1:0] take_above_sum;
  wire [PX_PER_WORD*RES_SUM_W-1:0] take_above0_sum;
  wire [PX_PER_WORD*RES_SUM_W-1:0] take_g_sum;
  wire [RES_WORD_W-1:0] push_src_res;
  wire [RES_WORD_W-1:0] push_above_res;
  wire [RES_WORD_W-1:0] push_above0_res;
  wire [RES_WORD_W-1:0] push_g_res;
  wire [RES_WORD_W-1:0] push_bp_res;
  wire [BP_WORD_W-1:0] push_bp;
  wire [BP_WORD_W-1:0] push_e;
  wire [RES_WORD_W-1:0] src_res;
  wire [RES_WORD_W-1:0] above_line_res;
  wire [RES_WORD_W-1:0] above_res;
  wire [RES_WORD_W-1:0] base_res;
  wire [BP_W-1:0] left_above;
  wire [MOD_W-1:0] left_res;
  wire [PX_W-1:0] left_g;
  wire [MOD_W-1:0] left_g_res;
  reg [MOD_W-1:0] p0_res_q;

  genvar pixel_index;
  generate
    for (pixel_index = 0; pixel_index < PX_PER_WORD; pixel_index = pixel_index + 1) begin : g_res
      fb_resid_weigh #(
          .VALUE_W(PX_W)
      ) u_src_sum (
          .value_i(lb_word_src_i[pixel_index*PX_W+:PX_W]),
          .weights_i(src_weights_q),
          .sum_o(take_src_sum[pixel_index*RES_SUM_W+:RES_SUM_W])
      );

      fb_resid_weigh #(
          .VALUE_W(PX_W)
      ) u_above_sum (
          .value_i(lb_word_above_i[pixel_index*PX_W+:PX_W]),
          .weights_i(above_weights_q),
          .sum_o(take_above_sum[pixel_index*RES_SUM_W+:RES_SUM_W])
      );

      fb_resid_reduce #(
          .VALUE_W(PX_W)
      ) u_src_res (
          .sum_i(stage_src_sum_q[pixel_index*RES_SUM_W+:RES_SUM_W]),
          .multiples_i(src_multiples_q),
          .res_o(push_src_res[pixel_index*MOD_W+:MOD_W])
      );

      fb_resid_reduce #(
          .VALUE_W(PX_W)
      ) u_above_res (
          .sum_i(stage_above_sum_q[pixel_index*RES_SUM_W+:RES_SUM_W]),
          .multiples_i(above_multiples_q),
          .res_o(push_above_res[pixel_index*MOD_W+:MOD_W])
      );

      // differences with component 0's row above, and component 0's own row, for the transform
      if (XFORM != 0) begin : g_xform
        fb_resid_weigh #(
            .VALUE_W(PX_W)
        ) u_above0_sum (
            .value_i(lb_word_above0_i[pixel_index*PX_W+:PX_W]),
            .weights_i(above_weights_q),
            .sum_o(take_above0_sum[pixel_index*RES_SUM_W+:RES_SUM_W])
        );

        fb_resid_weigh #(
            .VALUE_W(PX_W)
        ) u_g_sum (
            .value_i(lb_word_cur0_i[pixel_index*PX_W+:PX_W]),
            .weights_i(src_weights_q),
            .sum_o(take_g_sum[pixel_index*RES_SUM_W+:RES_SUM_W])
        );

        fb_resid_reduce #(
            .VALUE_W(PX_W)
        ) u_above0_res (
            .sum_i(stage_above0_sum_q[pixel_index*RES_SUM_W+:RES_SUM_W]),
            .multiples_i(above_multiples_q),
            .res_o(push_above0_res[pixel_index*MOD_W+:MOD_W])
        );

        fb_resid_reduce #(
            .VALUE_W(PX_W)
        ) u_g_res (
            .sum_i(stage_g_sum_q[pixel_index*RES_SUM_W+:RES_SUM_W]),
            .multiples_i(src_multiples_q),
            .res_o(push_g_res[pixel_index*MOD_W+:MOD_W])
        );

        assign push_bp[pixel_index*BP_W+:BP_W] = {1'b0, stage_above_q[pixel_index*PX_W+:PX_W]} -
            {1'b0, stage_above0_q[pixel_index*PX_W+:PX_W]};
        assign push_e[pixel_index*BP_W+:BP_W] = {1'b0, stage_src_q[pixel_index*PX_W+:PX_W]} -
            {1'b0, stage_g_q[pixel_index*PX_W+:PX_W]};
        assign push_bp_res[pixel_index*MOD_W+:MOD_W] = mod_sub(
            push_above_res[pixel_index*MOD_W+:MOD_W], push_above0_res[pixel_index*MOD_W+:MOD_W], modulus
        );
      end else begin : g_plain
        assign take_above0_sum[pixel_index*RES_SUM_W+:RES_SUM_W] = {RES_SUM_W{1'b0}};
        assign take_g_sum[pixel_index*RES_SUM_W+:RES_SUM_W] = {RES_SUM_W{1'b0}};
        assign push_above0_res[pixel_index*MOD_W+:MOD_W] = {MOD_W{1'b0}};
        assign push_g_res[pixel_index*MOD_W+:MOD_W] = {MOD_W{1'b0}};
        assign push_bp[pixel_index*BP_W+:BP_W] = stage_above_q[pixel_index*PX_W+:PX_W];
        assign push_e[pixel_index*BP_W+:BP_W] = stage_src_q[pixel_index*PX_W+:PX_W];
        assign push_bp_res[pixel_index*MOD_W+:MOD_W] = push_above_res[pixel_index*MOD_W+:MOD_W];
      end
    end
  endgenerate

  assign src_res = ahead_src_q ? window_src_res_q[1] : window_src_res_q[0];
  assign above_line_res = ahead_above_q ? window_above_res_q[1] : window_above_res_q[0];
  assign base_res = ahead_above_q ? window_g_res_q[1] : window_g_res_q[0];
  assign left_above = ahead_above_q ? above_of(window_above_q[0], {POS_W{1'b1}}) : left_above_q;
  assign left_res = ahead_above_q ? window_above_res_q[0][(PX_PER_WORD-1)*MOD_W+:MOD_W] : left_res_q;
  assign left_g = ahead_above_q ? pixel_of(window_g_q[0], {POS_W{1'b1}}) : left_g_q;
  assign left_g_res = ahead_above_q ? window_g_res_q[0][(PX_PER_WORD-1)*MOD_W+:MOD_W] : left_g_res_q;

  // the constant row above a band's first line is its first source pixel, whose residue the
  // window already holds when the sequencer takes the pixel; with the transform it is that
  // pixel less component 0's first pixel, which equals component 0's constant
  reg [BP_W-1:0] band_above_q;
  reg [MOD_W-1:0] band_res_q;
  wire [PX_W:0] band_difference;

  assign band_difference = {1'b0, window_src_q[0][0+:PX_W]} - {1'b0, window_g_q[0][0+:PX_W]};

  always @(posedge clk_i) begin
    if (p0_load_i) begin
      p0_res_q <= window_src_res_q[0][0+:MOD_W];
      band_above_q <= band_difference[BP_W-1:0];
      band_res_q <= mod_sub(window_src_res_q[0][0+:MOD_W], window_g_res_q[0][0+:MOD_W], modulus);
    end
  end

  wire [BP_W-1:0] band_above;
  wire [MOD_W-1:0] band_res;

  generate
    if (XFORM == 0) begin : g_no_base
      // without the transform component 0's rows are not read
      /* verilator lint_off UNUSEDSIGNAL */
      wire base_unused;
      assign base_unused = ^{stage_above0_q, stage_above0_sum_q, stage_g_sum_q, push_above0_res,
                             band_difference};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  generate
    if (XFORM != 0) begin : g_band_xform
      assign band_above = band_above_q;
      assign band_res   = band_res_q;
      // the constant is formed from the window here, beside component 0's first pixel
      /* verilator lint_off UNUSEDSIGNAL */
      wire p0_unused;
      assign p0_unused = ^{p0_i, p0_res_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_band_plain
      assign band_above = p0_i;
      assign band_res   = p0_res_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire band_unused;
      assign band_unused = ^{band_above_q, band_res_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign above_res = band_i ? {PX_PER_WORD{band_res}} : above_line_res;

  // rows above a band's first line are the constant
  wire [PX_W-1:0] ix;
  wire [BP_W-1:0] rb;
  wire [BP_W-1:0] rc;
  wire [BP_W-1:0] rd;
  wire [BP_W-1:0] rb_line;
  wire [BP_W-1:0] rc_line;
  wire [BP_W-1:0] rd_line;

  assign ix = pixel_of(current_src, pos_src_q);
  assign rb_line = above_of(current_above, pos_above_q);
  assign rc_line = (x_now == {PX_X_W{1'b0}}) ? rb_line : ((pos_above_q != {POS_W{1'b0}}) ? above_of(
      current_above, pos_above_q - 1'b1
  ) : left_above);
  assign rd_line = (word_is_last && (pos_above_q == {POS_W{1'b1}})) ? rb_line :
      ((pos_above_q == {POS_W{1'b1}}) ? above_of(
      window_above_q[1], {POS_W{1'b0}}
  ) : above_of(
      current_above, pos_above_q + 1'b1
  ));
  assign rb = band_i ? band_above : rb_line;
  assign rc = band_i ? band_above : rc_line;
  assign rd = band_i ? band_above : rd_line;

  wire [MOD_W-1:0] ix_res;
  wire [MOD_W-1:0] rb_res;
  wire [MOD_W-1:0] rc_res;
  wire [POS_W-1:0] pos_left;

  assign pos_left = pos_above_q - 1'b1;

  assign ix_res = src_res[pos_src_q*MOD_W+:MOD_W];
  assign rb_res = above_res[pos_above_q*MOD_W+:MOD_W];
  assign rc_res = band_i ? band_res : ((x_now == {PX_X_W{1'b0}}) ? rb_res :
      ((pos_above_q != {POS_W{1'b0}}) ? above_res[pos_left*MOD_W+:MOD_W] : left_res));

  // neighbours shifted by component 0 ahead of the loop: Rb' + g(x - 1), Rc' + g(x - 1),
  // g(x) - g(x - 1) and Rb' + g(x), where g(x - 1) at the left edge is component 0's value above
  // (its constant on a band's first line), so that Ra at x = 0 is this component's own Rb
  reg [PX_W-1:0] first_above0_q;
  reg [MOD_W-1:0] first_above0_res_q;
  reg first_push_q;
  wire [PX_W-1:0] g_now;
  wire [MOD_W-1:0] g_now_res;
  wire [PX_W-1:0] g_left;
  wire [MOD_W-1:0] g_left_res;
  wire [PX_W-1:0] gm;
  wire [MOD_W-1:0] gm_res;
  wire [NB_W-1:0] rb_shift;
  wire [NB_W-1:0] rc_shift;
  wire [NB_W-1:0] delta;
  wire [NB_W-1:0] rbx;
  wire [MOD_W-1:0] rb_shift_res;
  wire [MOD_W-1:0] rc_shift_res;
  wire [MOD_W-1:0] delta_res;
  wire [MOD_W-1:0] rbx_res;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_push_q <= 1'b0;
    end else if (line_start_i) begin
      first_push_q <= 1'b1;
    end else if (push) begin
      first_push_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (push && first_push_q) begin
      first_above0_q <= stage_above0_q[0+:PX_W];
      first_above0_res_q <= push_above0_res[0+:MOD_W];
    end
  end

  assign g_now = pixel_of(current_g, pos_above_q);
  assign g_now_res = base_res[pos_above_q*MOD_W+:MOD_W];
  assign g_left = (pos_above_q != {POS_W{1'b0}}) ? pixel_of(current_g, pos_left) : left_g;
  assign g_left_res = (pos_above_q != {POS_W{1'b0}}) ? base_res[pos_left*MOD_W+:MOD_W] : left_g_res;

  generate
    if (XFORM != 0) begin : g_shift
      assign gm = (x_now != {PX_X_W{1'b0}}) ? g_left : (band_i ? g_now : first_above0_q);
      assign gm_res = (x_now != {PX_X_W{1'b0}}) ? g_left_res :
          (band_i ? g_now_res : first_above0_res_q);
      assign rb_shift = {rb[BP_W-1], rb} + {2'b00, gm};
      assign rc_shift = {rc[BP_W-1], rc} + {2'b00, gm};
      assign delta = {2'b00, g_now} - {2'b00, gm};
      assign rbx = {rb[BP_W-1], rb} + {2'b00, g_now};
      assign rb_shift_res = mod_add(rb_res, gm_res, modulus);
      assign rc_shift_res = mod_add(rc_res, gm_res, modulus);
      assign delta_res = mod_sub(g_now_res, gm_res, modulus);
      assign rbx_res = mod_add(rb_res, g_now_res, modulus);
    end else begin : g_no_shift
      assign gm = {PX_W{1'b0}};
      assign gm_res = {MOD_W{1'b0}};
      assign rb_shift = rb;
      assign rc_shift = rc;
      assign delta = {NB_W{1'b0}};
      assign rbx = rb;
      assign rb_shift_res = rb_res;
      assign rc_shift_res = rc_res;
      assign delta_res = {MOD_W{1'b0}};
      assign rbx_res = rb_res;
      /* verilator lint_off UNUSEDSIGNAL */
      wire shift_unused;
      assign shift_unused = ^{g_now, g_now_res, g_left, g_left_res, first_above0_q,
                              first_above0_res_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // gradients known ahead: q1, q2, sign and the context row
  wire [BP_W:0] d1;
  wire [BP_W:0] d2;
  wire [Q_W-1:0] q1;
  wire [Q_W-1:0] q2;
  wire zero12;
  wire negative12;
  wire [Q_W-1:0] q1_merged;
  wire [Q_W-1:0] q2_merged;
  wire [CTX_ROW_W-1:0] row;

  generate
    if (XFORM != 0) begin : g_diff_signed
      assign d1 = {rd[BP_W-1], rd} - {rb[BP_W-1], rb};
      assign d2 = {rb[BP_W-1], rb} - {rc[BP_W-1], rc};
    end else begin : g_diff_plain
      assign d1 = {1'b0, rd} - {1'b0, rb};
      assign d2 = {1'b0, rb} - {1'b0, rc};
    end
  endgenerate

  fb_gradq #(
      .MAX_BITS(MAX_BITS),
      .DIFF_W  (BP_W + 1)
  ) u_q1 (
      .diff_i(d1),
      .near_i(grad_near_q),
      .t1_i(grad_t1_q),
      .t2_i(grad_t2_q),
      .t3_i(grad_t3_q),
      .q_o(q1)
  );

  fb_gradq #(
      .MAX_BITS(MAX_BITS),
      .DIFF_W  (BP_W + 1)
  ) u_q2 (
      .diff_i(d2),
      .near_i(grad_near_q),
      .t1_i(grad_t1_q),
      .t2_i(grad_t2_q),
      .t3_i(grad_t3_q),
      .q_o(q2)
  );

  assign zero12 = (q1 == {Q_W{1'b0}}) && (q2 == {Q_W{1'b0}});
  assign negative12 = q1[Q_W-1] || ((q1 == {Q_W{1'b0}}) && q2[Q_W-1]);
  assign q1_merged = negative12 ? (~q1 + 1'b1) : q1;
  assign q2_merged = negative12 ? (~q2 + 1'b1) : q2;
  // row = 9 q1 + q2 after merging, which gives 0, 1..4 and 5..40
  assign row = {q1_merged[2:0], 3'b000} + {{(CTX_ROW_W - Q_W) {q1_merged[Q_W-1]}}, q1_merged} +
      {{(CTX_ROW_W - Q_W) {q2_merged[Q_W-1]}}, q2_merged};

  // walker
  wire issue;
  wire walk_step;

  // pixels after a possible run start are issued ahead and dropped if the run starts; the run
  // takes its first word in the same cycle, from the word of its first pixel, which is the
  // first of the window or, ahead, the second
  wire run_taken;
  wire run_fast;
  wire run_slow;
  wire run_keep;
  wire [WORDS_W-1:0] run_word;
  wire run_second;
  wire [PX_X_W-1:0] start_next_x;
  wire [WORDS_W-1:0] start_next_word;
  wire start_cross;
  wire [1:0] start_pops;

  assign run_taken = verdict_i && verdict_run_i;
  // a run that stops at its first pixel leaves the pixels issued after it valid: the next one
  // waits in the loop for the interruption pixel's Ra, and the pointer stays
  assign run_keep = run_stopped_i && (run_matched_i == {STEP_W{1'b0}});
  // at NEAR 0 such a pixel is its own reconstruction, so the loop takes it as Ra at once and the
  // walker goes on as after a regular pixel; the run unit then codes it with one merged symbol,
  // unless it still finishes the previous run
  assign run_fast = run_taken && verdict_differs_i && lossless_q && !run_busy_i;
  assign run_slow = run_taken && !run_fast;
  assign run_word = {{(WORDS_W - PX_X_W + POS_W) {1'b0}}, recon_x_i[PX_X_W-1:POS_W]};
  assign run_second = ahead_q && (run_word == word_q);
  assign start_next_x = recon_x_i + {{(PX_X_W - STEP_W) {1'b0}}, run_matched_i} +
      {{(PX_X_W - 1) {1'b0}}, run_stopped_i};
  assign start_next_word = {{(WORDS_W - PX_X_W + POS_W) {1'b0}}, start_next_x[PX_X_W-1:POS_W]};
  assign start_cross = (start_next_x[PX_X_W-1:POS_W] != recon_x_i[PX_X_W-1:POS_W]);
  assign start_pops = {1'b0, start_cross} + {1'b0, run_second};

  assign issue = code_i && pixel_ready && !run_slow &&
      ((walk_q == WALK_REGULAR) || ((walk_q == WALK_RUN) && run_resume_i));
  assign walk_step = issue;
  assign step = walk_step ? {{(STEP_W - 1) {1'b0}}, 1'b1} : run_step_i;

  assign set_ahead = word_cross && issue && (zero_pending_i || zero12);
  assign release_word = ahead_q && !old_word_pending_i && !run_slow;
  assign pop = (word_cross && !set_ahead) || release_word;
  assign pop_count = !advance_i ? 2'd0 : (run_slow ? (run_keep ? 2'd0 : start_pops) : {1'b0, pop});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= WALK_REGULAR;
    end else if (line_start_i) begin
      walk_q <= WALK_REGULAR;
    end else if (advance_i) begin
      case (walk_q)
        WALK_REGULAR: begin
          if (run_slow) begin
            walk_q <= WALK_RUN;
          end
        end
        default: begin
          if (issue || run_eol_i || !run_busy_i) begin
            walk_q <= WALK_REGULAR;
          end
        end
      endcase
    end
  end

  // window fill and shift
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= 2'd0;
      words_in_q <= {WORDS_W{1'b0}};
      word_q <= {WORDS_W{1'b0}};
      pos_q <= {POS_W{1'b0}};
      pos_src_q <= {POS_W{1'b0}};
      pos_above_q <= {POS_W{1'b0}};
      ahead_q <= 1'b0;
      ahead_src_q <= 1'b0;
      ahead_above_q <= 1'b0;
    end else if (line_start_i) begin
      window_count_q <= 2'd0;
      words_in_q <= {WORDS_W{1'b0}};
      word_q <= {WORDS_W{1'b0}};
      pos_q <= {POS_W{1'b0}};
      pos_src_q <= {POS_W{1'b0}};
      pos_above_q <= {POS_W{1'b0}};
      ahead_q <= 1'b0;
      ahead_src_q <= 1'b0;
      ahead_above_q <= 1'b0;
    end else begin
      if (take) begin
        words_in_q <= words_in_q + 1'b1;
      end
      if (advance_i && run_slow) begin
        if (!run_keep) begin
          pos_q <= start_next_x[POS_W-1:0];
          pos_src_q <= start_next_x[POS_W-1:0];
          pos_above_q <= start_next_x[POS_W-1:0];
          word_q <= start_next_word;
          ahead_q <= 1'b0;
          ahead_src_q <= 1'b0;
          ahead_above_q <= 1'b0;
        end
      end else if (advance_i) begin
        pos_q <= pos_sum[POS_W-1:0];
        pos_src_q <= pos_sum[POS_W-1:0];
        pos_above_q <= pos_sum[POS_W-1:0];
        if (word_cross) begin
          word_q <= word_q + 1'b1;
        end
        if (set_ahead) begin
          ahead_q <= 1'b1;
          ahead_src_q <= 1'b1;
          ahead_above_q <= 1'b1;
        end else if (release_word) begin
          ahead_q <= 1'b0;
          ahead_src_q <= 1'b0;
          ahead_above_q <= 1'b0;
        end
      end
      window_count_q <= window_count_q + {1'b0, push} - pop_count;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (line_start_i) begin
      stage_valid_q <= 1'b0;
    end else if (take) begin
      stage_valid_q <= 1'b1;
    end else if (push) begin
      stage_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (take) begin
      stage_src_q <= lb_word_src_i;
      stage_above_q <= lb_word_above_i;
      stage_above0_q <= lb_word_above0_i;
      stage_g_q <= lb_word_cur0_i;
      stage_src_sum_q <= take_src_sum;
      stage_above_sum_q <= take_above_sum;
      stage_above0_sum_q <= take_above0_sum;
      stage_g_sum_q <= take_g_sum;
    end
  end

  // two words leave at once only when the run's word was the second and the run left it
  always @(posedge clk_i) begin
    if (pop_count == 2'd2) begin
      left_above_q <= above_of(window_above_q[1], {POS_W{1'b1}});
      left_res_q <= window_above_res_q[1][(PX_PER_WORD-1)*MOD_W+:MOD_W];
      left_g_q <= pixel_of(window_g_q[1], {POS_W{1'b1}});
      left_g_res_q <= window_g_res_q[1][(PX_PER_WORD-1)*MOD_W+:MOD_W];
    end else if (pop_count == 2'd1) begin
      left_above_q <= above_of(window_above_q[0], {POS_W{1'b1}});
      left_res_q <= window_above_res_q[0][(PX_PER_WORD-1)*MOD_W+:MOD_W];
      left_g_q <= pixel_of(window_g_q[0], {POS_W{1'b1}});
      left_g_res_q <= window_g_res_q[0][(PX_PER_WORD-1)*MOD_W+:MOD_W];
      window_src_q[0] <= window_src_q[1];
      window_above_q[0] <= window_above_q[1];
      window_g_q[0] <= window_g_q[1];
      window_e_q[0] <= window_e_q[1];
      window_src_res_q[0] <= window_src_res_q[1];
      window_above_res_q[0] <= window_above_res_q[1];
      window_g_res_q[0] <= window_g_res_q[1];
      if (push && (window_count_q == 2'd1)) begin
        window_src_q[0] <= stage_src_q;
        window_above_q[0] <= push_bp;
        window_g_q[0] <= stage_g_q;
        window_e_q[0] <= push_e;
        window_src_res_q[0] <= push_src_res;
        window_above_res_q[0] <= push_bp_res;
        window_g_res_q[0] <= push_g_res;
      end
    end else if (push) begin
      if (window_count_q == 2'd0) begin
        window_src_q[0] <= stage_src_q;
        window_above_q[0] <= push_bp;
        window_g_q[0] <= stage_g_q;
        window_e_q[0] <= push_e;
        window_src_res_q[0] <= push_src_res;
        window_above_res_q[0] <= push_bp_res;
        window_g_res_q[0] <= push_g_res;
      end else begin
        window_src_q[1] <= stage_src_q;
        window_above_q[1] <= push_bp;
        window_g_q[1] <= stage_g_q;
        window_e_q[1] <= push_e;
        window_src_res_q[1] <= push_src_res;
        window_above_res_q[1] <= push_bp_res;
        window_g_res_q[1] <= push_g_res;
      end
    end
  end

  assign window_ready_o = (window_count_q != 2'd0);
  assign first_pixel_o = window_src_q[0][0+:PX_W];
  assign line_walked_o = line_walked;
  assign issue_o = issue;
  assign ix_o = ix;
  assign rb_o = rb_shift;
  assign rc_o = rc_shift;
  assign delta_o = delta;
  assign rbx_o = rbx;
  assign gm_o = gm;
  assign ix_res_o = ix_res;
  assign rb_res_o = rb_shift_res;
  assign rc_res_o = rc_shift_res;
  assign delta_res_o = delta_res;
  assign rbx_res_o = rbx_res;
  assign x_o = x_now;
  assign zero_o = zero12;
  assign negative_o = negative12;
  assign row_o = zero12 ? {CTX_ROW_W{1'b0}} : row;
  assign word_o = word_q[WORD_ADDR_W-1:0];
  assign run_taken_o = run_taken;
  assign run_fast_o = run_fast;
  assign run_slow_o = run_slow;
  assign run_keep_o = run_keep;
  assign run_last_o = (run_word == words_i - 1'b1);
  assign run_word_valid_o = (window_count_q != 2'd0) && !line_walked;
  assign run_src_o = run_second ? window_src_q[1] : window_src_q[0];
  assign run_above_o = band_i ? {PX_PER_WORD{band_above}} :
      (run_second ? window_above_q[1] : window_above_q[0]);
  assign run_g_o = run_second ? window_g_q[1] : window_g_q[0];
  assign run_g_res_o = run_second ? window_g_res_q[1] : window_g_res_q[0];
  assign run_e_o = run_second ? window_e_q[1] : window_e_q[0];

  // the word of the pixel issued, for the run's first step formed ahead of the loop
  assign issue_e_word_o = ahead_src_q ? window_e_q[1] : window_e_q[0];
  assign issue_g_word_o = current_g;
  assign issue_b_word_o = band_i ? {PX_PER_WORD{band_above}} : current_above;
  assign issue_g_res_word_o = base_res;
  assign gm_res_o = gm_res;
  assign run_src_res_o = run_second ? window_src_res_q[1] : window_src_res_q[0];
  assign run_above_res_o = band_i ? {PX_PER_WORD{band_res}} :
      (run_second ? window_above_res_q[1] : window_above_res_q[0]);
  assign word_last_o = word_is_last;
  assign pos_o = pos_q;

endmodule
