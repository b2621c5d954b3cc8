module fb_rdma #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    lines_ready_i,
    frame_start_i,
    enc_en_i,
    enc_start_i,
    enc_cfg_ok_i,
    enc_cfg_i,
    enc_height_i,
    rdma_frame_start_o,
    rdma_frame_parity_o,
    enc_busy_o,
    evt_sync_err_o,
    evt_rd_err_o,
    evt_cfg_err_o,
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arcache_o,
    axi_arprot_o,
    axi_arvalid_o,
    axi_arready_i,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i,
    axi_rvalid_i,
    axi_rready_o,
    lb_src_free_i,
    lb_src_slot_i,
    lb_src_busy_i,
    rdma_alloc_o,
    rdma_alloc_frame_o,
    rdma_alloc_line_o,
    rdma_alloc_comp_o,
    rdma_alloc_last_o,
    rdma_alloc_offset_o,
    rdma_alloc_container_o,
    rdma_alloc_bits_o,
    rdma_wr_en_o,
    rdma_wr_slot_o,
    rdma_wr_row_o,
    rdma_wr_data_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  localparam integer BURST_BEAT_W = 4;
  localparam integer DESC_W = LANE_IDX_W + 1 + SLOT_ROW_W;
  localparam integer DESC_DEPTH = 16;
  localparam integer DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam [3:0] AXI_CACHE_NORMAL = 4'b0011;

  input wire clk_i;
  input wire rst_ni;
  input wire lines_ready_i;
  input wire frame_start_i;
  input wire enc_en_i;
  input wire enc_start_i;
  input wire enc_cfg_ok_i;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire [HEIGHT_W-1:0] enc_height_i;
  output wire rdma_frame_start_o;
  output wire rdma_frame_parity_o;
  output wire enc_busy_o;
  output wire evt_sync_err_o;
  output reg evt_rd_err_o;
  output wire evt_cfg_err_o;

  // axi4 read master
  output wire [AXI_ID_W-1:0] axi_arid_o;
  output wire [ADDR_W-1:0] axi_araddr_o;
  output wire [AXI_LEN_W-1:0] axi_arlen_o;
  output wire [2:0] axi_arsize_o;
  output wire [1:0] axi_arburst_o;
  output wire [3:0] axi_arcache_o;
  output wire [2:0] axi_arprot_o;
  output wire axi_arvalid_o;
  input wire axi_arready_i;
  input wire [AXI_ID_W-1:0] axi_rid_i;
  input wire [AXI_DATA_W-1:0] axi_rdata_i;
  input wire [1:0] axi_rresp_i;
  input wire axi_rlast_i;
  input wire axi_rvalid_i;
  output wire axi_rready_o;

  // line buffers
  input wire [LANES-1:0] lb_src_free_i;
  input wire [LANES-1:0] lb_src_slot_i;
  input wire [LANES-1:0] lb_src_busy_i;
  output wire [LANES-1:0] rdma_alloc_o;
  output wire [FRAME_W-1:0] rdma_alloc_frame_o;
  output wire [LINE_W-1:0] rdma_alloc_line_o;
  output wire [COMP_W-1:0] rdma_alloc_comp_o;
  output wire rdma_alloc_last_o;
  output wire [LANES*BEAT_OFFSET_W-1:0] rdma_alloc_offset_o;
  output wire [CONTAINER_W-1:0] rdma_alloc_container_o;
  output wire [BITS_W-1:0] rdma_alloc_bits_o;
  output reg [LANES-1:0] rdma_wr_en_o;
  output reg rdma_wr_slot_o;
  output reg [SLOT_ROW_W-1:0] rdma_wr_row_o;
  output reg [AXI_DATA_W-1:0] rdma_wr_data_o;

  wire setup;
  wire setup_parity;
  wire line_ready;
  wire issue_idle;
  wire fetch_idle;
  wire line_go;
  wire [FRAME_W-1:0] line_frame;
  wire [LINE_W-1:0] line_num;
  wire [COMP_W-1:0] line_comp;
  wire line_last;
  wire seq_busy;
  wire desc_push;
  wire [LANE_IDX_W-1:0] desc_lane;
  wire desc_slot;
  wire [SLOT_ROW_W-1:0] desc_row;
  wire desc_valid;
  wire desc_ready;
  // the burst engine keeps its own count of bursts in flight, and all reads carry one id
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_COUNT_W-1:0] desc_count;
  wire [AXI_ID_W-1:0] rid_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DESC_W-1:0] desc_head;
  wire [LANE_IDX_W-1:0] head_lane;
  wire head_slot;
  wire [SLOT_ROW_W-1:0] head_row;
  wire beat;
  wire burst_done;
  reg rready_q;
  reg [BURST_BEAT_W-1:0] beat_count_q;
  reg burst_error_q;

  assign axi_arid_o = {AXI_ID_W{1'b0}};
  assign axi_arsize_o = AXI_SIZE_32B;
  assign axi_arburst_o = AXI_BURST_INCR;
  assign axi_arcache_o = AXI_CACHE_NORMAL;
  assign axi_arprot_o = 3'b000;
  assign rid_unused = axi_rid_i;

  fb_rdma_seq #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lines_ready_i(lines_ready_i),
      .frame_start_i(frame_start_i),
      .enc_en_i(enc_en_i),
      .enc_start_i(enc_start_i),
      .enc_cfg_ok_i(enc_cfg_ok_i),
      .enc_cfg_i(enc_cfg_i),
      .enc_height_i(enc_height_i),
      .rdma_frame_start_o(rdma_frame_start_o),
      .rdma_frame_parity_o(rdma_frame_parity_o),
      .evt_sync_err_o(evt_sync_err_o),
      .evt_cfg_err_o(evt_cfg_err_o),
      .setup_o(setup),
      .setup_parity_o(setup_parity),
      .line_ready_i(line_ready),
      .issue_idle_i(issue_idle),
      .fetch_idle_i(fetch_idle),
      .line_go_o(line_go),
      .line_frame_o(line_frame),
      .line_num_o(line_num),
      .line_comp_o(line_comp),
      .line_last_o(line_last),
      .seq_busy_o(seq_busy)
  );

  fb_rdma_burst #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_burst (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_cfg_i(enc_cfg_i),
      .setup_i(setup),
      .setup_parity_i(setup_parity),
      .line_go_i(line_go),
      .line_frame_i(line_frame),
      .line_num_i(line_num),
      .line_comp_i(line_comp),
      .line_last_i(line_last),
      .line_ready_o(line_ready),
      .issue_idle_o(issue_idle),
      .fetch_idle_o(fetch_idle),
      .lb_src_free_i(lb_src_free_i),
      .lb_src_slot_i(lb_src_slot_i),
      .rdma_alloc_o(rdma_alloc_o),
      .rdma_alloc_frame_o(rdma_alloc_frame_o),
      .rdma_alloc_line_o(rdma_alloc_line_o),
      .rdma_alloc_comp_o(rdma_alloc_comp_o),
      .rdma_alloc_last_o(rdma_alloc_last_o),
      .rdma_alloc_offset_o(rdma_alloc_offset_o),
      .rdma_alloc_container_o(rdma_alloc_container_o),
      .rdma_alloc_bits_o(rdma_alloc_bits_o),
      .axi_araddr_o(axi_araddr_o),
      .axi_arlen_o(axi_arlen_o),
      .axi_arvalid_o(axi_arvalid_o),
      .axi_arready_i(axi_arready_i),
      .desc_ready_i(desc_ready),
      .desc_push_o(desc_push),
      .desc_lane_o(desc_lane),
      .desc_slot_o(desc_slot),
      .desc_row_o(desc_row),
      .burst_done_i(burst_done)
  );

  // bursts in flight, in issue order
  fb_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(desc_push),
      .in_ready_o(desc_ready),
      .in_data_i({desc_lane, desc_slot, desc_row}),
      .out_valid_o(desc_valid),
      .out_ready_i(burst_done),
      .out_data_o(desc_head),
      .count_o(desc_count)
  );

  assign head_lane = desc_head[DESC_W-1-:LANE_IDX_W];
  assign head_slot = desc_head[SLOT_ROW_W];
  assign head_row = desc_head[SLOT_ROW_W-1:0];

  // landing: every issued burst has its slot rows reserved, so read data is never refused
  assign axi_rready_o = rready_q;
  assign beat = axi_rvalid_i && rready_q;
  assign burst_done = beat && axi_rlast_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
      beat_count_q <= {BURST_BEAT_W{1'b0}};
      burst_error_q <= 1'b0;
      evt_rd_err_o <= 1'b0;
      rdma_wr_en_o <= {LANES{1'b0}};
    end else begin
      rready_q <= 1'b1;
      evt_rd_err_o <= 1'b0;
      rdma_wr_en_o <= {LANES{1'b0}};
      if (beat) begin
        rdma_wr_en_o[head_lane] <= desc_valid;
        if (axi_rlast_i) begin
          beat_count_q  <= {BURST_BEAT_W{1'b0}};
          burst_error_q <= 1'b0;
          evt_rd_err_o  <= burst_error_q || (axi_rresp_i != AXI_RESP_OKAY);
        end else begin
          beat_count_q  <= beat_count_q + 1'b1;
          burst_error_q <= burst_error_q || (axi_rresp_i != AXI_RESP_OKAY);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (beat) begin
      rdma_wr_slot_o <= head_slot;
      rdma_wr_row_o  <= head_row + {{(SLOT_ROW_W - BURST_BEAT_W) {1'b0}}, beat_count_q};
      rdma_wr_data_o <= axi_rdata_i;
    end
  end

  assign enc_busy_o = seq_busy || !fetch_idle || (|lb_src_busy_i);

endmodule
