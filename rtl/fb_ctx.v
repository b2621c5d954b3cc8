module fb_ctx #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    lb_line_valid_i,
    lb_line_frame_i,
    lb_line_num_i,
    lb_line_last_i,
    lb_line_comp_i,
    lb_line_start_o,
    lb_line_xform_o,
    lb_line_start_comp_o,
    lb_line_words_o,
    lb_word_valid_i,
    lb_word_ready_o,
    lb_word_src_i,
    lb_word_above_i,
    lb_word_cur0_i,
    lb_word_above0_i,
    lb_word_last_i,
    lb_wr_en_o,
    lb_wr_word_o,
    lb_wr_mask_o,
    lb_wr_data_o,
    lb_line_done_o,
    ctx_sym_valid_o,
    genc_sym_ready_i,
    ctx_sym_o,
    ctx_px_valid_o,
    pack_px_ready_i,
    ctx_px_count_o,
    ctx_px_data_o,
    pack_half_free_i,
    ctx_half_claim_o,
    pack_line_done_i,
    pack_line_raw_i,
    rate_near_req_o,
    rate_near_parity_o,
    rate_near_ack_i,
    rate_near_i,
    ctx_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"

  localparam integer MOD_W = NEAR_W + 1;
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer POS_W = 3;
  localparam integer STEP_W = 4;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer XFORM = (COLOR != 0) ? 1 : 0;
  localparam integer NB_W = MAX_BITS + 2 * XFORM;
  localparam integer BP_W = MAX_BITS + XFORM;
  localparam integer BP_WORD_W = PX_PER_WORD * BP_W;
  localparam integer NB_WORD_W = PX_PER_WORD * NB_W;
  localparam integer RES_WORD_W = PX_PER_WORD * (NEAR_W + 1);

  input wire clk_i;
  input wire rst_ni;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire lb_line_valid_i;
  input wire [FRAME_W-1:0] lb_line_frame_i;
  input wire [LINE_W-1:0] lb_line_num_i;
  input wire lb_line_last_i;
  input wire [COMP_W-1:0] lb_line_comp_i;
  output reg lb_line_start_o;
  output reg lb_line_xform_o;
  output reg [COMP_W-1:0] lb_line_start_comp_o;
  output reg [WORDS_W-1:0] lb_line_words_o;
  input wire lb_word_valid_i;
  output wire lb_word_ready_o;
  input wire [WORD_W-1:0] lb_word_src_i;
  input wire [WORD_W-1:0] lb_word_above_i;
  input wire [WORD_W-1:0] lb_word_cur0_i;
  input wire [WORD_W-1:0] lb_word_above0_i;
  input wire lb_word_last_i;
  output reg lb_wr_en_o;
  output reg [WORD_ADDR_W-1:0] lb_wr_word_o;
  output reg [PX_PER_WORD-1:0] lb_wr_mask_o;
  output reg [WORD_W-1:0] lb_wr_data_o;
  output reg lb_line_done_o;
  output wire ctx_sym_valid_o;
  input wire genc_sym_ready_i;
  output wire [SYM_W-1:0] ctx_sym_o;
  output wire ctx_px_valid_o;
  input wire pack_px_ready_i;
  output wire [PX_COUNT_W-1:0] ctx_px_count_o;
  output wire [WORD_W-1:0] ctx_px_data_o;
  input wire pack_half_free_i;
  output reg ctx_half_claim_o;
  input wire pack_line_done_i;
  input wire pack_line_raw_i;
  output reg rate_near_req_o;
  output reg rate_near_parity_o;
  input wire rate_near_ack_i;
  input wire [NEAR_W-1:0] rate_near_i;
  output wire ctx_busy_o;

  // output registers and the common advance
  reg sym_valid_q;
  reg [SYM_W-1:0] sym_q;
  reg px_valid_q;
  reg [PX_COUNT_W-1:0] px_count_q;
  reg [WORD_W-1:0] px_data_q;
  wire advance;

  // symbols and pixels leave through one register each; everything stalls together
  assign advance = !(sym_valid_q && !genc_sym_ready_i) && !(px_valid_q && !pack_px_ready_i);

  // line sequencer and line constants
  wire line_start;
  wire seq_head;
  wire seq_code;
  wire head_symbol;
  wire eol_symbol;
  wire [SYM_W-1:0] line_sym;
  wire [WORDS_W-1:0] line_words;
  wire [NEAR_W-1:0] line_near;
  wire line_band;
  wire [COMP_W-1:0] line_comp;
  wire line_xform;
  wire [PX_W-1:0] line_p0;
  wire [THRESH_W-1:0] line_t1;
  wire [THRESH_W-1:0] line_t2;
  wire [THRESH_W-1:0] line_t3;
  wire [PX_W-1:0] line_maxval;
  wire [MOD_W-1:0] line_maxval_res;
  wire [SCALED_W-1:0] line_range_scaled;
  wire [SCALED_W-1:0] line_half_scaled;
  wire [RANGE_W-1:0] line_range;
  wire [SCALED_W-1:0] line_inverse;
  wire ctx_clear;
  wire [BITS_W-1:0] clear_bits;
  wire [NEAR_W-1:0] clear_near;
  wire seq_busy;
  wire window_ready;
  wire [PX_W-1:0] first_pixel;
  wire line_walked;
  wire loop_busy;
  wire run_busy;

  fb_ctx_seq #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_cfg_i(enc_cfg_i),
      .lb_line_valid_i(lb_line_valid_i),
      .lb_line_frame_i(lb_line_frame_i),
      .lb_line_num_i(lb_line_num_i),
      .lb_line_last_i(lb_line_last_i),
      .lb_line_comp_i(lb_line_comp_i),
      .lb_line_start_o(lb_line_start_o),
      .lb_line_xform_o(lb_line_xform_o),
      .lb_line_start_comp_o(lb_line_start_comp_o),
      .lb_line_words_o(lb_line_words_o),
      .lb_line_done_o(lb_line_done_o),
      .pack_half_free_i(pack_half_free_i),
      .ctx_half_claim_o(ctx_half_claim_o),
      .pack_line_done_i(pack_line_done_i),
      .pack_line_raw_i(pack_line_raw_i),
      .rate_near_req_o(rate_near_req_o),
      .rate_near_parity_o(rate_near_parity_o),
      .rate_near_ack_i(rate_near_ack_i),
      .rate_near_i(rate_near_i),
      .advance_i(advance),
      .window_ready_i(window_ready),
      .px_valid_i(px_valid_q),
      .walked_i(line_walked && !loop_busy && !run_busy),
      .p0_i(first_pixel),
      .line_start_o(line_start),
      .head_o(seq_head),
      .code_o(seq_code),
      .head_symbol_o(head_symbol),
      .eol_symbol_o(eol_symbol),
      .line_sym_o(line_sym),
      .words_o(line_words),
      .near_o(line_near),
      .band_o(line_band),
      .comp_o(line_comp),
      .xform_o(line_xform),
      .p0_o(line_p0),
      .t1_o(line_t1),
      .t2_o(line_t2),
      .t3_o(line_t3),
      .maxval_o(line_maxval),
      .maxval_res_o(line_maxval_res),
      .range_scaled_o(line_range_scaled),
      .half_scaled_o(line_half_scaled),
      .range_o(line_range),
      .inverse_o(line_inverse),
      .clear_o(ctx_clear),
      .clear_bits_o(clear_bits),
      .clear_near_o(clear_near),
      .busy_o(seq_busy)
  );

  // context store
  wire ctx_rd_en;
  wire [CTX_ROW_W-1:0] ctx_rd_row;
  wire [CTX_BANKS*CTX_W-1:0] ctx_row;
  wire ctx_wr_en;
  wire [CTX_BANK_W-1:0] ctx_wr_bank;
  wire [CTX_ROW_W-1:0] ctx_wr_row;
  wire [CTX_W-1:0] ctx_wr_ctx;
  wire [2*CTX_A_W-1:0] ri_a;
  wire [2*CTX_N_W-1:0] ri_n;
  wire [2*CTX_N_W-1:0] ri_nn;
  wire ri_wr_en;
  wire ri_wr_type;
  wire [CTX_A_W-1:0] ri_wr_a;
  wire [CTX_N_W-1:0] ri_wr_n;
  wire [CTX_N_W-1:0] ri_wr_nn;
  wire [RUN_INDEX_W-1:0] run_index;
  wire run_index_wr_en;
  wire [RUN_INDEX_W-1:0] run_index_wr;
  wire run_swap;
  wire [RUN_INDEX_W-1:0] run_swap_index;

  fb_ctxmem #(
      .MAX_BITS(MAX_BITS)
  ) u_ctxmem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(ctx_clear),
      .clear_bits_i(clear_bits),
      .clear_near_i(clear_near),
      .rd_en_i(ctx_rd_en),
      .rd_row_i(ctx_rd_row),
      .rd_ctx_o(ctx_row),
      .wr_en_i(ctx_wr_en),
      .wr_bank_i(ctx_wr_bank),
      .wr_row_i(ctx_wr_row),
      .wr_ctx_i(ctx_wr_ctx),
      .ri_a_o(ri_a),
      .ri_n_o(ri_n),
      .ri_nn_o(ri_nn),
      .ri_wr_en_i(ri_wr_en),
      .ri_wr_type_i(ri_wr_type),
      .ri_wr_a_i(ri_wr_a),
      .ri_wr_n_i(ri_wr_n),
      .ri_wr_nn_i(ri_wr_nn),
      .run_index_o(run_index),
      .run_index_wr_en_i(run_index_wr_en || run_swap),
      .run_index_i(run_swap ? run_swap_index : run_index_wr)
  );

  // RUNindex of each component: the store holds the current component's, the other two wait
  // here and are swapped in after a line of another component starts, before its first run

  generate
    if (COLOR != 0) begin : g_run_saved
      reg [RUN_INDEX_W-1:0] saved_q[0:COMPONENTS-1];
      reg [COMP_W-1:0] owner_q;
      reg started_q;
      reg swap_q;
      integer comp_index;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (comp_index = 0; comp_index < COMPONENTS; comp_index = comp_index + 1) begin
            saved_q[comp_index] <= {RUN_INDEX_W{1'b0}};
          end
          owner_q <= {COMP_W{1'b0}};
          started_q <= 1'b0;
          swap_q <= 1'b0;
        end else begin
          started_q <= line_start;
          swap_q <= 1'b0;
          if (started_q && (line_comp != owner_q)) begin
            for (comp_index = 0; comp_index < COMPONENTS; comp_index = comp_index + 1) begin
              if (owner_q == comp_index[COMP_W-1:0]) begin
                saved_q[comp_index] <= run_index;
              end
            end
            owner_q <= line_comp;
            swap_q <= 1'b1;
          end
          // a clear resets every component's RUNindex
          if (ctx_clear) begin
            for (comp_index = 0; comp_index < COMPONENTS; comp_index = comp_index + 1) begin
              saved_q[comp_index] <= {RUN_INDEX_W{1'b0}};
            end
          end
        end
      end

      assign run_swap = swap_q;
      assign run_swap_index = (owner_q == 2'd1) ? saved_q[1] :
          ((owner_q == 2'd2) ? saved_q[2] : saved_q[0]);
    end else begin : g_run_single
      assign run_swap = 1'b0;
      assign run_swap_index = {RUN_INDEX_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire comp_unused;
      assign comp_unused = ^line_comp;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // pixel window and walker
  wire issue;
  wire [PX_W-1:0] ix;
  wire [NB_W-1:0] rb;
  wire [NB_W-1:0] rc;
  wire [NB_W-1:0] delta;
  wire [NB_W-1:0] rbx;
  wire [PX_W-1:0] gm;
  wire [MOD_W-1:0] ix_res;
  wire [MOD_W-1:0] rb_res;
  wire [MOD_W-1:0] rc_res;
  wire [MOD_W-1:0] delta_res;
  wire [MOD_W-1:0] rbx_res;
  wire [PX_X_W-1:0] x_now;
  wire zero12;
  wire negative12;
  wire [WORD_ADDR_W-1:0] walk_word;
  wire [PX_X_W-1:0] recon_x;
  wire verdict;
  wire verdict_run;
  wire verdict_differs;
  wire zero_pending;
  wire old_word_pending;
  wire run_taken;
  wire run_fast;
  wire run_slow;
  wire run_keep;
  wire run_last;
  wire run_word_valid;
  wire [WORD_W-1:0] run_src;
  wire [BP_WORD_W-1:0] run_above;
  wire [WORD_W-1:0] run_g;
  wire [RES_WORD_W-1:0] run_g_res;
  wire [BP_WORD_W-1:0] run_e;
  wire [BP_WORD_W-1:0] issue_e_word;
  wire [WORD_W-1:0] issue_g_word;
  wire [BP_WORD_W-1:0] issue_b_word;
  wire [RES_WORD_W-1:0] issue_g_res_word;
  wire [MOD_W-1:0] gm_res;
  wire [PX_PER_WORD*MOD_W-1:0] run_src_res;
  wire [PX_PER_WORD*MOD_W-1:0] run_above_res;
  wire word_is_last;
  wire [POS_W-1:0] pos;
  wire run_resume;
  wire run_eol;
  wire run_scan;
  wire [STEP_W-1:0] run_matched;
  wire run_stopped;
  wire [STEP_W-1:0] run_step;

  fb_ctx_walk #(
      .MAX_BITS(MAX_BITS),
      .XFORM(XFORM)
  ) u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .line_start_i(line_start),
      .head_i(seq_head),
      .code_i(seq_code),
      .words_i(line_words),
      .near_i(line_near),
      .band_i(line_band),
      .p0_i(line_p0),
      .p0_load_i(head_symbol),
      .t1_i(line_t1),
      .t2_i(line_t2),
      .t3_i(line_t3),
      .lb_line_start_i(lb_line_start_o),
      .lb_word_valid_i(lb_word_valid_i),
      .lb_word_ready_o(lb_word_ready_o),
      .lb_word_src_i(lb_word_src_i),
      .lb_word_above_i(lb_word_above_i),
      .lb_word_cur0_i(lb_word_cur0_i),
      .lb_word_above0_i(lb_word_above0_i),
      .window_ready_o(window_ready),
      .first_pixel_o(first_pixel),
      .line_walked_o(line_walked),
      .issue_o(issue),
      .ix_o(ix),
      .rb_o(rb),
      .rc_o(rc),
      .delta_o(delta),
      .rbx_o(rbx),
      .gm_o(gm),
      .ix_res_o(ix_res),
      .rb_res_o(rb_res),
      .rc_res_o(rc_res),
      .delta_res_o(delta_res),
      .rbx_res_o(rbx_res),
      .x_o(x_now),
      .zero_o(zero12),
      .negative_o(negative12),
      .row_o(ctx_rd_row),
      .word_o(walk_word),
      .recon_x_i(recon_x),
      .verdict_i(verdict),
      .verdict_run_i(verdict_run),
      .verdict_differs_i(verdict_differs),
      .zero_pending_i(zero_pending),
      .old_word_pending_i(old_word_pending),
      .run_taken_o(run_taken),
      .run_fast_o(run_fast),
      .run_slow_o(run_slow),
      .run_keep_o(run_keep),
      .run_last_o(run_last),
      .run_word_valid_o(run_word_valid),
      .run_src_o(run_src),
      .run_above_o(run_above),
      .run_src_res_o(run_src_res),
      .run_above_res_o(run_above_res),
      .run_g_o(run_g),
      .run_g_res_o(run_g_res),
      .run_e_o(run_e),
      .issue_e_word_o(issue_e_word),
      .issue_g_word_o(issue_g_word),
      .issue_b_word_o(issue_b_word),
      .issue_g_res_word_o(issue_g_res_word),
      .gm_res_o(gm_res),
      .word_last_o(word_is_last),
      .pos_o(pos),
      .run_resume_i(run_resume),
      .run_eol_i(run_eol),
      .run_busy_i(run_busy),
      .run_matched_i(run_matched),
      .run_stopped_i(run_stopped),
      .run_step_i(run_step)
  );

  assign ctx_rd_en = advance && issue;

  // regular pixels
  wire loop_wr_en;
  wire ra_load;
  wire [PX_W-1:0] ra_value;
  wire [MOD_W-1:0] ra_res;
  wire [PX_W-1:0] run_value;
  wire [PX_W-1:0] run_gm;
  wire [MOD_W-1:0] run_gm_res;
  wire [NB_WORD_W-1:0] first_f;
  wire [NB_WORD_W-1:0] first_h;
  wire [NB_WORD_W-1:0] first_bg;
  wire [RES_WORD_W-1:0] first_hres;
  wire [MOD_W-1:0] run_res;
  wire recon_valid;
  wire [PX_W-1:0] recon_value;
  wire loop_sym_valid;
  wire [SYM_W-1:0] loop_sym;

  fb_ctx_loop #(
      .MAX_BITS(MAX_BITS),
      .XFORM(XFORM)
  ) u_loop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .near_i(line_near),
      .maxval_i(line_maxval),
      .maxval_res_i(line_maxval_res),
      .range_scaled_i(line_range_scaled),
      .half_scaled_i(line_half_scaled),
      .range_i(line_range),
      .inverse_i(line_inverse),
      .t1_i(line_t1),
      .t2_i(line_t2),
      .t3_i(line_t3),
      .issue_i(issue),
      .issue_ix_i(ix),
      .issue_rb_i(rb),
      .issue_rc_i(rc),
      .issue_delta_i(delta),
      .issue_rbx_i(rbx),
      .issue_gm_i(gm),
      .issue_ix_res_i(ix_res),
      .issue_rb_res_i(rb_res),
      .issue_rc_res_i(rc_res),
      .issue_delta_res_i(delta_res),
      .issue_rbx_res_i(rbx_res),
      .issue_gm_res_i(gm_res),
      .issue_e_word_i(issue_e_word),
      .issue_g_word_i(issue_g_word),
      .issue_b_word_i(issue_b_word),
      .issue_g_res_word_i(issue_g_res_word),
      .issue_x_i(x_now),
      .issue_first_i(x_now == {PX_X_W{1'b0}}),
      .issue_zero_i(zero12),
      .issue_negative_i(negative12),
      .issue_row_i(ctx_rd_row),
      .flush_i(run_slow),
      .keep_i(run_slow && run_keep),
      .fast_i(run_fast),
      .row_ctx_i(ctx_row),
      .wr_en_o(loop_wr_en),
      .wr_bank_o(ctx_wr_bank),
      .wr_row_o(ctx_wr_row),
      .wr_ctx_o(ctx_wr_ctx),
      .ra_load_i(ra_load),
      .ra_value_i(ra_value),
      .ra_res_i(ra_res),
      .verdict_o(verdict),
      .verdict_run_o(verdict_run),
      .verdict_differs_o(verdict_differs),
      .run_value_o(run_value),
      .run_gm_o(run_gm),
      .run_gm_res_o(run_gm_res),
      .first_f_o(first_f),
      .first_h_o(first_h),
      .first_bg_o(first_bg),
      .first_hres_o(first_hres),
      .run_res_o(run_res),
      .recon_valid_o(recon_valid),
      .recon_x_o(recon_x),
      .recon_value_o(recon_value),
      .sym_valid_o(loop_sym_valid),
      .sym_o(loop_sym),
      .zero_pending_o(zero_pending),
      .old_word_pending_o(old_word_pending),
      .word_i(walk_word),
      .busy_o(loop_busy)
  );

  assign ctx_wr_en = loop_wr_en;

  // runs and run interruption
  wire fill_valid;
  wire [STEP_W-1:0] fill_count;
  wire [WORD_W-1:0] fill_value;
  wire ri_recon_valid;
  wire [PX_W-1:0] ri_recon_value;
  wire run_sym_valid;
  wire [SYM_W-1:0] run_sym;
  reg [PX_X_W-1:0] ri_x_q;

  fb_run #(
      .MAX_BITS(MAX_BITS),
      .XFORM(XFORM)
  ) u_run (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .start_i(run_taken),
      .start_fast_i(run_fast),
      .start_value_i(run_value),
      .start_res_i(run_res),
      .start_gm_i(run_gm),
      .start_gm_res_i(run_gm_res),
      .first_f_i(first_f),
      .first_h_i(first_h),
      .first_bg_i(first_bg),
      .first_hres_i(first_hres),
      .start_pos_i(recon_x[POS_W-1:0]),
      .start_last_i(run_last),
      .near_i(line_near),
      .maxval_i(line_maxval),
      .maxval_res_i(line_maxval_res),
      .range_scaled_i(line_range_scaled[SCALED_W-2:0]),
      .half_scaled_i(line_half_scaled[SCALED_W-2:0]),
      .range_i(line_range),
      .inverse_i(line_inverse),
      .word_valid_i(run_word_valid),
      .word_src_i(run_src),
      .word_above_i(run_above),
      .word_src_res_i(run_src_res),
      .word_above_res_i(run_above_res),
      .word_g_i(run_g),
      .word_g_res_i(run_g_res),
      .word_e_i(run_e),
      .word_last_i(word_is_last),
      .pos_i(pos),
      .run_index_i(run_index),
      .run_index_wr_en_o(run_index_wr_en),
      .run_index_o(run_index_wr),
      .ri_a_i(ri_a),
      .ri_n_i(ri_n),
      .ri_nn_i(ri_nn),
      .ri_wr_en_o(ri_wr_en),
      .ri_wr_type_o(ri_wr_type),
      .ri_wr_a_o(ri_wr_a),
      .ri_wr_n_o(ri_wr_n),
      .ri_wr_nn_o(ri_wr_nn),
      .scan_o(run_scan),
      .matched_o(run_matched),
      .stopped_o(run_stopped),
      .step_o(run_step),
      .fill_count_o(fill_count),
      .fill_valid_o(fill_valid),
      .fill_value_o(fill_value),
      .ri_recon_valid_o(ri_recon_valid),
      .ri_recon_value_o(ri_recon_value),
      .ra_load_o(ra_load),
      .ra_value_o(ra_value),
      .ra_res_o(ra_res),
      .resume_o(run_resume),
      .eol_o(run_eol),
      .sym_valid_o(run_sym_valid),
      .sym_o(run_sym),
      .busy_o(run_busy)
  );

  // run pixels start at the pointer while scanning, at the loop's pixel in a run's first step,
  // and the interruption pixel follows them
  wire [PX_X_W-1:0] fill_x;

  assign fill_x = run_scan ? x_now : recon_x;

  always @(posedge clk_i) begin
    if (advance && (verdict || run_scan)) begin
      ri_x_q <= fill_x + {{(PX_X_W - STEP_W) {1'b0}}, run_matched};
    end
  end

  // symbol register
  wire [SYM_W-1:0] eol_sym;
  wire sym_source_valid;
  wire [SYM_W-1:0] sym_source;

  assign eol_sym = {{(SYM_W - SYM_TYPE_W) {1'b0}}, SYM_EOL} << SYM_TYPE_LSB;

  assign sym_source_valid = head_symbol || eol_symbol || loop_sym_valid || run_sym_valid;
  assign sym_source = head_symbol ? line_sym : (eol_symbol ? eol_sym :
      (loop_sym_valid ? loop_sym : run_sym));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
    end else if (advance) begin
      sym_valid_q <= sym_source_valid;
    end else if (genc_sym_ready_i) begin
      sym_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (advance && sym_source_valid) begin
      sym_q <= sym_source;
    end
  end

  assign ctx_sym_valid_o = sym_valid_q;
  assign ctx_sym_o = sym_q;

  // reconstructed pixels to the packer and the line buffer
  wire px_source_valid;
  wire [PX_X_W-1:0] px_source_x;
  wire [PX_COUNT_W-1:0] px_source_count;
  wire [PX_W-1:0] px_source_value;
  wire [WORD_W-1:0] px_source_word;
  wire [WORD_W-1:0] px_source_packed;
  wire [PX_PER_WORD-1:0] px_source_mask;

  assign px_source_valid = recon_valid || fill_valid || ri_recon_valid;
  assign px_source_x = recon_valid ? recon_x : (fill_valid ? fill_x : ri_x_q);
  assign px_source_count = fill_valid ? fill_count : {{(PX_COUNT_W - 1) {1'b0}}, 1'b1};
  assign px_source_value = recon_valid ? recon_value : ri_recon_value;
  // run samples differ from pixel to pixel with the transform: the line buffer takes them at their
  // places in the word, the packer from its first lane on
  assign px_source_word = fill_valid ? fill_value : {PX_PER_WORD{px_source_value}};
  assign px_source_packed = px_source_word >> (px_source_x[POS_W-1:0] * PX_W);
  assign px_source_mask = ~({PX_PER_WORD{1'b1}} << px_source_count) << px_source_x[POS_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      px_valid_q <= 1'b0;
      lb_wr_en_o <= 1'b0;
    end else begin
      if (advance) begin
        px_valid_q <= px_source_valid;
      end else if (pack_px_ready_i) begin
        px_valid_q <= 1'b0;
      end
      lb_wr_en_o <= advance && px_source_valid;
    end
  end

  always @(posedge clk_i) begin
    if (advance && px_source_valid) begin
      px_count_q <= px_source_count;
      px_data_q <= px_source_packed;
      lb_wr_word_o <= px_source_x[PX_X_W-1:POS_W];
      lb_wr_mask_o <= px_source_mask;
      lb_wr_data_o <= px_source_word;
    end
  end

  assign ctx_px_valid_o = px_valid_q;
  assign ctx_px_count_o = px_count_q;
  assign ctx_px_data_o = px_data_q;
  assign ctx_busy_o = seq_busy || sym_valid_q || px_valid_q;

  // component 0's rows serve the transform
  /* verilator lint_off UNUSEDSIGNAL */
  wire xform_unused;
  assign xform_unused = line_xform;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
