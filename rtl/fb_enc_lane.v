module fb_enc_lane #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer LANE = 0,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    lb_src_free_o,
    lb_src_slot_o,
    lb_src_busy_o,
    rdma_alloc_i,
    rdma_alloc_frame_i,
    rdma_alloc_line_i,
    rdma_alloc_last_i,
    rdma_alloc_comp_i,
    rdma_alloc_offset_i,
    rdma_alloc_container_i,
    rdma_alloc_bits_i,
    rdma_wr_en_i,
    rdma_wr_slot_i,
    rdma_wr_row_i,
    rdma_wr_data_i,
    rate_near_req_o,
    rate_near_parity_o,
    rate_near_ack_i,
    rate_near_i,
    pack_line_done_o,
    pack_line_bits_o,
    pack_line_parity_o,
    pack_store_beats_o,
    pack_tx_tvalid_o,
    txm_tx_tready_i,
    pack_tx_tdata_o,
    pack_tx_tlast_o,
    pack_tx_frame_end_o,
    evt_raw_o,
    lane_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  output wire lb_src_free_o;
  output wire lb_src_slot_o;
  output wire lb_src_busy_o;
  input wire rdma_alloc_i;
  input wire [FRAME_W-1:0] rdma_alloc_frame_i;
  input wire [LINE_W-1:0] rdma_alloc_line_i;
  input wire rdma_alloc_last_i;
  input wire [COMP_W-1:0] rdma_alloc_comp_i;
  input wire [BEAT_OFFSET_W-1:0] rdma_alloc_offset_i;
  input wire [CONTAINER_W-1:0] rdma_alloc_container_i;
  input wire [BITS_W-1:0] rdma_alloc_bits_i;
  input wire rdma_wr_en_i;
  input wire rdma_wr_slot_i;
  input wire [SLOT_ROW_W-1:0] rdma_wr_row_i;
  input wire [AXI_DATA_W-1:0] rdma_wr_data_i;
  output wire rate_near_req_o;
  output wire rate_near_parity_o;
  input wire rate_near_ack_i;
  input wire [NEAR_W-1:0] rate_near_i;
  output wire pack_line_done_o;
  output wire [PKT_LEN_W-1:0] pack_line_bits_o;
  output wire pack_line_parity_o;
  output wire [STORE_BEATS_W-1:0] pack_store_beats_o;
  output wire pack_tx_tvalid_o;
  input wire txm_tx_tready_i;
  output wire [BEAT_W-1:0] pack_tx_tdata_o;
  output wire pack_tx_tlast_o;
  output wire pack_tx_frame_end_o;
  output wire evt_raw_o;
  output wire lane_busy_o;

  // line buffer to loop
  wire lb_line_valid;
  wire [FRAME_W-1:0] lb_line_frame;
  wire [LINE_W-1:0] lb_line_num;
  wire lb_line_last;
  wire [COMP_W-1:0] lb_line_comp;
  wire lb_line_start;
  wire lb_line_xform;
  wire [COMP_W-1:0] lb_line_start_comp;
  wire [WORD_ADDR_W:0] lb_line_words;
  wire lb_word_valid;
  wire lb_word_ready;
  wire [WORD_W-1:0] lb_word_src;
  wire [WORD_W-1:0] lb_word_above;
  wire [WORD_W-1:0] lb_word_cur0;
  wire [WORD_W-1:0] lb_word_above0;
  wire lb_word_last;
  wire lb_wr_en;
  wire [WORD_ADDR_W-1:0] lb_wr_word;
  wire [PX_PER_WORD-1:0] lb_wr_mask;
  wire [WORD_W-1:0] lb_wr_data;
  wire lb_line_done;

  // loop to coder and packer
  wire ctx_sym_valid;
  wire genc_sym_ready;
  wire [SYM_W-1:0] ctx_sym;
  wire ctx_px_valid;
  wire pack_px_ready;
  wire [PX_COUNT_W-1:0] ctx_px_count;
  wire [WORD_W-1:0] ctx_px_data;
  wire pack_half_free;
  wire ctx_half_claim;
  wire pack_line_raw;

  // coder to packer
  wire genc_tok_valid;
  wire pack_tok_ready;
  wire [SYM_TYPE_W-1:0] genc_tok_type;
  wire [TOKEN_W-1:0] genc_tok_bits;
  wire [TOKEN_LEN_W-1:0] genc_tok_len;
  wire [SYM_PAYLOAD_W-1:0] genc_tok_line;

  wire ctx_busy;
  wire genc_busy;
  wire pack_busy;

  fb_linebuf #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .DECODER(0),
      .COLOR(COLOR)
  ) u_linebuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lb_line_valid_o(lb_line_valid),
      .lb_line_frame_o(lb_line_frame),
      .lb_line_num_o(lb_line_num),
      .lb_line_last_o(lb_line_last),
      .lb_line_comp_o(lb_line_comp),
      .lb_line_start_i(lb_line_start),
      .lb_line_words_i(lb_line_words),
      .lb_line_comp_i(lb_line_start_comp),
      .lb_line_xform_i(lb_line_xform),
      .lb_word_valid_o(lb_word_valid),
      .lb_word_ready_i(lb_word_ready),
      .lb_word_src_o(lb_word_src),
      .lb_word_above_o(lb_word_above),
      .lb_word_cur0_o(lb_word_cur0),
      .lb_word_above0_o(lb_word_above0),
      .lb_word_last_o(lb_word_last),
      .lb_wr_en_i(lb_wr_en),
      .lb_wr_word_i(lb_wr_word),
      .lb_wr_mask_i(lb_wr_mask),
      .lb_wr_data_i(lb_wr_data),
      .lb_line_done_i(lb_line_done),
      .lb_line_abort_i(1'b0),
      .lb_done_desc_i({`FB_DLINE_W{1'b0}}),
      .lb_done_height_i({HEIGHT_W{1'b0}}),
      .lb_above_slot_o(),
      .pin_mask_i(4'b0000),
      .cw_valid_i(1'b0),
      .cw_desc_i({`FB_DLINE_W{1'b0}}),
      .cw_height_i({HEIGHT_W{1'b0}}),
      .cw_slot_i(2'b00),
      .cw_zero_i(1'b0),
      .cw_take_o(),
      .lb_src_free_o(lb_src_free_o),
      .lb_src_slot_o(lb_src_slot_o),
      .lb_src_busy_o(lb_src_busy_o),
      .rdma_alloc_i(rdma_alloc_i),
      .rdma_alloc_frame_i(rdma_alloc_frame_i),
      .rdma_alloc_line_i(rdma_alloc_line_i),
      .rdma_alloc_last_i(rdma_alloc_last_i),
      .rdma_alloc_comp_i(rdma_alloc_comp_i),
      .rdma_alloc_offset_i(rdma_alloc_offset_i),
      .rdma_alloc_container_i(rdma_alloc_container_i),
      .rdma_alloc_bits_i(rdma_alloc_bits_i),
      .rdma_wr_en_i(rdma_wr_en_i),
      .rdma_wr_slot_i(rdma_wr_slot_i),
      .rdma_wr_row_i(rdma_wr_row_i),
      .rdma_wr_data_i(rdma_wr_data_i),
      .lb_wb_valid_o(),
      .lb_wb_desc_o(),
      .lb_wb_height_o(),
      .wdma_wb_take_i(1'b0),
      .wdma_rd_req_i(1'b0),
      .wdma_rd_word_i({(WORD_ADDR_W - 1) {1'b0}}),
      .lb_rd_gnt_o(),
      .lb_rd_valid_o(),
      .lb_rd_data_o(),
      .wdma_wb_done_i(1'b0)
  );

  fb_ctx #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_ctx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_cfg_i(enc_cfg_i),
      .lb_line_valid_i(lb_line_valid),
      .lb_line_frame_i(lb_line_frame),
      .lb_line_num_i(lb_line_num),
      .lb_line_last_i(lb_line_last),
      .lb_line_comp_i(lb_line_comp),
      .lb_line_start_o(lb_line_start),
      .lb_line_xform_o(lb_line_xform),
      .lb_line_start_comp_o(lb_line_start_comp),
      .lb_line_words_o(lb_line_words),
      .lb_word_valid_i(lb_word_valid),
      .lb_word_ready_o(lb_word_ready),
      .lb_word_src_i(lb_word_src),
      .lb_word_above_i(lb_word_above),
      .lb_word_cur0_i(lb_word_cur0),
      .lb_word_above0_i(lb_word_above0),
      .lb_word_last_i(lb_word_last),
      .lb_wr_en_o(lb_wr_en),
      .lb_wr_word_o(lb_wr_word),
      .lb_wr_mask_o(lb_wr_mask),
      .lb_wr_data_o(lb_wr_data),
      .lb_line_done_o(lb_line_done),
      .ctx_sym_valid_o(ctx_sym_valid),
      .genc_sym_ready_i(genc_sym_ready),
      .ctx_sym_o(ctx_sym),
      .ctx_px_valid_o(ctx_px_valid),
      .pack_px_ready_i(pack_px_ready),
      .ctx_px_count_o(ctx_px_count),
      .ctx_px_data_o(ctx_px_data),
      .pack_half_free_i(pack_half_free),
      .ctx_half_claim_o(ctx_half_claim),
      .pack_line_done_i(pack_line_done_o),
      .pack_line_raw_i(pack_line_raw),
      .rate_near_req_o(rate_near_req_o),
      .rate_near_parity_o(rate_near_parity_o),
      .rate_near_ack_i(rate_near_ack_i),
      .rate_near_i(rate_near_i),
      .ctx_busy_o(ctx_busy)
  );

  fb_genc #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W)
  ) u_genc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_cfg_i(enc_cfg_i),
      .ctx_sym_valid_i(ctx_sym_valid),
      .genc_sym_ready_o(genc_sym_ready),
      .ctx_sym_i(ctx_sym),
      .genc_tok_valid_o(genc_tok_valid),
      .pack_tok_ready_i(pack_tok_ready),
      .genc_tok_type_o(genc_tok_type),
      .genc_tok_bits_o(genc_tok_bits),
      .genc_tok_len_o(genc_tok_len),
      .genc_tok_line_o(genc_tok_line),
      .genc_busy_o(genc_busy)
  );

  fb_pack #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .LANE(LANE)
  ) u_pack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_cfg_i(enc_cfg_i),
      .genc_tok_valid_i(genc_tok_valid),
      .pack_tok_ready_o(pack_tok_ready),
      .genc_tok_type_i(genc_tok_type),
      .genc_tok_bits_i(genc_tok_bits),
      .genc_tok_len_i(genc_tok_len),
      .genc_tok_line_i(genc_tok_line),
      .ctx_px_valid_i(ctx_px_valid),
      .pack_px_ready_o(pack_px_ready),
      .ctx_px_count_i(ctx_px_count),
      .ctx_px_data_i(ctx_px_data),
      .pack_half_free_o(pack_half_free),
      .ctx_half_claim_i(ctx_half_claim),
      .pack_line_done_o(pack_line_done_o),
      .pack_line_raw_o(pack_line_raw),
      .pack_line_bits_o(pack_line_bits_o),
      .pack_line_parity_o(pack_line_parity_o),
      .pack_store_beats_o(pack_store_beats_o),
      .pack_tx_tvalid_o(pack_tx_tvalid_o),
      .txm_tx_tready_i(txm_tx_tready_i),
      .pack_tx_tdata_o(pack_tx_tdata_o),
      .pack_tx_tlast_o(pack_tx_tlast_o),
      .pack_tx_frame_end_o(pack_tx_frame_end_o),
      .evt_raw_o(evt_raw_o),
      .pack_busy_o(pack_busy)
  );

  assign lane_busy_o = ctx_busy | genc_busy | pack_busy;

endmodule
