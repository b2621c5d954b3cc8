module fb_dec_lane #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer LANE = 0,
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
    lb_wb_valid_o,
    lb_wb_desc_o,
    lb_wb_height_o,
    wdma_wb_take_i,
    wdma_rd_req_i,
    wdma_rd_word_i,
    lb_rd_gnt_o,
    lb_rd_valid_o,
    lb_rd_data_o,
    wdma_wb_done_i,
    dec_en_i,
    rx_quiet_i,
    dec_frame_start_i,
    dec_frame_tag_i,
    lane_leave_o,
    lane_leave_tag_o,
    lane_start_o,
    lane_start_tag_o,
    lane_stop_o,
    lane_tag_hold_o,
    evt_lost_o,
    lane_busy_o
);

`include "fb_defs.vh"
`include "fb_widths.vh"
`include "fb_pkt.vh"
`include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer WB_WORD_W = 2 * WORD_W;

  input wire clk_i;
  input wire rst_ni;
  input wire rxp_pkt_valid_i;
  input wire [PKT_DESC_W-1:0] rxp_pkt_desc_i;
  output wire dln_pkt_release_o;
  output wire dln_rd_en_o;
  output wire [PKT_BEAT_ADDR_W-1:0] dln_rd_addr_o;
  input wire [BEAT_W-1:0] rxp_rd_data_i;
  output wire lb_wb_valid_o;
  output wire [DLINE_W-1:0] lb_wb_desc_o;
  output wire [HEIGHT_W-1:0] lb_wb_height_o;
  input wire wdma_wb_take_i;
  input wire wdma_rd_req_i;
  input wire [WB_WORD_ADDR_W-1:0] wdma_rd_word_i;
  output wire lb_rd_gnt_o;
  output wire lb_rd_valid_o;
  output wire [WB_WORD_W-1:0] lb_rd_data_o;
  input wire wdma_wb_done_i;
  input wire dec_en_i;
  input wire rx_quiet_i;
  input wire dec_frame_start_i;
  input wire [DEC_TAG_W-1:0] dec_frame_tag_i;
  output wire lane_leave_o;
  output wire [DEC_TAG_W-1:0] lane_leave_tag_o;
  output wire lane_start_o;
  output wire [DEC_TAG_W-1:0] lane_start_tag_o;
  output wire lane_stop_o;
  output wire [DEC_COPIES-1:0] lane_tag_hold_o;
  output wire evt_lost_o;
  output wire lane_busy_o;

  wire lb_line_valid;
  wire lb_line_start;
  wire [WORD_ADDR_W:0] lb_line_words;
  wire lb_word_valid;
  wire lb_word_ready;
  wire [WORD_W-1:0] lb_word_above;
  wire lb_word_last;
  wire lb_wr_en;
  wire [WORD_ADDR_W-1:0] lb_wr_word;
  wire [PX_PER_WORD-1:0] lb_wr_mask;
  wire [WORD_W-1:0] lb_wr_data;
  wire lb_line_done;
  wire lb_line_abort;
  wire [DLINE_W-1:0] lb_done_desc;
  wire dlane_busy;
  wire owe;
  wire owe_extend;
  wire [COMPONENTS-1:0] owe_zero;
  wire [LINE_W-1:0] owe_first;
  wire [COMP_W-1:0] owe_first_comp;
  wire [OWE_COUNT_W-1:0] owe_first_pos;
  wire [MODE_W-1:0] owe_mode;
  wire [OWE_COUNT_W-1:0] owe_count;
  wire [DEC_TAG_W-1:0] owe_tag;
  wire [DEC_COPIES-1:0] seq_tag_hold;
  wire [WIDTH_W-1:0] owe_width;
  wire [HEIGHT_W-1:0] owe_height;
  wire owe_cancel;
  wire owe_room;
  wire owe_busy;
  wire tail_leave;
  wire cancel_last;
  // the line buffer names slots by component and index in a color build; grayscale uses component
  // 0's group
  localparam integer LB_SLOT_W = DEC_SLOT_W + ((COLOR != 0) ? COMP_W : 0);
  localparam integer LB_SLOTS = 1 << LB_SLOT_W;

  wire [COMP_W-1:0] lb_line_comp;
  wire lb_line_xform;
  wire [WORD_W-1:0] lb_word_cur0;
  wire [WORD_W-1:0] lb_word_above0;
  wire [COMPONENTS*LB_SLOT_W-1:0] above_slots;
  wire [LB_SLOTS-1:0] pin_mask;
  wire cw_valid;
  wire [DLINE_W-1:0] cw_desc;
  wire [HEIGHT_W-1:0] cw_height;
  wire [LB_SLOT_W-1:0] cw_slot;
  wire cw_zero;
  wire cw_take;

  fb_dlane #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .LANE(LANE),
      .COLOR(COLOR)
  ) u_dlane (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rxp_pkt_valid_i(rxp_pkt_valid_i),
      .rxp_pkt_desc_i(rxp_pkt_desc_i),
      .dln_pkt_release_o(dln_pkt_release_o),
      .dln_rd_en_o(dln_rd_en_o),
      .dln_rd_addr_o(dln_rd_addr_o),
      .rxp_rd_data_i(rxp_rd_data_i),
      .lb_line_valid_i(lb_line_valid),
      .lb_line_start_o(lb_line_start),
      .lb_line_words_o(lb_line_words),
      .lb_line_comp_o(lb_line_comp),
      .lb_line_xform_o(lb_line_xform),
      .lb_word_valid_i(lb_word_valid),
      .lb_word_ready_o(lb_word_ready),
      .lb_word_above_i(lb_word_above),
      .lb_word_base_above_i(lb_word_above0),
      .lb_word_base_i(lb_word_cur0),
      .lb_word_last_i(lb_word_last),
      .lb_wr_en_o(lb_wr_en),
      .lb_wr_word_o(lb_wr_word),
      .lb_wr_mask_o(lb_wr_mask),
      .lb_wr_data_o(lb_wr_data),
      .lb_line_done_o(lb_line_done),
      .lb_line_abort_o(lb_line_abort),
      .lb_done_desc_o(lb_done_desc),
      .dec_en_i(dec_en_i),
      .rx_quiet_i(rx_quiet_i),
      .owe_o(owe),
      .owe_extend_o(owe_extend),
      .owe_zero_o(owe_zero),
      .owe_first_o(owe_first),
      .owe_first_comp_o(owe_first_comp),
      .owe_first_pos_o(owe_first_pos),
      .owe_count_o(owe_count),
      .owe_tag_o(owe_tag),
      .owe_width_o(owe_width),
      .owe_height_o(owe_height),
      .owe_mode_o(owe_mode),
      .owe_cancel_o(owe_cancel),
      .owe_room_i(owe_room),
      .leave_o(tail_leave),
      .leave_tag_o(lane_leave_tag_o),
      .start_o(lane_start_o),
      .start_tag_o(lane_start_tag_o),
      .stop_o(lane_stop_o),
      .retire_i(dec_frame_start_i),
      .retire_tag_i(dec_frame_tag_i),
      .tag_hold_o(seq_tag_hold),
      .evt_lost_o(evt_lost_o),
      .dlane_busy_o(dlane_busy)
  );

  fb_dlane_owe #(
      .COLOR (COLOR),
      .SLOT_W(LB_SLOT_W)
  ) u_owe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .owe_i(owe),
      .owe_extend_i(owe_extend),
      .owe_zero_i(owe_zero),
      .owe_first_i(owe_first),
      .owe_first_comp_i(owe_first_comp),
      .owe_first_pos_i(owe_first_pos),
      .owe_count_i(owe_count),
      .owe_tag_i(owe_tag),
      .owe_width_i(owe_width),
      .owe_height_i(owe_height),
      .owe_mode_i(owe_mode),
      .owe_cancel_i(owe_cancel),
      .retire_i(dec_frame_start_i),
      .retire_tag_i(dec_frame_tag_i),
      .owe_room_o(owe_room),
      .cancel_last_o(cancel_last),
      .above_slot_i(above_slots),
      .pin_mask_o(pin_mask),
      .cw_valid_o(cw_valid),
      .cw_desc_o(cw_desc),
      .cw_height_o(cw_height),
      .cw_slot_o(cw_slot),
      .cw_zero_o(cw_zero),
      .cw_take_i(cw_take),
      .owe_busy_o(owe_busy)
  );

  fb_linebuf #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .DECODER(1),
      .COLOR(COLOR)
  ) u_linebuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lb_line_valid_o(lb_line_valid),
      .lb_line_frame_o(),
      .lb_line_num_o(),
      .lb_line_last_o(),
      .lb_line_comp_o(),
      .lb_line_start_i(lb_line_start),
      .lb_line_words_i(lb_line_words),
      .lb_line_comp_i(lb_line_comp),
      .lb_line_xform_i(lb_line_xform),
      .lb_word_valid_o(lb_word_valid),
      .lb_word_ready_i(lb_word_ready),
      .lb_word_src_o(),
      .lb_word_above_o(lb_word_above),
      .lb_word_cur0_o(lb_word_cur0),
      .lb_word_above0_o(lb_word_above0),
      .lb_word_last_o(lb_word_last),
      .lb_wr_en_i(lb_wr_en),
      .lb_wr_word_i(lb_wr_word),
      .lb_wr_mask_i(lb_wr_mask),
      .lb_wr_data_i(lb_wr_data),
      .lb_line_done_i(lb_line_done),
      .lb_line_abort_i(lb_line_abort),
      .lb_done_desc_i(lb_done_desc),
      .lb_done_height_i(rxp_pkt_desc_i[PD_HEIGHT_LSB+:HEIGHT_W]),
      .lb_above_slot_o(above_slots),
      .pin_mask_i(pin_mask),
      .cw_valid_i(cw_valid),
      .cw_desc_i(cw_desc),
      .cw_height_i(cw_height),
      .cw_slot_i(cw_slot),
      .cw_zero_i(cw_zero),
      .cw_take_o(cw_take),
      .lb_src_free_o(),
      .lb_src_slot_o(),
      .lb_src_busy_o(),
      .rdma_alloc_i(1'b0),
      .rdma_alloc_frame_i({FRAME_W{1'b0}}),
      .rdma_alloc_line_i({LINE_W{1'b0}}),
      .rdma_alloc_last_i(1'b0),
      .rdma_alloc_comp_i(2'b00),
      .rdma_alloc_offset_i(5'd0),
      .rdma_alloc_container_i({CONTAINER_W{1'b0}}),
      .rdma_alloc_bits_i({BITS_W{1'b0}}),
      .rdma_wr_en_i(1'b0),
      .rdma_wr_slot_i(1'b0),
      .rdma_wr_row_i(5'd0),
      .rdma_wr_data_i({AXI_DATA_W{1'b0}}),
      .lb_wb_valid_o(lb_wb_valid_o),
      .lb_wb_desc_o(lb_wb_desc_o),
      .lb_wb_height_o(lb_wb_height_o),
      .wdma_wb_take_i(wdma_wb_take_i),
      .wdma_rd_req_i(wdma_rd_req_i),
      .wdma_rd_word_i(wdma_rd_word_i),
      .lb_rd_gnt_o(lb_rd_gnt_o),
      .lb_rd_valid_o(lb_rd_valid_o),
      .lb_rd_data_o(lb_rd_data_o),
      .wdma_wb_done_i(wdma_wb_done_i)
  );

  assign lane_busy_o = dlane_busy || owe_busy;

  // decoded lines wait in the line buffer in frame order, so the one offered first has the oldest tag
  genvar t;
  generate
    for (t = 0; t < DEC_COPIES; t = t + 1) begin : g_hold
      localparam [DEC_TAG_W-1:0] TAG = t;
      assign lane_tag_hold_o[t] = seq_tag_hold[t] ||
          (lb_wb_valid_o && !lb_wb_desc_o[DL_CONCEALED_BIT] && (lb_wb_desc_o[DL_TAG_LSB+:DEC_TAG_W] == TAG));
    end
  endgenerate
  assign lane_leave_o = tail_leave || cancel_last;

endmodule
