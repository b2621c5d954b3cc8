module fb_top #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    input wire clk_i,
    input wire rst_ni,

    // apb4 registers
    input wire [11:0] paddr_i,
    input wire psel_i,
    input wire penable_i,
    input wire pwrite_i,
    input wire [31:0] pwdata_i,
    input wire [3:0] pstrb_i,
    input wire [2:0] pprot_i,
    output wire [31:0] prdata_o,
    output wire pready_o,
    output wire pslverr_o,

    // source line sideband
    input wire lines_ready_i,
    input wire frame_start_i,

    // axi4 read master
    output wire [3:0] axi_arid_o,
    output wire [ADDR_W-1:0] axi_araddr_o,
    output wire [7:0] axi_arlen_o,
    output wire [2:0] axi_arsize_o,
    output wire [1:0] axi_arburst_o,
    output wire [3:0] axi_arcache_o,
    output wire [2:0] axi_arprot_o,
    output wire axi_arvalid_o,
    input wire axi_arready_i,
    input wire [3:0] axi_rid_i,
    input wire [255:0] axi_rdata_i,
    input wire [1:0] axi_rresp_i,
    input wire axi_rlast_i,
    input wire axi_rvalid_i,
    output wire axi_rready_o,

    // axi4 write master
    output wire [3:0] axi_awid_o,
    output wire [ADDR_W-1:0] axi_awaddr_o,
    output wire [7:0] axi_awlen_o,
    output wire [2:0] axi_awsize_o,
    output wire [1:0] axi_awburst_o,
    output wire [3:0] axi_awcache_o,
    output wire [2:0] axi_awprot_o,
    output wire axi_awvalid_o,
    input wire axi_awready_i,
    output wire [255:0] axi_wdata_o,
    output wire [31:0] axi_wstrb_o,
    output wire axi_wlast_o,
    output wire axi_wvalid_o,
    input wire axi_wready_i,
    input wire [3:0] axi_bid_i,
    input wire [1:0] axi_bresp_i,
    input wire axi_bvalid_i,
    output wire axi_bready_o,

    // transmit stream
    output wire [127:0] tx_tdata_o,
    output wire tx_tlast_o,
    output wire tx_tvalid_o,
    input wire tx_tready_i,

    // receive stream
    input wire [127:0] rx_tdata_i,
    input wire rx_tlast_i,
    input wire rx_tvalid_i,
    output wire rx_tready_o,

    output wire irq_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_pkt.vh"
  `include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer WB_WORD_W = 2 * WORD_W;

  wire rst_n;

  // configuration and status
  wire enc_en;
  wire dec_en;
  wire enc_start;
  wire dec_start;
  wire [2*ENC_CFG_W-1:0] enc_cfg;
  wire [DEC_COPIES*DEC_CFG_W-1:0] dec_cfg;
  wire enc_cfg_ok;
  wire [HEIGHT_W-1:0] enc_height;
  wire enc_busy;
  wire dec_busy;

  // read side
  wire rdma_frame_start;
  wire rdma_frame_parity;
  wire rdma_busy;
  wire evt_sync_err;
  wire evt_rd_err;
  wire evt_cfg_err;
  wire [LANES-1:0] lb_src_free;
  wire [LANES-1:0] lb_src_slot;
  wire [LANES-1:0] lb_src_busy;
  wire [LANES-1:0] rdma_alloc;
  wire [FRAME_W-1:0] rdma_alloc_frame;
  wire [LINE_W-1:0] rdma_alloc_line;
  wire [COMP_W-1:0] rdma_alloc_comp;
  wire rdma_alloc_last;
  wire [LANES*BEAT_OFFSET_W-1:0] rdma_alloc_offset;
  wire [CONTAINER_W-1:0] rdma_alloc_container;
  wire [BITS_W-1:0] rdma_alloc_bits;
  wire [LANES-1:0] rdma_wr_en;
  wire rdma_wr_slot;
  wire [SLOT_ROW_W-1:0] rdma_wr_row;
  wire [AXI_DATA_W-1:0] rdma_wr_data;

  // encoder lanes
  wire [LANES-1:0] rate_near_req;
  wire [LANES-1:0] rate_near_parity;
  wire [LANES-1:0] rate_near_ack;
  wire [LANES*NEAR_W-1:0] rate_near;
  wire [LANES-1:0] pack_line_done;
  wire [LANES*PKT_LEN_W-1:0] pack_line_bits;
  wire [LANES-1:0] pack_line_parity;
  wire [LANES*STORE_BEATS_W-1:0] pack_store_beats;
  wire [LANES-1:0] pack_tx_tvalid;
  wire [LANES-1:0] txm_tx_tready;
  wire [LANES*BEAT_W-1:0] pack_tx_tdata;
  wire [LANES-1:0] pack_tx_tlast;
  wire [LANES-1:0] pack_tx_frame_end;
  wire [LANES-1:0] evt_raw;
  wire [LANES-1:0] enc_lane_busy;
  wire evt_enc_line;
  wire evt_enc_frame;
  wire txm_busy;

  // receive side and decoder lanes
  wire [LANES-1:0] rxp_pkt_valid;
  wire [LANES*PKT_DESC_W-1:0] rxp_pkt_desc;
  wire [LANES-1:0] dln_pkt_release;
  wire [LANES-1:0] dln_rd_en;
  wire [LANES*PKT_BEAT_ADDR_W-1:0] dln_rd_addr;
  wire [LANES*BEAT_W-1:0] rxp_rd_data;
  wire dec_frame_start;
  wire [DEC_TAG_W-1:0] dec_frame_tag;
  wire [LANES*DEC_COPIES-1:0] dln_lane_tag_hold;
  reg [DEC_COPIES-1:0] dln_tag_hold;
  wire [LANES-1:0] dln_stop;
  wire evt_crc_err;
  wire evt_hdr_err;
  wire rx_near_valid;
  wire [NEAR_W-1:0] rx_near;
  wire rxp_busy;
  wire [LANES-1:0] evt_lost;
  wire [LANES-1:0] dec_lane_busy;

  // write side
  wire [LANES-1:0] lb_wb_valid;
  wire [LANES*DLINE_W-1:0] lb_wb_desc;
  wire [LANES*HEIGHT_W-1:0] lb_wb_height;
  wire [LANES-1:0] wdma_rd_req;
  wire [WB_WORD_ADDR_W-1:0] wdma_rd_word;
  wire [LANES-1:0] lb_rd_gnt;
  wire [LANES-1:0] lb_rd_valid;
  wire [LANES*WB_WORD_W-1:0] lb_rd_data;
  wire [LANES-1:0] wdma_wb_done;
  wire [LANES-1:0] wdma_wb_take;
  wire rx_quiet;
  wire [LANES-1:0] dln_leave;
  wire [LANES*DEC_TAG_W-1:0] dln_leave_tag;
  wire [LANES-1:0] dln_start;
  wire [LANES*DEC_TAG_W-1:0] dln_start_tag;
  wire evt_dec_line;
  wire evt_dec_frame;
  wire evt_wr_err;
  wire evt_conceal;
  wire wdma_busy;

  fb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  fb_csr #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .enc_en_o(enc_en),
      .dec_en_o(dec_en),
      .enc_start_o(enc_start),
      .dec_start_o(dec_start),
      .enc_cfg_o(enc_cfg),
      .dec_cfg_o(dec_cfg),
      .enc_cfg_ok_o(enc_cfg_ok),
      .enc_height_o(enc_height),
      .enc_frame_start_i(rdma_frame_start),
      .enc_frame_parity_i(rdma_frame_parity),
      .dec_frame_start_i(dec_frame_start),
      .dec_frame_tag_i(dec_frame_tag),
      .enc_busy_i(enc_busy),
      .dec_busy_i(dec_busy),
      .evt_cfg_err_i(evt_cfg_err),
      .evt_sync_err_i(evt_sync_err),
      .evt_rd_err_i(evt_rd_err),
      .evt_wr_err_i(evt_wr_err),
      .evt_enc_line_i(evt_enc_line),
      .evt_enc_frame_i(evt_enc_frame),
      .evt_dec_line_i(evt_dec_line),
      .evt_dec_frame_i(evt_dec_frame),
      .evt_raw_i(evt_raw),
      .evt_crc_err_i(evt_crc_err),
      .evt_hdr_err_i(evt_hdr_err),
      .evt_lost_i(evt_lost),
      .evt_conceal_i(evt_conceal),
      .rx_near_valid_i(rx_near_valid),
      .rx_near_i(rx_near),
      .irq_o(irq_o)
  );

  fb_rdma #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_rdma (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .lines_ready_i(lines_ready_i),
      .frame_start_i(frame_start_i),
      .enc_en_i(enc_en),
      .enc_start_i(enc_start),
      .enc_cfg_ok_i(enc_cfg_ok),
      .enc_cfg_i(enc_cfg),
      .enc_height_i(enc_height),
      .rdma_frame_start_o(rdma_frame_start),
      .rdma_frame_parity_o(rdma_frame_parity),
      .enc_busy_o(rdma_busy),
      .evt_sync_err_o(evt_sync_err),
      .evt_rd_err_o(evt_rd_err),
      .evt_cfg_err_o(evt_cfg_err),
      .axi_arid_o(axi_arid_o),
      .axi_araddr_o(axi_araddr_o),
      .axi_arlen_o(axi_arlen_o),
      .axi_arsize_o(axi_arsize_o),
      .axi_arburst_o(axi_arburst_o),
      .axi_arcache_o(axi_arcache_o),
      .axi_arprot_o(axi_arprot_o),
      .axi_arvalid_o(axi_arvalid_o),
      .axi_arready_i(axi_arready_i),
      .axi_rid_i(axi_rid_i),
      .axi_rdata_i(axi_rdata_i),
      .axi_rresp_i(axi_rresp_i),
      .axi_rlast_i(axi_rlast_i),
      .axi_rvalid_i(axi_rvalid_i),
      .axi_rready_o(axi_rready_o),
      .lb_src_free_i(lb_src_free),
      .lb_src_slot_i(lb_src_slot),
      .lb_src_busy_i(lb_src_busy),
      .rdma_alloc_o(rdma_alloc),
      .rdma_alloc_frame_o(rdma_alloc_frame),
      .rdma_alloc_line_o(rdma_alloc_line),
      .rdma_alloc_comp_o(rdma_alloc_comp),
      .rdma_alloc_last_o(rdma_alloc_last),
      .rdma_alloc_offset_o(rdma_alloc_offset),
      .rdma_alloc_container_o(rdma_alloc_container),
      .rdma_alloc_bits_o(rdma_alloc_bits),
      .rdma_wr_en_o(rdma_wr_en),
      .rdma_wr_slot_o(rdma_wr_slot),
      .rdma_wr_row_o(rdma_wr_row),
      .rdma_wr_data_o(rdma_wr_data)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_enc
      fb_enc_lane #(
          .LANES(LANES),
          .MAX_BITS(MAX_BITS),
          .ADDR_W(ADDR_W),
          .LANE(lane),
          .COLOR(COLOR)
      ) u_enc_lane (
          .clk_i(clk_i),
          .rst_ni(rst_n),
          .enc_cfg_i(enc_cfg),
          .lb_src_free_o(lb_src_free[lane]),
          .lb_src_slot_o(lb_src_slot[lane]),
          .lb_src_busy_o(lb_src_busy[lane]),
          .rdma_alloc_i(rdma_alloc[lane]),
          .rdma_alloc_frame_i(rdma_alloc_frame),
          .rdma_alloc_line_i(rdma_alloc_line),
          .rdma_alloc_last_i(rdma_alloc_last),
          .rdma_alloc_comp_i(rdma_alloc_comp),
          .rdma_alloc_offset_i(rdma_alloc_offset[lane*BEAT_OFFSET_W+:BEAT_OFFSET_W]),
          .rdma_alloc_container_i(rdma_alloc_container),
          .rdma_alloc_bits_i(rdma_alloc_bits),
          .rdma_wr_en_i(rdma_wr_en[lane]),
          .rdma_wr_slot_i(rdma_wr_slot),
          .rdma_wr_row_i(rdma_wr_row),
          .rdma_wr_data_i(rdma_wr_data),
          .rate_near_req_o(rate_near_req[lane]),
          .rate_near_parity_o(rate_near_parity[lane]),
          .rate_near_ack_i(rate_near_ack[lane]),
          .rate_near_i(rate_near[lane*NEAR_W+:NEAR_W]),
          .pack_line_done_o(pack_line_done[lane]),
          .pack_line_bits_o(pack_line_bits[lane*PKT_LEN_W+:PKT_LEN_W]),
          .pack_line_parity_o(pack_line_parity[lane]),
          .pack_store_beats_o(pack_store_beats[lane*STORE_BEATS_W+:STORE_BEATS_W]),
          .pack_tx_tvalid_o(pack_tx_tvalid[lane]),
          .txm_tx_tready_i(txm_tx_tready[lane]),
          .pack_tx_tdata_o(pack_tx_tdata[lane*BEAT_W+:BEAT_W]),
          .pack_tx_tlast_o(pack_tx_tlast[lane]),
          .pack_tx_frame_end_o(pack_tx_frame_end[lane]),
          .evt_raw_o(evt_raw[lane]),
          .lane_busy_o(enc_lane_busy[lane])
      );
    end
  endgenerate

  fb_rate #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W)
  ) u_rate (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .enc_cfg_i(enc_cfg),
      .enc_start_i(enc_start),
      .ctx_near_req_i(rate_near_req),
      .ctx_near_parity_i(rate_near_parity),
      .rate_near_ack_o(rate_near_ack),
      .rate_near_o(rate_near),
      .pack_line_done_i(pack_line_done),
      .pack_line_bits_i(pack_line_bits),
      .pack_line_parity_i(pack_line_parity),
      .pack_store_beats_i(pack_store_beats)
  );

  fb_txmux #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS)
  ) u_txmux (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .pack_tx_tvalid_i(pack_tx_tvalid),
      .txm_tx_tready_o(txm_tx_tready),
      .pack_tx_tdata_i(pack_tx_tdata),
      .pack_tx_tlast_i(pack_tx_tlast),
      .pack_tx_frame_end_i(pack_tx_frame_end),
      .tx_tdata_o(tx_tdata_o),
      .tx_tlast_o(tx_tlast_o),
      .tx_tvalid_o(tx_tvalid_o),
      .tx_tready_i(tx_tready_i),
      .evt_enc_line_o(evt_enc_line),
      .evt_enc_frame_o(evt_enc_frame),
      .txm_busy_o(txm_busy)
  );

  assign enc_busy = rdma_busy | (|enc_lane_busy) | txm_busy;

  fb_rxparse #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_rxparse (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .dec_en_i(dec_en),
      .rx_tdata_i(rx_tdata_i),
      .rx_tlast_i(rx_tlast_i),
      .rx_tvalid_i(rx_tvalid_i),
      .rx_tready_o(rx_tready_o),
      .rxp_pkt_valid_o(rxp_pkt_valid),
      .rxp_pkt_desc_o(rxp_pkt_desc),
      .dln_pkt_release_i(dln_pkt_release),
      .dln_rd_en_i(dln_rd_en),
      .dln_rd_addr_i(dln_rd_addr),
      .rxp_rd_data_o(rxp_rd_data),
      .dec_frame_start_o(dec_frame_start),
      .dec_frame_tag_o(dec_frame_tag),
      .dln_tag_hold_i(dln_tag_hold),
      .dln_stop_i(dln_stop),
      .evt_crc_err_o(evt_crc_err),
      .evt_hdr_err_o(evt_hdr_err),
      .rx_near_valid_o(rx_near_valid),
      .rx_near_o(rx_near),
      .rxp_busy_o(rxp_busy)
  );

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_dec
      fb_dec_lane #(
          .LANES(LANES),
          .MAX_BITS(MAX_BITS),
          .LANE(lane),
          .COLOR(COLOR)
      ) u_dec_lane (
          .clk_i(clk_i),
          .rst_ni(rst_n),
          .rxp_pkt_valid_i(rxp_pkt_valid[lane]),
          .rxp_pkt_desc_i(rxp_pkt_desc[lane*PKT_DESC_W+:PKT_DESC_W]),
          .dln_pkt_release_o(dln_pkt_release[lane]),
          .dln_rd_en_o(dln_rd_en[lane]),
          .dln_rd_addr_o(dln_rd_addr[lane*PKT_BEAT_ADDR_W+:PKT_BEAT_ADDR_W]),
          .rxp_rd_data_i(rxp_rd_data[lane*BEAT_W+:BEAT_W]),
          .lb_wb_valid_o(lb_wb_valid[lane]),
          .lb_wb_desc_o(lb_wb_desc[lane*DLINE_W+:DLINE_W]),
          .lb_wb_height_o(lb_wb_height[lane*HEIGHT_W+:HEIGHT_W]),
          .wdma_wb_take_i(wdma_wb_take[lane]),
          .wdma_rd_req_i(wdma_rd_req[lane]),
          .wdma_rd_word_i(wdma_rd_word),
          .lb_rd_gnt_o(lb_rd_gnt[lane]),
          .lb_rd_valid_o(lb_rd_valid[lane]),
          .lb_rd_data_o(lb_rd_data[lane*WB_WORD_W+:WB_WORD_W]),
          .wdma_wb_done_i(wdma_wb_done[lane]),
          .dec_en_i(dec_en),
          .rx_quiet_i(rx_quiet),
          .dec_frame_start_i(dec_frame_start),
          .dec_frame_tag_i(dec_frame_tag),
          .lane_leave_o(dln_leave[lane]),
          .lane_leave_tag_o(dln_leave_tag[lane*DEC_TAG_W+:DEC_TAG_W]),
          .lane_start_o(dln_start[lane]),
          .lane_start_tag_o(dln_start_tag[lane*DEC_TAG_W+:DEC_TAG_W]),
          .lane_stop_o(dln_stop[lane]),
          .lane_tag_hold_o(dln_lane_tag_hold[lane*DEC_COPIES+:DEC_COPIES]),
          .evt_lost_o(evt_lost[lane]),
          .lane_busy_o(dec_lane_busy[lane])
      );
    end
  endgenerate

  fb_wdma #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_wdma (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .dec_cfg_i(dec_cfg),
      .dec_frame_start_i(dec_frame_start),
      .dec_frame_tag_i(dec_frame_tag),
      .lb_wb_valid_i(lb_wb_valid),
      .lb_wb_desc_i(lb_wb_desc),
      .lb_wb_height_i(lb_wb_height),
      .wdma_wb_take_o(wdma_wb_take),
      .wdma_rd_req_o(wdma_rd_req),
      .wdma_rd_word_o(wdma_rd_word),
      .lb_rd_gnt_i(lb_rd_gnt),
      .lb_rd_valid_i(lb_rd_valid),
      .lb_rd_data_i(lb_rd_data),
      .wdma_wb_done_o(wdma_wb_done),
      .lane_leave_i(dln_leave),
      .lane_leave_tag_i(dln_leave_tag),
      .lane_start_i(dln_start),
      .lane_start_tag_i(dln_start_tag),
      .axi_awid_o(axi_awid_o),
      .axi_awaddr_o(axi_awaddr_o),
      .axi_awlen_o(axi_awlen_o),
      .axi_awsize_o(axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_awcache_o(axi_awcache_o),
      .axi_awprot_o(axi_awprot_o),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_wdata_o(axi_wdata_o),
      .axi_wstrb_o(axi_wstrb_o),
      .axi_wlast_o(axi_wlast_o),
      .axi_wvalid_o(axi_wvalid_o),
      .axi_wready_i(axi_wready_i),
      .axi_bid_i(axi_bid_i),
      .axi_bresp_i(axi_bresp_i),
      .axi_bvalid_i(axi_bvalid_i),
      .axi_bready_o(axi_bready_o),
      .evt_dec_line_o(evt_dec_line),
      .evt_dec_frame_o(evt_dec_frame),
      .evt_wr_err_o(evt_wr_err),
      .evt_conceal_o(evt_conceal),
      .wdma_busy_o(wdma_busy)
  );

  // tags that a decoder lane still decodes or writes back for
  integer hold_lane;

  always @* begin
    dln_tag_hold = {DEC_COPIES{1'b0}};
    for (hold_lane = 0; hold_lane < LANES; hold_lane = hold_lane + 1) begin
      dln_tag_hold = dln_tag_hold | dln_lane_tag_hold[hold_lane*DEC_COPIES+:DEC_COPIES];
    end
  end

  assign rx_quiet = !rxp_busy;
  assign dec_busy = rxp_busy | (|dec_lane_busy) | wdma_busy;

endmodule
