module fb_dlane #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    // the stripe index names the instance; every lane has the same logic
    // verilator lint_off UNUSEDPARAM
    parameter integer LANE = 0,
    // verilator lint_on UNUSEDPARAM
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    rxp_pkt_valid_i,
    rxp_pkt_desc_i,
    dln_pkt_release_o,
    dln_rd_en_o,
    dln_rd_addr_o,
    rxp_rd_data_i,
    lb_line_valid_i,
    lb_line_start_o,
    lb_line_words_o,
    lb_line_comp_o,
    lb_line_xform_o,
    lb_word_valid_i,
    lb_word_ready_o,
    lb_word_above_i,
    lb_word_base_above_i,
    lb_word_base_i,
    lb_word_last_i,
    lb_wr_en_o,
    lb_wr_word_o,
    lb_wr_mask_o,
    lb_wr_data_o,
    lb_line_done_o,
    lb_line_abort_o,
    lb_done_desc_o,
    dec_en_i,
    rx_quiet_i,
    owe_o,
    owe_extend_o,
    owe_zero_o,
    owe_first_o,
    owe_first_comp_o,
    owe_first_pos_o,
    owe_count_o,
    owe_tag_o,
    owe_width_o,
    owe_height_o,
    owe_mode_o,
    owe_cancel_o,
    owe_room_i,
    leave_o,
    leave_tag_o,
    start_o,
    start_tag_o,
    stop_o,
    retire_i,
    retire_tag_i,
    tag_hold_o,
    evt_lost_o,
    dlane_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_pkt.vh"
  `include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2 + XF;
  localparam integer NB_W = MAX_BITS + XF;
  localparam integer EFF_W = MAX_BITS + 1 + XF;
  localparam integer WIDE_W = MAX_BITS + 2 + 2 * XF;
  localparam integer ZEROS_W = 7;
  localparam integer TAIL_W = 16;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer POS_SUM_W = 8;
  localparam integer X_W = PX_X_W + 1;
  localparam integer TARGET_W = 17;
  localparam integer BIAS_W = MAX_BITS + 4;
  localparam integer POS_W = 7;


  input wire clk_i;
  input wire rst_ni;

  input wire rxp_pkt_valid_i;
  input wire [PKT_DESC_W-1:0] rxp_pkt_desc_i;
  output wire dln_pkt_release_o;
  output wire dln_rd_en_o;
  output wire [PKT_BEAT_ADDR_W-1:0] dln_rd_addr_o;
  input wire [BEAT_W-1:0] rxp_rd_data_i;

  input wire lb_line_valid_i;
  output wire lb_line_start_o;
  output wire [WORD_ADDR_W:0] lb_line_words_o;
  output wire [COMP_W-1:0] lb_line_comp_o;
  output wire lb_line_xform_o;
  input wire lb_word_valid_i;
  output wire lb_word_ready_o;
  input wire [WORD_W-1:0] lb_word_above_i;
  // component 0's row above and current row, read under the transform
  input wire [WORD_W-1:0] lb_word_base_above_i;
  input wire [WORD_W-1:0] lb_word_base_i;
  input wire lb_word_last_i;
  output wire lb_wr_en_o;
  output wire [WORD_ADDR_W-1:0] lb_wr_word_o;
  output wire [PX_PER_WORD-1:0] lb_wr_mask_o;
  output wire [WORD_W-1:0] lb_wr_data_o;
  output wire lb_line_done_o;
  output wire lb_line_abort_o;
  output wire [DLINE_W-1:0] lb_done_desc_o;

  // stop and concealment
  input wire dec_en_i;
  input wire rx_quiet_i;
  output wire owe_o;
  output wire owe_extend_o;
  output wire [COMPONENTS-1:0] owe_zero_o;
  output wire [LINE_W-1:0] owe_first_o;
  output wire [COMP_W-1:0] owe_first_comp_o;
  output wire [OWE_COUNT_W-1:0] owe_first_pos_o;
  output wire [OWE_COUNT_W-1:0] owe_count_o;
  output wire [DEC_TAG_W-1:0] owe_tag_o;
  output wire [WIDTH_W-1:0] owe_width_o;
  output wire [HEIGHT_W-1:0] owe_height_o;
  output wire [MODE_W-1:0] owe_mode_o;
  output wire owe_cancel_o;
  input wire owe_room_i;
  output wire leave_o;
  output wire [DEC_TAG_W-1:0] leave_tag_o;
  output wire start_o;
  output wire [DEC_TAG_W-1:0] start_tag_o;
  output wire stop_o;
  input wire retire_i;
  input wire [DEC_TAG_W-1:0] retire_tag_i;
  output wire [DEC_COPIES-1:0] tag_hold_o;

  output wire evt_lost_o;
  output wire dlane_busy_o;

  // line state, seen by every stage
  wire line_idle;
  wire decoding;
  wire running;
  wire line_done;
  wire pipe_enable;
  wire ri_code;
  wire ri_fire;

  // line sequencer: packets, frames, lost lines and their concealment
  wire [PKT_DESC_W-1:0] desc;
  wire load;
  wire line_go;
  wire line_end;
  wire line_close;
  wire malformed;
  wire seq_busy;

  fb_dlane_seq #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rxp_pkt_valid_i(rxp_pkt_valid_i),
      .rxp_pkt_desc_i(rxp_pkt_desc_i),
      .dln_pkt_release_o(dln_pkt_release_o),
      .dec_en_i(dec_en_i),
      .rx_quiet_i(rx_quiet_i),
      .desc_o(desc),
      .load_o(load),
      .line_go_o(line_go),
      .line_end_i(line_end),
      .line_malformed_i(malformed),
      .line_close_o(line_close),
      .lb_line_done_o(lb_line_done_o),
      .lb_line_abort_o(lb_line_abort_o),
      .lb_done_desc_o(lb_done_desc_o),
      .owe_o(owe_o),
      .owe_extend_o(owe_extend_o),
      .owe_zero_o(owe_zero_o),
      .owe_first_o(owe_first_o),
      .owe_first_comp_o(owe_first_comp_o),
      .owe_first_pos_o(owe_first_pos_o),
      .owe_count_o(owe_count_o),
      .owe_tag_o(owe_tag_o),
      .owe_width_o(owe_width_o),
      .owe_height_o(owe_height_o),
      .owe_mode_o(owe_mode_o),
      .owe_cancel_o(owe_cancel_o),
      .owe_room_i(owe_room_i),
      .leave_o(leave_o),
      .leave_tag_o(leave_tag_o),
      .start_o(start_o),
      .start_tag_o(start_tag_o),
      .stop_o(stop_o),
      .retire_i(retire_i),
      .retire_tag_i(retire_tag_i),
      .tag_hold_o(tag_hold_o),
      .evt_lost_o(evt_lost_o),
      .seq_busy_o(seq_busy)
  );

  // line constants, taken with the packet
  wire line_raw_q;
  wire line_band_q;
  wire line_reset_q;
  wire [PKT_LEN_W-1:0] line_length_q;
  wire [BITS_W-1:0] bits_q;
  wire [NEAR_W-1:0] near_q;
  wire [THRESH_W-1:0] t1_q;
  wire [THRESH_W-1:0] t2_q;
  wire [THRESH_W-1:0] t3_q;
  wire [PX_W-1:0] p0_q;
  wire [PX_W-1:0] maxval_q;
  wire [GOLOMB_K_W-1:0] qbpp_q;
  wire [ZEROS_W-1:0] limit_q;
  wire [SCALED_W-1:0] range_scaled_q;
  wire [ZEROS_W-1:0] escape_shift_q;
  wire [ZEROS_W-1:0] escape_zeros_q;
  wire [CTX_A_W-1:0] line_init_a_q;
  wire [X_W-1:0] sw_q;
  wire [WORD_ADDR_W:0] words_q;
  wire raw_pending;

  wire [COMP_W-1:0] line_comp_q;
  wire line_color_q;
  wire line_xform_q;
  wire line_xform_frame_q;
  wire [PX_W-1:0] line_c0_q;

  fb_dlane_line #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_line (
      .clk_i(clk_i),
      .load_i(load),
      .desc_i(desc),
      .raw_pending_i(raw_pending),
      .raw_o(line_raw_q),
      .band_o(line_band_q),
      .reset_o(line_reset_q),
      .length_o(line_length_q),
      .bits_o(bits_q),
      .near_o(near_q),
      .t1_o(t1_q),
      .t2_o(t2_q),
      .t3_o(t3_q),
      .p0_o(p0_q),
      .maxval_o(maxval_q),
      .range_scaled_o(range_scaled_q),
      .qbpp_o(qbpp_q),
      .limit_o(limit_q),
      .escape_shift_o(escape_shift_q),
      .escape_zeros_o(escape_zeros_q),
      .init_a_o(line_init_a_q),
      .sw_o(sw_q),
      .words_o(words_q),
      .comp_o(line_comp_q),
      .color_o(line_color_q),
      .xform_o(line_xform_q),
      .xform_frame_o(line_xform_frame_q),
      .c0_o(line_c0_q)
  );

  // line start
  wire line_start;
  wire ctx_clear;

  assign lb_line_start_o = line_start;
  assign lb_line_words_o = words_q;
  assign lb_line_comp_o = line_comp_q;
  // the line buffer keeps component 0's rows apart for every line of a transformed frame
  assign lb_line_xform_o = line_xform_frame_q;

  // bit fetch
  wire fetch_ready;
  wire [BEAT_W-1:0] window;
  wire [ZEROS_W-1:0] zeros;
  wire escape;
  wire escape_base;
  wire [TAIL_W-1:0] tail;
  wire exhausted;
  wire overrun;
  wire consume;
  wire [POS_SUM_W-1:0] consume_bits;
  wire [POS_SUM_W-1:0] move_bits;
  wire fetch_active;
  wire run_pair;
  wire run_two;
  wire [POS_W-1:0] fetch_pos;
  wire [POS_SUM_W-1:0] fetch_field;
  wire regular_done;
  wire [POS_SUM_W-1:0] loop_next_pos;
  wire [POS_SUM_W-1:0] loop_next_base;
  wire [16:0] loop_next_step;

  // run symbols move the window by one of two short steps, from the code's first bits and the
  // registered J
  wire [4:0] pair_one;
  wire [4:0] pair_two;
  wire [RUN_J_W-1:0] run_j_now;
  wire [RUN_J_W-1:0] run_j_after;

  assign pair_one = window[BEAT_W-1] ? 5'd1 : ({1'b0, run_j_now} + 5'd1);
  assign pair_two = window[BEAT_W-2] ? 5'd2 : ({1'b0, run_j_after} + 5'd2);

  fb_dlane_fetch #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS)
  ) u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(line_start),
      .length_i(line_length_q),
      .active_i(fetch_active),
      .dln_rd_en_o(dln_rd_en_o),
      .dln_rd_addr_o(dln_rd_addr_o),
      .rxp_rd_data_i(rxp_rd_data_i),
      .ready_o(fetch_ready),
      .window_o(window),
      .zeros_o(zeros),
      .escape_o(escape),
      .escape_base_o(escape_base),
      .tail_o(tail),
      .exhausted_o(exhausted),
      .overrun_o(overrun),
      .pos_o(fetch_pos),
      .field_o(fetch_field),
      .consume_i(consume),
      .consume_bits_i(consume_bits),
      .move_bits_i(move_bits),
      .pair_i(run_pair),
      .pair_one_i(pair_one),
      .pair_two_i(pair_two),
      .pair_second_i(run_two),
      .jump_i(regular_done),
      .jump_pos_i(loop_next_pos),
      .jump_base_i(loop_next_base),
      .jump_step_i(loop_next_step),
      .escape_zeros_i(escape_zeros_q)
  );

  // row above and the neighbourhood stage at next_x_q
  wire [X_W-1:0] x_q;
  wire [X_W-1:0] next_x_q;
  wire [PX_W-1:0] ra_q;
  wire [X_W-1:0] low_x;
  wire word_drop;
  wire [WORD_ADDR_W:0] base_q;
  wire slot_shift;
  wire words_taken;
  wire [NB_W-1:0] n_rb;
  wire [NB_W-1:0] n_rc;
  wire [NB_W-1:0] n_rd;
  wire [PX_W-1:0] n_gp;
  wire [PX_W-1:0] n_g;
  wire [PX_W-1:0] n_ra0;
  wire [PX_W-1:0] ri_g_now;
  wire [WORD_W-1:0] fill_base;
  wire [NB_W-1:0] run_diff;
  wire [EFF_W-1:0] d_rb_eff;
  wire [WIDE_W-1:0] d_rb_own;
  wire [WIDE_W-1:0] d_step;
  wire [PX_W-1:0] d_gp;
  wire [PX_W-1:0] d_g;
  wire n_words_ok;
  wire [3:0] n_q1;
  wire [3:0] n_q2;
  wire [8*CMP_W-1:0] n_threshold;
  wire n_fire;
  wire [NB_W-1:0] ri_rb_now;
  wire ri_word_ok;
  wire [TARGET_W-1:0] target_q;

  assign low_x = running ? x_q :
      ((next_x_q >= 2) ? next_x_q - {{(X_W - 2) {1'b0}}, 2'd2} : {X_W{1'b0}});
  assign word_drop = line_raw_q || line_done;

  fb_dlane_above #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_above (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(line_start),
      .band_i(line_band_q),
      .p0_i(p0_q),
      .xform_i(line_xform_q),
      .c0_i(line_c0_q),
      .words_i(words_q),
      .sw_i(sw_q),
      .drop_i(word_drop),
      .active_i(fetch_active || line_done),
      .lb_word_valid_i(lb_word_valid_i),
      .lb_word_ready_o(lb_word_ready_o),
      .lb_word_above_i(lb_word_above_i),
      .lb_word_base_above_i(lb_word_base_above_i),
      .lb_word_base_i(lb_word_base_i),
      .low_x_i(low_x),
      .next_x_i(next_x_q),
      .target_x_i(target_q[X_W-1:0]),
      .base_o(base_q),
      .shift_o(slot_shift),
      .taken_all_o(words_taken),
      .n_rb_o(n_rb),
      .n_rc_o(n_rc),
      .n_rd_o(n_rd),
      .n_gp_o(n_gp),
      .n_g_o(n_g),
      .n_ra0_o(n_ra0),
      .n_words_ok_o(n_words_ok),
      .ri_rb_o(ri_rb_now),
      .ri_g_o(ri_g_now),
      .fill_x_i(x_q),
      .fill_base_o(fill_base),
      .ri_word_ok_o(ri_word_ok)
  );

  fb_dlane_nbr #(
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_nbr (
      .clk_i(clk_i),
      .rb_i(n_rb),
      .rc_i(n_rc),
      .rd_i(n_rd),
      .t1_i(t1_q),
      .t2_i(t2_q),
      .t3_i(t3_q),
      .near_i(near_q),
      .q1_o(n_q1),
      .q2_o(n_q2),
      .bounds_o(n_threshold)
  );

  // row read stage and decode stage
  wire d_fire;
  wire r_move;
  wire [CTX_ROW_W-1:0] r_row;
  wire [CTX_ROW_W-1:0] d_row_q;
  wire [NB_W-1:0] d_rb_q;
  wire loop_run;
  wire [PX_W-1:0] loop_rx;
  wire loop_error;
  wire [CTX_BANK_W-1:0] loop_bank;
  wire [CTX_W-1:0] loop_ctx;
  wire [ERR_W-1:0] loop_err;
  wire [SCALED_W-1:0] loop_scaled;
  wire [CTX_BANKS*CTX_W-1:0] cand;

  // context store with the update of the last pixel forwarded
  wire [CTX_BANKS*17-1:0] view_k;
  wire [CTX_BANKS*CTX_C_W-1:0] view_c;
  wire [CTX_BANKS-1:0] view_invert;
  wire [CTX_BANKS-1:0] forward_hit;
  wire [CTX_W-1:0] forward_ctx;
  wire [16:0] forward_slot;
  wire forward_invert;
  wire [ERR_W-1:0] loop_magnitude;
  wire [GOLOMB_K_W-1:0] loop_k_next;
  wire [5:0] loop_below;
  wire [BIAS_W-1:0] loop_bias_sum;
  wire [2*CTX_A_W-1:0] ri_a;
  wire [2*CTX_N_W-1:0] ri_n;
  wire [2*CTX_N_W-1:0] ri_nn;
  wire ri_write;
  wire ri_write_type;
  wire [CTX_A_W-1:0] ri_write_a;
  wire [CTX_N_W-1:0] ri_write_n;
  wire [CTX_N_W-1:0] ri_write_nn;
  wire [RUN_INDEX_W-1:0] run_index;
  reg run_index_write;
  reg [RUN_INDEX_W-1:0] run_index_next;

  // each component keeps its own run index: the store's index follows the current component, is
  // saved on every write and is loaded with the next component's at the start of a coded color
  // line; a line that begins with a reset or is raw leaves the store alone, so that the store is
  // written only by lines that decode
  reg [RUN_INDEX_W-1:0] comp_index_q[0:COMPONENTS-1];
  wire index_load;
  wire index_write;
  wire [RUN_INDEX_W-1:0] index_value;
  integer c;

  assign index_load = (COLOR != 0) && line_start && line_color_q && !line_raw_q && !line_reset_q;
  assign index_write = run_index_write || index_load;
  assign index_value = !index_load ? run_index_next :
      (line_comp_q == 2'd2) ? comp_index_q[2] : ((line_comp_q == 2'd1) ? comp_index_q[1] : comp_index_q[0]);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (c = 0; c < COMPONENTS; c = c + 1) begin
        comp_index_q[c] <= {RUN_INDEX_W{1'b0}};
      end
    end else if (ctx_clear) begin
      for (c = 0; c < COMPONENTS; c = c + 1) begin
        comp_index_q[c] <= {RUN_INDEX_W{1'b0}};
      end
    end else if (run_index_write) begin
      comp_index_q[line_comp_q] <= run_index_next;
    end
  end

  fb_dlane_fwd #(
      .MAX_BITS(MAX_BITS)
  ) u_fwd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(ctx_clear),
      .bits_i(bits_q),
      .near_i(near_q),
      .init_a_i(line_init_a_q),
      .rd_en_i(r_move),
      .rd_row_i(r_row),
      .view_o(cand),
      .view_k_o(view_k),
      .view_c_o(view_c),
      .view_invert_o(view_invert),
      .d_row_i(d_row_q),
      .upd_en_i(regular_done),
      .upd_bank_i(loop_bank),
      .upd_ctx_i(loop_ctx),
      .upd_err_i(loop_err),
      .upd_scaled_i(loop_scaled),
      .upd_magnitude_i(loop_magnitude),
      .upd_k_i(loop_k_next),
      .upd_below_i(loop_below),
      .upd_sum_i(loop_bias_sum),
      .forward_hit_o(forward_hit),
      .forward_ctx_o(forward_ctx),
      .forward_slot_o(forward_slot),
      .forward_invert_o(forward_invert),
      .ri_a_o(ri_a),
      .ri_n_o(ri_n),
      .ri_nn_o(ri_nn),
      .ri_wr_en_i(ri_write),
      .ri_wr_type_i(ri_write_type),
      .ri_wr_a_i(ri_write_a),
      .ri_wr_n_i(ri_write_n),
      .ri_wr_nn_i(ri_write_nn),
      .run_index_o(run_index),
      .run_j_o(run_j_now),
      .run_j_after_o(run_j_after),
      .run_index_wr_en_i(index_write),
      .run_index_i(index_value)
  );

  fb_dlane_loop #(
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_loop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(line_start || line_done),
      .pipe_i(pipe_enable),
      .room_i((next_x_q < sw_q) && n_words_ok),
      .decode_i(decoding),
      .fetch_ready_i(fetch_ready),
      .n_rb_i(n_rb),
      .n_rc_i(n_rc),
      .n_gp_i(n_gp),
      .n_g_i(n_g),
      .n_threshold_i(n_threshold),
      .n_q1_i(n_q1),
      .n_q2_i(n_q2),
      .ra_i(ra_q),
      .view_i(cand),
      .view_k_i(view_k),
      .view_c_i(view_c),
      .view_invert_i(view_invert),
      .forward_hit_i(forward_hit),
      .forward_ctx_i(forward_ctx),
      .forward_slot_i(forward_slot),
      .forward_c_i(forward_ctx[CTX_C_LSB+:CTX_C_W]),
      .forward_invert_i(forward_invert),
      .window_i(window[BEAT_W-1-:64]),
      .zeros_i(zeros),
      .escape_i(escape),
      .escape_base_i(escape_base),
      .tail_i(tail),
      .pos_i(fetch_pos),
      .field_i(fetch_field),
      .near_i(near_q),
      .maxval_i(maxval_q),
      .range_scaled_i(range_scaled_q),
      .qbpp_i(qbpp_q),
      .limit_i(limit_q),
      .escape_zeros_i(escape_zeros_q),
      .escape_shift_i(escape_shift_q),
      .n_fire_o(n_fire),
      .d_fire_o(d_fire),
      .done_o(regular_done),
      .r_move_o(r_move),
      .r_row_o(r_row),
      .d_row_o(d_row_q),
      .d_rb_o(d_rb_q),
      .d_rb_eff_o(d_rb_eff),
      .d_rb_own_o(d_rb_own),
      .d_step_o(d_step),
      .d_gp_o(d_gp),
      .d_g_o(d_g),
      .run_o(loop_run),
      .rx_o(loop_rx),
      .next_pos_o(loop_next_pos),
      .next_base_o(loop_next_base),
      .next_step_o(loop_next_step),
      .error_o(loop_error),
      .bank_o(loop_bank),
      .ctx_o(loop_ctx),
      .err_o(loop_err),
      .scaled_o(loop_scaled),
      .magnitude_o(loop_magnitude),
      .k_next_o(loop_k_next),
      .bias_below_o(loop_below),
      .bias_sum_o(loop_bias_sum)
  );

  // run mode
  wire [RUN_J_W-1:0] run_j;
  wire run_bit_fire;
  wire [POS_SUM_W-1:0] run_bits;
  wire run_overflow;
  wire run_bits_done_q;
  wire run_settle;
  wire run_end_of_line_q;
  wire fill_fire;
  wire [X_W-1:0] chunk_end;
  wire [PX_PER_WORD-1:0] fill_mask;
  wire run_line_end;
  wire run_index_busy_q;

  fb_dlane_run u_run (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enter_i(d_fire && loop_run),
      .active_i(running),
      .x_i(x_q),
      .sw_i(sw_q),
      .base_i(base_q),
      .shift_i(slot_shift),
      .xform_i(line_xform_q),
      .code_i(window[BEAT_W-1-:32]),
      .ready_i(fetch_ready),
      .exhausted_i(exhausted),
      .run_index_i(run_index),
      .interrupt_i(ri_fire),
      .run_j_o(run_j),
      .consume_o(run_bit_fire),
      .consume_bits_o(run_bits),
      .overflow_o(run_overflow),
      .target_o(target_q),
      .bits_done_o(run_bits_done_q),
      .settle_o(run_settle),
      .end_of_line_o(run_end_of_line_q),
      .fill_o(fill_fire),
      .chunk_end_o(chunk_end),
      .fill_mask_o(fill_mask),
      .line_end_o(run_line_end),
      .index_busy_o(run_index_busy_q),
      .two_o(run_two),
      .run_index_wr_o(run_index_write),
      .run_index_o(run_index_next)
  );

  // run interruption
  wire [PX_W-1:0] ri_rx;
  wire [ZEROS_W-1:0] ri_length;
  wire ri_error;
  wire ri_setup;

  assign ri_write = ri_fire;

  fb_dlane_rint #(
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_rint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enter_i(d_fire && loop_run),
      .running_i(running),
      .code_i(ri_code),
      .ra_i(ra_q),
      .d_rb_i(d_rb_q),
      .d_rb_eff_i(d_rb_eff),
      .d_rb_own_i(d_rb_own),
      .d_step_i(d_step),
      .d_gp_i(d_gp),
      .d_g_i(d_g),
      .rb_now_i(ri_rb_now),
      .g_now_i(ri_g_now),
      .word_ok_i(ri_word_ok),
      .x_i(x_q),
      .target_i(target_q),
      .fill_i(fill_fire),
      .chunk_end_i(chunk_end),
      .settle_i(run_settle),
      .bits_done_i(run_bits_done_q),
      .end_of_line_i(run_end_of_line_q),
      .near_i(near_q),
      .run_j_i(run_j),
      .limit_i(limit_q),
      .qbpp_i(qbpp_q),
      .maxval_i(maxval_q),
      .range_scaled_i(range_scaled_q),
      .ri_a_i(ri_a),
      .ri_n_i(ri_n),
      .ri_nn_i(ri_nn),
      .window_i(window[BEAT_W-1-:64]),
      .zeros_i(zeros),
      .setup_o(ri_setup),
      .run_diff_o(run_diff),
      .rx_o(ri_rx),
      .length_o(ri_length),
      .error_o(ri_error),
      .ri_type_o(ri_write_type),
      .ri_a_o(ri_write_a),
      .ri_n_o(ri_write_n),
      .ri_nn_o(ri_write_nn)
  );

  // line state machine, Ra and the line buffer writes
  fb_dlane_ctl #(
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_ctl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .xform_i(line_xform_q),
      .maxval_i(maxval_q),
      .run_diff_i(run_diff),
      .fill_base_i(fill_base),
      .line_go_i(line_go),
      .line_valid_i(lb_line_valid_i),
      .raw_i(line_raw_q),
      .reset_i(line_reset_q),
      .sw_i(sw_q),
      .bits_i(bits_q),
      .line_close_i(line_close),
      .fetch_ready_i(fetch_ready),
      .exhausted_i(exhausted),
      .window_i(window),
      .words_taken_i(words_taken),
      .n_fire_i(n_fire),
      .n_ra0_i(n_ra0),
      .d_fire_i(d_fire),
      .loop_run_i(loop_run),
      .loop_error_i(loop_error),
      .loop_done_i(regular_done),
      .loop_rx_i(loop_rx),
      .run_overflow_i(run_overflow),
      .run_consume_i(run_bit_fire),
      .run_bits_i(run_bits),
      .fill_i(fill_fire),
      .fill_mask_i(fill_mask),
      .chunk_end_i(chunk_end),
      .run_line_end_i(run_line_end),
      .run_index_busy_i(run_index_busy_q),
      .target_x_i(target_q[X_W-1:0]),
      .ri_setup_i(ri_setup),
      .ri_error_i(ri_error),
      .ri_length_i(ri_length),
      .ri_rx_i(ri_rx),
      .line_start_o(line_start),
      .ctx_clear_o(ctx_clear),
      .idle_o(line_idle),
      .decode_o(decoding),
      .running_o(running),
      .done_o(line_done),
      .run_pair_o(run_pair),
      .fetch_active_o(fetch_active),
      .pipe_o(pipe_enable),
      .ri_code_o(ri_code),
      .ri_fire_o(ri_fire),
      .raw_pending_o(raw_pending),
      .malformed_o(malformed),
      .line_end_o(line_end),
      .x_o(x_q),
      .next_x_o(next_x_q),
      .ra_o(ra_q),
      .consume_o(consume),
      .consume_bits_o(consume_bits),
      .move_bits_o(move_bits),
      .lb_wr_en_o(lb_wr_en_o),
      .lb_wr_word_o(lb_wr_word_o),
      .lb_wr_mask_o(lb_wr_mask_o),
      .lb_wr_data_o(lb_wr_data_o)
  );

  // fields this lane has no use for
  wire unused_fields;
  assign unused_fields = ^{
    lb_word_last_i, overrun, target_q[TARGET_W-1:X_W]
  };
  assign dlane_busy_o = !line_idle || seq_busy;

endmodule
