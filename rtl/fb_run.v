module fb_run #(
    parameter integer MAX_BITS = 16,
    parameter integer XFORM = 0
) (
    clk_i,
    rst_ni,
    advance_i,
    start_i,
    start_fast_i,
    start_value_i,
    start_res_i,
    start_gm_i,
    start_gm_res_i,
    first_f_i,
    first_h_i,
    first_bg_i,
    first_hres_i,
    start_pos_i,
    start_last_i,
    near_i,
    maxval_i,
    maxval_res_i,
    range_scaled_i,
    half_scaled_i,
    range_i,
    inverse_i,
    word_valid_i,
    word_src_i,
    word_above_i,
    word_src_res_i,
    word_above_res_i,
    word_g_i,
    word_g_res_i,
    word_e_i,
    word_last_i,
    pos_i,
    run_index_i,
    run_index_wr_en_o,
    run_index_o,
    ri_a_i,
    ri_n_i,
    ri_nn_i,
    ri_wr_en_o,
    ri_wr_type_o,
    ri_wr_a_o,
    ri_wr_n_o,
    ri_wr_nn_o,
    scan_o,
    matched_o,
    stopped_o,
    step_o,
    fill_count_o,
    fill_valid_o,
    fill_value_o,
    ri_recon_valid_o,
    ri_recon_value_o,
    ra_load_o,
    ra_value_o,
    ra_res_o,
    resume_o,
    eol_o,
    sym_valid_o,
    sym_o,
    busy_o
);

  `include "fb_defs.vh"
  `include "fb_sym.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer POS_W = 3;
  localparam integer STEP_W = 4;
  localparam integer SEGMENT_W = 16;
  localparam integer ONES_W = 6;
  localparam integer SMALL_W = 4;
  localparam integer LOOK = PX_PER_WORD - 1;
  localparam [RUN_INDEX_W-1:0] RUN_INDEX_LAST = {RUN_INDEX_W{1'b1}};
  localparam [ONES_W-1:0] ONES_CHUNK = 8;
  localparam [SMALL_W-1:0] SMALL_CAP = 8;
  // with the transform the run value and the row above are differences with component 0, and a
  // run sample is the run value shifted by component 0's sample and clamped
  localparam integer BP_W = PX_W + XFORM;
  localparam integer NB_W = PX_W + 2 * XFORM;

  input wire clk_i;
  input wire rst_ni;
  input wire advance_i;
  input wire start_i;
  input wire start_fast_i;
  input wire [PX_W-1:0] start_value_i;
  input wire [MOD_W-1:0] start_res_i;
  input wire [PX_W-1:0] start_gm_i;
  input wire [MOD_W-1:0] start_gm_res_i;
  input wire [PX_PER_WORD*NB_W-1:0] first_f_i;
  input wire [PX_PER_WORD*NB_W-1:0] first_h_i;
  input wire [PX_PER_WORD*NB_W-1:0] first_bg_i;
  input wire [PX_PER_WORD*MOD_W-1:0] first_hres_i;
  input wire [POS_W-1:0] start_pos_i;
  input wire start_last_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [MOD_W-1:0] maxval_res_i;
  input wire [SCALED_W-2:0] range_scaled_i;
  input wire [SCALED_W-2:0] half_scaled_i;
  input wire [RANGE_W-1:0] range_i;
  input wire [SCALED_W-1:0] inverse_i;
  input wire word_valid_i;
  input wire [PX_PER_WORD*PX_W-1:0] word_src_i;
  input wire [PX_PER_WORD*BP_W-1:0] word_above_i;
  input wire [PX_PER_WORD*MOD_W-1:0] word_src_res_i;
  input wire [PX_PER_WORD*MOD_W-1:0] word_above_res_i;
  input wire [PX_PER_WORD*PX_W-1:0] word_g_i;
  input wire [PX_PER_WORD*MOD_W-1:0] word_g_res_i;
  input wire [PX_PER_WORD*BP_W-1:0] word_e_i;
  input wire word_last_i;
  input wire [POS_W-1:0] pos_i;
  input wire [RUN_INDEX_W-1:0] run_index_i;
  output reg run_index_wr_en_o;
  output reg [RUN_INDEX_W-1:0] run_index_o;
  input wire [2*CTX_A_W-1:0] ri_a_i;
  input wire [2*CTX_N_W-1:0] ri_n_i;
  input wire [2*CTX_N_W-1:0] ri_nn_i;
  output wire ri_wr_en_o;
  output wire ri_wr_type_o;
  output wire [CTX_A_W-1:0] ri_wr_a_o;
  output wire [CTX_N_W-1:0] ri_wr_n_o;
  output wire [CTX_N_W-1:0] ri_wr_nn_o;
  output wire scan_o;
  output wire [STEP_W-1:0] matched_o;
  output wire stopped_o;
  output wire [STEP_W-1:0] step_o;
  output wire [STEP_W-1:0] fill_count_o;
  output wire fill_valid_o;
  output reg [PX_PER_WORD*PX_W-1:0] fill_value_o;
  output wire ri_recon_valid_o;
  output wire [PX_W-1:0] ri_recon_value_o;
  output wire ra_load_o;
  output wire [PX_W-1:0] ra_value_o;
  output wire [MOD_W-1:0] ra_res_o;
  output wire resume_o;
  output wire eol_o;
  output reg sym_valid_o;
  output reg [SYM_W-1:0] sym_o;
  output wire busy_o;

  localparam [1:0] RUN_IDLE = 2'd0;
  localparam [1:0] RUN_SCAN = 2'd1;
  localparam [1:0] RUN_TAIL = 2'd2;

  localparam [1:0] RI_NONE = 2'd0;
  localparam [1:0] RI_RECON = 2'd1;
  localparam [1:0] RI_CODE = 2'd2;
  localparam [1:0] RI_FAST = 2'd3;

  // copies of the line constants beside their readers, loaded from the line registers during
  // the line head and kept apart from the copies of the loop
  (* keep *) reg [NEAR_W-1:0] scan_near_q;
  (* keep *) reg [MOD_W-1:0] scan_maxval_res_q;
  (* keep *) reg [NEAR_W-1:0] fill_near_q;
  (* keep *) reg [NEAR_W-1:0] ri_near_q;
  (* keep *) reg [MOD_W-1:0] ri_maxval_res_q;
  (* keep *) reg [SCALED_W-2:0] ri_range_scaled_q;
  (* keep *) reg [SCALED_W-2:0] ri_half_scaled_q;
  (* keep *) reg [RANGE_W-1:0] ri_range_q;
  (* keep *) reg [SCALED_W-1:0] ri_inverse_q;

  always @(posedge clk_i) begin
    scan_near_q <= near_i;
    scan_maxval_res_q <= maxval_res_i;
    fill_near_q <= near_i;
    ri_near_q <= near_i;
    ri_maxval_res_q <= maxval_res_i;
    ri_range_scaled_q <= range_scaled_i;
    ri_half_scaled_q <= half_scaled_i;
    ri_range_q <= range_i;
    ri_inverse_q <= inverse_i;
  end

  // MAXVAL copies beside the interruption's clamp and the run samples' clamp
  wire [PX_W-1:0] ri_maxval;
  wire [PX_W-1:0] scan_maxval;

  fb_maxval_copy #(
      .MAX_BITS(PX_W)
  ) u_scan_maxval (
      .clk_i(clk_i),
      .maxval_i(maxval_i),
      .maxval_o(scan_maxval)
  );

  fb_maxval_copy #(
      .MAX_BITS(PX_W)
  ) u_ri_maxval (
      .clk_i(clk_i),
      .maxval_i(maxval_i),
      .maxval_o(ri_maxval)
  );

  reg [1:0] state_q;
  reg [1:0] ri_phase_q;
  reg [BP_W-1:0] value_q;
  reg [MOD_W-1:0] value_res_q;
  reg [RUN_INDEX_W-1:0] index_q;
  reg [SEGMENT_W-1:0] segment_q;
  reg [ONES_W-1:0] ones_q;
  reg end_pending_q;
  reg interrupt_pending_q;

  // operands of NB_W bits, signed with the transform and samples without it
  function within_near;
    input [NB_W-1:0] pixel_value;
    input [NB_W-1:0] reference_value;
    input [NEAR_W-1:0] near;
    reg signed [NB_W+1:0] difference;
    reg pixel_sign;
    reg reference_sign;
    begin
      pixel_sign = (XFORM != 0) && pixel_value[NB_W-1];
      reference_sign = (XFORM != 0) && reference_value[NB_W-1];
      difference = $signed({pixel_sign, pixel_sign, pixel_value}) -
          $signed({reference_sign, reference_sign, reference_value});
      within_near = (difference <= $signed({{(NB_W - NEAR_W + 2) {1'b0}}, near})) &&
          (difference >= -$signed({{(NB_W - NEAR_W + 2) {1'b0}}, near}));
    end
  endfunction

  `include "fb_mod.vh"

  function [NB_W-1:0] widen_signed;
    input [BP_W-1:0] value;
    begin
      widen_signed = {{(NB_W - BP_W) {value[BP_W-1]}}, value};
    end
  endfunction

  function [NB_W-1:0] widen;
    input [PX_W-1:0] value;
    begin
      widen = {{(NB_W - PX_W) {1'b0}}, value};
    end
  endfunction

  // the first step of a run is taken in the cycle it is found, from the loop's Ra and the
  // word of its first pixel; later steps scan one word a cycle
  wire scan_mode;
  wire scanning;
  wire stepping;
  wire [NB_W-1:0] value_now;
  wire [MOD_W-1:0] value_res_now;
  wire [POS_W-1:0] pos_now;
  wire last_now;
  wire emit_interrupt;
  wire emit_merged;
  wire [RUN_INDEX_W-1:0] index_after_interrupt;
  wire [RUN_INDEX_W-1:0] index_now;
  wire [SEGMENT_W-1:0] segment_now;

  assign scan_mode = (state_q == RUN_SCAN);
  assign scanning = scan_mode && word_valid_i;
  assign stepping = scanning || start_i;
  // the first step compares the loop's Ra with the word shifted ahead by g(x - 1); later steps
  // compare the run value, a difference, with the word's own differences
  assign value_now = scan_mode ? widen_signed(value_q) : widen(start_value_i);
  assign value_res_now = scan_mode ? value_res_q : start_res_i;
  assign pos_now = scan_mode ? pos_i : start_pos_i;
  assign last_now = scan_mode ? word_last_i : start_last_i;
  assign index_after_interrupt = (index_q == {RUN_INDEX_W{1'b0}}) ? index_q : (index_q - 1'b1);
  // a run may start while the last one emits its interruption, which lowers RUNindex. A start
  // outside the idle state comes only with that emission, so the state picks the index and the
  // emission's own terms stay off the segment arithmetic
  assign index_now = scan_mode ? index_q :
      ((state_q == RUN_TAIL) ? index_after_interrupt : run_index_i);
  assign segment_now = scan_mode ? segment_q : {SEGMENT_W{1'b0}};

  // per pixel: the run sample u = value + h, clamped; the pixel matches when its source lies
  // within NEAR of the clamped sample. Inside the range that is |f - value| <= NEAR with f ahead,
  // so the compare keeps the value as its last operand
  wire [PX_PER_WORD-1:0] match;
  wire [PX_PER_WORD-1:0] near_above;
  wire [PX_PER_WORD-1:0] over_above;
  wire [PX_PER_WORD*MOD_W-1:0] fill_res;
  wire [PX_PER_WORD*PX_W-1:0] above_px;
  wire [PX_PER_WORD*MOD_W-1:0] above_px_res;
  reg [STEP_W-1:0] matched;
  reg stopped;
  integer pixel;

  genvar lane_pixel;
  generate
    for (lane_pixel = 0; lane_pixel < PX_PER_WORD; lane_pixel = lane_pixel + 1) begin : g_pixel
      wire [PX_W-1:0] ix;
      wire [NB_W-1:0] f_value;
      wire [NB_W-1:0] h_value;
      wire [NB_W-1:0] b_value;
      wire [MOD_W-1:0] h_res;
      wire [NB_W-1:0] sample;
      wire [NB_W-1:0] above_sum;
      wire under;
      wire over;
      wire above_under;
      wire above_over;
      wire near_zero;
      wire near_top;
      wire [PX_W:0] headroom;

      assign ix = word_src_i[lane_pixel*PX_W+:PX_W];
      assign f_value = scan_mode ? widen_signed(word_e_i[lane_pixel*BP_W+:BP_W]) :
          first_f_i[lane_pixel*NB_W+:NB_W];
      assign h_value = scan_mode ? widen(word_g_i[lane_pixel*PX_W+:PX_W]) :
          first_h_i[lane_pixel*NB_W+:NB_W];
      assign b_value = scan_mode ? widen_signed(word_above_i[lane_pixel*BP_W+:BP_W]) :
          first_bg_i[lane_pixel*NB_W+:NB_W];
      assign h_res = scan_mode ? word_g_res_i[lane_pixel*MOD_W+:MOD_W] :
          first_hres_i[lane_pixel*MOD_W+:MOD_W];
      assign sample = value_now + h_value;
      assign above_sum = widen_signed(word_above_i[lane_pixel*BP_W+:BP_W]) +
          widen(word_g_i[lane_pixel*PX_W+:PX_W]);
      assign headroom = {1'b0, scan_maxval} - {1'b0, ix};

      if (XFORM != 0) begin : g_clamp
        assign under = sample[NB_W-1];
        assign over = !sample[NB_W-1] && (sample[NB_W-2:0] > {{(NB_W - 1 - PX_W) {1'b0}}, scan_maxval});
        assign above_under = above_sum[NB_W-1];
        assign above_over = !above_sum[NB_W-1] &&
            (above_sum[NB_W-2:0] > {{(NB_W - 1 - PX_W) {1'b0}}, scan_maxval});
      end else begin : g_no_clamp
        assign under = 1'b0;
        assign over = 1'b0;
        assign above_under = 1'b0;
        assign above_over = 1'b0;
      end

      assign near_zero = ({{(PX_W - NEAR_W) {1'b0}}, scan_near_q} >= ix);
      assign near_top = ({{(PX_W + 1 - NEAR_W) {1'b0}}, scan_near_q} >= headroom);
      assign match[lane_pixel] = under ? near_zero : (over ? near_top :
          within_near(f_value, value_now, scan_near_q));
      assign near_above[lane_pixel] = within_near(value_now, b_value, scan_near_q);
      if (XFORM != 0) begin : g_over_signed
        assign over_above[lane_pixel] = $signed(value_now) > $signed(b_value);
      end else begin : g_over_plain
        assign over_above[lane_pixel] = value_now > b_value;
      end

      always @(*) begin
        fill_value_o[lane_pixel*PX_W+:PX_W] = under ? {PX_W{1'b0}} :
            (over ? scan_maxval : sample[PX_W-1:0]);
      end
      assign fill_res[lane_pixel*MOD_W+:MOD_W] = under ? {MOD_W{1'b0}} :
          (over ? scan_maxval_res_q : mod_add(value_res_now, h_res, {fill_near_q, 1'b1}));
      assign above_px[lane_pixel*PX_W+:PX_W] = above_under ? {PX_W{1'b0}} :
          (above_over ? scan_maxval : above_sum[PX_W-1:0]);
      assign above_px_res[lane_pixel*MOD_W+:MOD_W] = above_under ? {MOD_W{1'b0}} :
          (above_over ? scan_maxval_res_q : ((XFORM != 0) ? mod_add(
          word_above_res_i[lane_pixel*MOD_W+:MOD_W], word_g_res_i[lane_pixel*MOD_W+:MOD_W], {
            fill_near_q, 1'b1
          }
      ) : word_above_res_i[lane_pixel*MOD_W+:MOD_W]));
    end
  endgenerate

  always @(*) begin
    matched = {STEP_W{1'b0}};
    stopped = 1'b0;
    for (pixel = 0; pixel < PX_PER_WORD; pixel = pixel + 1) begin
      if (pixel >= pos_now) begin
        if (!match[pixel]) begin
          stopped = 1'b1;
        end
        if (!stopped) begin
          matched = matched + 1'b1;
        end
      end
    end
  end

  // segments completed by the matched pixels: the open one, then up to seven more whose
  // sizes, capped at 8, come from the J table ahead of the index
  wire [RUN_J_W-1:0] j_now;
  wire [SEGMENT_W-1:0] segment_size;
  wire [SEGMENT_W-1:0] segment_left;
  wire first_done;
  wire [STEP_W-1:0] rest;
  wire [RUN_INDEX_W-1:0] index_first;
  wire [LOOK*RUN_J_W-1:0] j_ahead;
  wire [LOOK*SMALL_W-1:0] reach;
  reg [STEP_W-1:0] extra;
  reg [SMALL_W-1:0] used;
  wire [ONES_W-1:0] ones_now;
  wire [SEGMENT_W-1:0] segment_next;
  wire [RUN_INDEX_W:0] index_sum;
  wire [RUN_INDEX_W-1:0] index_next;

  fb_jtab u_jtab (
      .index_i(index_now),
      .j_o(j_now)
  );

  assign segment_size = {{(SEGMENT_W - 1) {1'b0}}, 1'b1} << j_now;
  assign segment_left = segment_size - segment_now;
  assign first_done = {{(SEGMENT_W - STEP_W) {1'b0}}, matched} >= segment_left;
  assign rest = matched - segment_left[STEP_W-1:0];
  assign index_first = (index_now == RUN_INDEX_LAST) ? index_now : (index_now + 1'b1);

  genvar ahead;
  generate
    for (ahead = 0; ahead < LOOK; ahead = ahead + 1) begin : g_ahead
      localparam [RUN_INDEX_W:0] OFFSET = ahead;
      wire [RUN_INDEX_W:0] index_wide;
      wire [RUN_INDEX_W-1:0] index_capped;
      wire [SMALL_W-1:0] size_capped;
      wire [SMALL_W:0] reach_sum;

      assign index_wide   = {1'b0, index_first} + OFFSET;
      assign index_capped = index_wide[RUN_INDEX_W] ? RUN_INDEX_LAST : index_wide[RUN_INDEX_W-1:0];

      fb_jtab u_jtab_ahead (
          .index_i(index_capped),
          .j_o(j_ahead[ahead*RUN_J_W+:RUN_J_W])
      );

      assign size_capped = (j_ahead[ahead*RUN_J_W+:RUN_J_W] >= 4'd3) ? SMALL_CAP :
          ({{(SMALL_W - 1) {1'b0}}, 1'b1} << j_ahead[ahead*RUN_J_W+:2]);
      if (ahead == 0) begin : g_first
        assign reach_sum = {1'b0, size_capped};
      end else begin : g_next
        assign reach_sum = {1'b0, reach[(ahead-1)*SMALL_W+:SMALL_W]} + {1'b0, size_capped};
      end
      assign reach[ahead*SMALL_W+:SMALL_W] = (reach_sum > {1'b0, SMALL_CAP}) ? SMALL_CAP :
          reach_sum[SMALL_W-1:0];
    end
  endgenerate

  always @(*) begin
    extra = {STEP_W{1'b0}};
    used  = {SMALL_W{1'b0}};
    for (pixel = 0; pixel < LOOK; pixel = pixel + 1) begin
      if (reach[pixel*SMALL_W+:SMALL_W] <= {1'b0, rest[SMALL_W-2:0]}) begin
        extra = pixel[STEP_W-1:0] + 1'b1;
        used  = reach[pixel*SMALL_W+:SMALL_W];
      end
    end
  end

  assign ones_now = first_done ? ({{(ONES_W - STEP_W) {1'b0}}, extra} + 1'b1) : {ONES_W{1'b0}};
  assign segment_next = first_done ?
      {{(SEGMENT_W - STEP_W) {1'b0}}, rest - used} :
      (segment_now + {{(SEGMENT_W - STEP_W) {1'b0}}, matched});
  assign index_sum = {1'b0, index_first} + {{(RUN_INDEX_W + 1 - STEP_W) {1'b0}}, extra};
  assign index_next = !first_done ? index_now :
      (index_sum[RUN_INDEX_W] ? RUN_INDEX_LAST : index_sum[RUN_INDEX_W-1:0]);

  wire line_end;
  assign line_end = !stopped && last_now;

  // the run value kept for the later steps: Ra less g(x - 1) of the run's first pixel
  wire [BP_W-1:0] run_value_start;

  generate
    if (XFORM != 0) begin : g_value_shift
      assign run_value_start = {1'b0, start_value_i} - {1'b0, start_gm_i};
    end else begin : g_value_plain
      assign run_value_start = start_value_i;
      /* verilator lint_off UNUSEDSIGNAL */
      wire gm_unused;
      assign gm_unused = ^{start_gm_i, first_h_i, first_hres_i, word_e_i, word_g_i, word_g_res_i};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // run interruption pixel, taken from the word where the run stops
  wire [POS_W-1:0] stop_pos;
  wire [PX_W-1:0] stop_ix;
  reg [PX_W-1:0] ri_ix_q;
  reg [PX_W-1:0] ri_same_q;
  reg [PX_W-1:0] ri_rb_q;
  reg ri_type_q;
  reg ri_negative_q;
  wire ri_type;
  wire ri_negative;

  assign stop_pos = pos_now + matched[POS_W-1:0];
  assign stop_ix = word_src_i[stop_pos*PX_W+:PX_W];

  // the run value is compared with every pixel above ahead of the stop position, which only
  // picks the result; the predictions of both interruption types are picked the same way

  assign ri_type = near_above[stop_pos];
  assign ri_negative = !ri_type && over_above[stop_pos];

  // residues of the interruption pixel, picked beside it from the residues of the window
  reg [MOD_W-1:0] ri_ix_res_q;
  reg [MOD_W-1:0] ri_same_res_q;
  reg [MOD_W-1:0] ri_rb_res_q;
  wire [ PX_W-1:0] ri_px;
  wire [MOD_W-1:0] ri_px_res;

  assign ri_px = ri_type_q ? ri_same_q : ri_rb_q;
  assign ri_px_res = ri_type_q ? ri_same_res_q : ri_rb_res_q;

  wire [PX_W-1:0] ri_rx;
  wire [MOD_W-1:0] ri_rx_res;
  wire [SCALED_W-1:0] ri_err_scaled;
  reg ri_write_q;
  reg ri_write_type_q;
  reg [ERR_W-1:0] ri_write_err_q;

  fb_nearq #(
      .MAX_BITS(MAX_BITS)
  ) u_nearq (
      .ix_i(ri_ix_q),
      .ix_res_i(ri_ix_res_q),
      .px_i(ri_px),
      .px_res_i(ri_px_res),
      .negative_i(ri_negative_q),
      .near_i(ri_near_q),
      .maxval_i(ri_maxval),
      .maxval_res_i(ri_maxval_res_q),
      .rx_o(ri_rx),
      .rx_res_o(ri_rx_res),
      .err_scaled_o(ri_err_scaled)
  );

  wire [ERR_W-1:0] ri_err;
  wire [SCALED_W-1:0] quotient;
  wire [SCALED_W-1:0] ri_err_wide;
  wire [CTX_A_W-1:0] ri_a_old;
  wire [CTX_N_W-1:0] ri_n_old;
  wire [CTX_N_W-1:0] ri_nn_old;

  // the reduced error is an exact multiple of 2 * NEAR + 1, so the odd inverse divides it
  fb_run_quot #(
      .MAX_BITS(MAX_BITS)
  ) u_quot (
      .clk_i(clk_i),
      .load_i(advance_i && ri_recon_valid_o),
      .type_i(ri_type_q),
      .negative_i(ri_negative_q),
      .ix_i(ri_ix_q),
      .ix_res_i(ri_ix_res_q),
      .same_i(ri_same_q),
      .same_res_i(ri_same_res_q),
      .above_i(ri_rb_q),
      .above_res_i(ri_rb_res_q),
      .near_i(ri_near_q),
      .inverse_i(ri_inverse_q),
      .range_i(ri_range_q),
      .range_scaled_i(ri_range_scaled_q),
      .half_scaled_i(ri_half_scaled_q),
      .err_scaled_i(ri_err_scaled),
      .quotient_o(quotient)
  );

  // a run that stopped at its first pixel at NEAR 0 codes it in the cycle after the start, where
  // the loop has already taken the pixel as Ra; at NEAR 0 the error needs no residues and no
  // product. Both interruption types are reduced at once and the type picks last, because the
  // type leaves its register late in the whole block
  wire [SCALED_W-1:0] fast_same;
  wire [SCALED_W-1:0] fast_above;
  wire [SCALED_W-1:0] fast_above_negated;
  wire [SCALED_W-1:0] fast_above_scaled;
  wire [SCALED_W-1:0] fast_same_reduced;
  wire [SCALED_W-1:0] fast_above_reduced;
  wire [SCALED_W-1:0] fast_reduced;

  assign fast_same = {2'b00, ri_ix_q} - {2'b00, ri_same_q};
  assign fast_above = {2'b00, ri_ix_q} - {2'b00, ri_rb_q};
  assign fast_above_negated = {2'b00, ri_rb_q} - {2'b00, ri_ix_q};
  assign fast_above_scaled = ri_negative_q ? fast_above_negated : fast_above;

  fb_modred #(
      .WIDTH(SCALED_W)
  ) u_fast_same (
      .err_i  (fast_same),
      .range_i(ri_range_scaled_q),
      .half_i (ri_half_scaled_q),
      .err_o  (fast_same_reduced)
  );

  fb_modred #(
      .WIDTH(SCALED_W)
  ) u_fast_above (
      .err_i  (fast_above_scaled),
      .range_i(ri_range_scaled_q),
      .half_i (ri_half_scaled_q),
      .err_o  (fast_above_reduced)
  );

  assign fast_reduced = ri_type_q ? fast_same_reduced : fast_above_reduced;
  assign ri_err_wide = emit_merged ? fast_reduced : quotient;

  generate
    if (ERR_W > SCALED_W) begin : g_error_extend
      assign ri_err = {{(ERR_W - SCALED_W) {ri_err_wide[SCALED_W-1]}}, ri_err_wide};
    end else begin : g_error_cut
      assign ri_err = ri_err_wide[ERR_W-1:0];
    end
  endgenerate
  assign ri_a_old  = ri_type_q ? ri_a_i[CTX_A_W+:CTX_A_W] : ri_a_i[0+:CTX_A_W];
  assign ri_n_old  = ri_type_q ? ri_n_i[CTX_N_W+:CTX_N_W] : ri_n_i[0+:CTX_N_W];
  assign ri_nn_old = ri_type_q ? ri_nn_i[CTX_N_W+:CTX_N_W] : ri_nn_i[0+:CTX_N_W];

  // the context is written in the cycle after the symbol, from its own registers, because a
  // new run may have replaced the interruption pixel by then
  wire [CTX_A_W-1:0] write_a_old;
  wire [CTX_N_W-1:0] write_n_old;
  wire [CTX_N_W-1:0] write_nn_old;

  assign write_a_old  = ri_write_type_q ? ri_a_i[CTX_A_W+:CTX_A_W] : ri_a_i[0+:CTX_A_W];
  assign write_n_old  = ri_write_type_q ? ri_n_i[CTX_N_W+:CTX_N_W] : ri_n_i[0+:CTX_N_W];
  assign write_nn_old = ri_write_type_q ? ri_nn_i[CTX_N_W+:CTX_N_W] : ri_nn_i[0+:CTX_N_W];

  fb_riupd u_riupd (
      .a_i(write_a_old),
      .n_i(write_n_old),
      .nn_i(write_nn_old),
      .err_i(ri_write_err_q),
      .ritype_i(ri_write_type_q),
      .a_o(ri_wr_a_o),
      .n_o(ri_wr_n_o),
      .nn_o(ri_wr_nn_o)
  );

  // symbols after the scan: segment ones, run end, then the interruption pixel
  wire emit_ones;
  wire emit_end;
  wire [ONES_W-1:0] ones_chunk;
  wire [ONES_W-3:0] ones_chunks;
  wire [3:0] symbols_left;
  wire [RUN_J_W-1:0] j_tail;

  fb_jtab u_jtab_tail (
      .index_i(index_q),
      .j_o(j_tail)
  );

  assign emit_ones = (state_q == RUN_TAIL) && (ones_q != {ONES_W{1'b0}});
  assign emit_merged = (state_q == RUN_TAIL) && (ri_phase_q == RI_FAST);
  assign emit_end = (state_q == RUN_TAIL) && !emit_ones && end_pending_q && !emit_merged;
  assign emit_interrupt = ((state_q == RUN_TAIL) && !emit_ones && !end_pending_q &&
      interrupt_pending_q && (ri_phase_q == RI_CODE)) || emit_merged;
  assign ones_chunk = (ones_q > ONES_CHUNK) ? ONES_CHUNK : ones_q;
  assign ones_chunks = {1'b0, ones_q[ONES_W-1:3]} + {{(ONES_W - 3) {1'b0}}, (ones_q[2:0] != 3'd0)};
  assign symbols_left = ones_chunks + {3'b000, end_pending_q} + {3'b000, interrupt_pending_q};

  always @(*) begin
    sym_valid_o = emit_ones || emit_end || emit_interrupt;
    sym_o = {SYM_W{1'b0}};
    if (emit_ones) begin
      sym_o[SYM_TYPE_LSB+:SYM_TYPE_W] = SYM_RUN_ONES;
      sym_o[SYM_ONES_LSB+:SYM_ONES_W] = ones_chunk[SYM_ONES_W-1:0];
    end else if (emit_end) begin
      sym_o[SYM_TYPE_LSB+:SYM_TYPE_W] = SYM_RUN_END;
      sym_o[SYM_REM_LSB+:SYM_REM_W] = segment_q[SYM_REM_W-1:0];
      sym_o[SYM_J_LSB+:RUN_J_W] = j_tail;
    end else if (emit_interrupt) begin
      sym_o[SYM_TYPE_LSB+:SYM_TYPE_W] = emit_merged ? SYM_END_INTERRUPT : SYM_INTERRUPT;
      sym_o[SYM_ERR_LSB+:ERR_W] = ri_err;
      sym_o[SYM_A_LSB+:CTX_A_W] = ri_a_old;
      sym_o[SYM_N_LSB+:CTX_N_W] = ri_n_old;
      sym_o[SYM_NN_LSB+:CTX_N_W] = ri_nn_old;
      sym_o[SYM_RITYPE_BIT] = ri_type_q;
      sym_o[SYM_J_LSB+:RUN_J_W] = j_tail;
    end
  end

  assign ri_wr_en_o   = ri_write_q;
  assign ri_wr_type_o = ri_write_type_q;

  // a run ending at the line end writes RUNindex after its full segments
  always @(*) begin
    run_index_wr_en_o = 1'b0;
    run_index_o = index_after_interrupt;
    if (advance_i && stepping && line_end) begin
      run_index_wr_en_o = 1'b1;
      run_index_o = index_next;
    end else if (advance_i && emit_interrupt) begin
      run_index_wr_en_o = 1'b1;
    end
  end

  assign scan_o = scan_mode;
  assign matched_o = matched;
  assign stopped_o = stopped;
  assign step_o = scanning ? (matched + {{(STEP_W - 1) {1'b0}}, stopped}) : {STEP_W{1'b0}};
  assign eol_o = stepping && line_end;
  assign fill_valid_o = stepping && (matched != {STEP_W{1'b0}});
  assign fill_count_o = matched;
  assign ri_recon_valid_o = (state_q == RUN_TAIL) && (ri_phase_q == RI_RECON);
  assign ri_recon_value_o = ri_rx;
  assign ra_load_o = advance_i && ri_recon_valid_o;
  assign ra_value_o = ri_rx;
  assign ra_res_o = ri_rx_res;

  // a regular pixel issued now has its symbol three cycles later, after the remaining ones
  assign resume_o = (state_q == RUN_TAIL) && (symbols_left <= 4'd3);
  assign busy_o = (state_q != RUN_IDLE);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RUN_IDLE;
      ri_phase_q <= RI_NONE;
      index_q <= {RUN_INDEX_W{1'b0}};
      segment_q <= {SEGMENT_W{1'b0}};
      ones_q <= {ONES_W{1'b0}};
      end_pending_q <= 1'b0;
      interrupt_pending_q <= 1'b0;
      value_q <= {BP_W{1'b0}};
      value_res_q <= {MOD_W{1'b0}};
      ri_write_q <= 1'b0;
    end else if (!advance_i) begin
      ri_write_q <= 1'b0;
    end else begin
      ri_write_q <= emit_interrupt;

      // tail of the previous run
      if (state_q == RUN_TAIL) begin
        if (emit_ones) begin
          ones_q <= ones_q - ones_chunk;
        end
        if (emit_end || emit_merged) begin
          end_pending_q <= 1'b0;
        end
        if (ri_phase_q == RI_RECON) begin
          ri_phase_q <= RI_CODE;
        end
        if (emit_interrupt) begin
          interrupt_pending_q <= 1'b0;
          ri_phase_q <= RI_NONE;
          state_q <= RUN_IDLE;
        end
      end

      // a new run or the next word of this one
      if (start_i || scanning) begin
        index_q <= index_next;
        segment_q <= segment_next;
        ones_q <= (scan_mode ? ones_q : {ONES_W{1'b0}}) + ones_now;
        if (start_i) begin
          value_q <= run_value_start;
          value_res_q <= mod_add(start_res_i, mod_neg(start_gm_res_i, {fill_near_q, 1'b1}),
                                 {fill_near_q, 1'b1});
        end
        if (stopped) begin
          state_q <= RUN_TAIL;
          ri_phase_q <= (start_i && start_fast_i) ? RI_FAST : RI_RECON;
          end_pending_q <= 1'b1;
          interrupt_pending_q <= 1'b1;
        end else if (line_end) begin
          state_q <= RUN_IDLE;
        end else begin
          state_q <= RUN_SCAN;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (advance_i && stepping && stopped) begin
      ri_ix_q <= stop_ix;
      ri_same_q <= fill_value_o[stop_pos*PX_W+:PX_W];
      ri_rb_q <= above_px[stop_pos*PX_W+:PX_W];
      ri_ix_res_q <= word_src_res_i[stop_pos*MOD_W+:MOD_W];
      ri_same_res_q <= fill_res[stop_pos*MOD_W+:MOD_W];
      ri_rb_res_q <= above_px_res[stop_pos*MOD_W+:MOD_W];
      ri_type_q <= ri_type;
      ri_negative_q <= ri_negative;
    end
    if (advance_i && emit_interrupt) begin
      ri_write_type_q <= ri_type_q;
      ri_write_err_q  <= ri_err;
    end
  end

endmodule
