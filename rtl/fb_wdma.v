module fb_wdma #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    dec_cfg_i,
    dec_frame_start_i,
    dec_frame_tag_i,
    lb_wb_valid_i,
    lb_wb_desc_i,
    lb_wb_height_i,
    wdma_wb_take_o,
    wdma_rd_req_o,
    wdma_rd_word_o,
    lb_rd_gnt_i,
    lb_rd_valid_i,
    lb_rd_data_i,
    wdma_wb_done_o,
    lane_leave_i,
    lane_leave_tag_i,
    lane_start_i,
    lane_start_tag_i,
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awcache_o,
    axi_awprot_o,
    axi_awvalid_o,
    axi_awready_i,
    axi_wdata_o,
    axi_wstrb_o,
    axi_wlast_o,
    axi_wvalid_o,
    axi_wready_i,
    axi_bid_i,
    axi_bresp_i,
    axi_bvalid_i,
    axi_bready_o,
    evt_dec_line_o,
    evt_dec_frame_o,
    evt_wr_err_o,
    evt_conceal_o,
    wdma_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer WB_WORD_W = 2 * WORD_W;
  localparam integer BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer BURST_W = 5;
  localparam integer BURST_BEAT_W = 4;
  localparam integer PAGE_BEAT_W = 7;
  localparam integer PAGE_LEFT_W = PAGE_BEAT_W + 1;
  localparam [PAGE_LEFT_W-1:0] PAGE_BEATS = 8'd128;
  localparam [BURST_W-1:0] BURST_BEATS_MAX = 5'd16;
  localparam integer OUTSTANDING_W = 4;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 4'd8;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer WQ_W = BURST_BEAT_W + LANE_IDX_W + 1;
  localparam integer BQ_W = LANE_IDX_W + DEC_TAG_W + 3;
  // response queue, address stage and setup
  localparam integer END_COUNT_W = $clog2(QUEUE_DEPTH + 3);
  localparam integer ENDS_W = 3;
  localparam [3:0] AXI_CACHE_NORMAL = 4'b0011;


  input wire clk_i;
  input wire rst_ni;
  input wire [DEC_COPIES*DEC_CFG_W-1:0] dec_cfg_i;
  input wire dec_frame_start_i;
  input wire [DEC_TAG_W-1:0] dec_frame_tag_i;

  // line buffers of the decoder lanes
  input wire [LANES-1:0] lb_wb_valid_i;
  input wire [LANES*DLINE_W-1:0] lb_wb_desc_i;
  input wire [LANES*HEIGHT_W-1:0] lb_wb_height_i;
  output wire [LANES-1:0] wdma_wb_take_o;
  output wire [LANES-1:0] wdma_rd_req_o;
  output wire [WB_WORD_ADDR_W-1:0] wdma_rd_word_o;
  input wire [LANES-1:0] lb_rd_gnt_i;
  input wire [LANES-1:0] lb_rd_valid_i;
  input wire [LANES*WB_WORD_W-1:0] lb_rd_data_i;
  output reg [LANES-1:0] wdma_wb_done_o;
  input wire [LANES-1:0] lane_leave_i;
  input wire [LANES*DEC_TAG_W-1:0] lane_leave_tag_i;
  input wire [LANES-1:0] lane_start_i;
  input wire [LANES*DEC_TAG_W-1:0] lane_start_tag_i;

  // axi4 write master
  output wire [AXI_ID_W-1:0] axi_awid_o;
  output reg [ADDR_W-1:0] axi_awaddr_o;
  output reg [AXI_LEN_W-1:0] axi_awlen_o;
  output wire [2:0] axi_awsize_o;
  output wire [1:0] axi_awburst_o;
  output wire [3:0] axi_awcache_o;
  output wire [2:0] axi_awprot_o;
  output reg axi_awvalid_o;
  input wire axi_awready_i;
  output wire [AXI_DATA_W-1:0] axi_wdata_o;
  output wire [AXI_STRB_W-1:0] axi_wstrb_o;
  output wire axi_wlast_o;
  output wire axi_wvalid_o;
  input wire axi_wready_i;
  input wire [AXI_ID_W-1:0] axi_bid_i;
  input wire [1:0] axi_bresp_i;
  input wire axi_bvalid_i;
  output wire axi_bready_o;

  // events and status
  output reg evt_dec_line_o;
  output reg evt_dec_frame_o;
  output reg evt_wr_err_o;
  output reg evt_conceal_o;
  output wire wdma_busy_o;

  wire job_valid;
  wire job_take;
  wire [LANE_IDX_W-1:0] job_lane;
  wire [BEAT_ADDR_W-1:0] job_beat;
  wire [BEAT_OFFSET_W-1:0] job_offset;
  wire [SLOT_ROW_W-1:0] job_beats;
  wire [WORDS_W-1:0] job_words;
  wire [CONTAINER_W-1:0] job_container;
  wire [DEC_TAG_W-1:0] job_tag;
  wire job_concealed;
  wire job_frame_end;
  wire end_line;
  wire [DEC_TAG_W-1:0] end_line_tag;
  wire setup_busy;
  wire pack_idle;
  wire pack_free;
  wire beat_valid;
  wire beat_ready;

  reg [SLOT_ROW_W-1:0] aw_left_q;
  reg [BEAT_ADDR_W-1:0] aw_beat_q;
  reg [LANE_IDX_W-1:0] aw_lane_q;
  reg [DEC_TAG_W-1:0] aw_tag_q;
  reg aw_concealed_q;
  reg aw_frame_end_q;
  reg [OUTSTANDING_W-1:0] outstanding_q;
  reg [BURST_BEAT_W-1:0] w_count_q;
  reg bready_q;

  wire [PAGE_LEFT_W-1:0] page_left;
  reg [BURST_W-1:0] burst_beats;
  wire aw_issue;
  wire aw_last;
  wire wq_valid;
  wire wq_ready;
  wire bq_ready;
  // bursts are counted in outstanding_q, and all writes carry one id
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_COUNT_W-1:0] wq_count;
  wire [QUEUE_COUNT_W-1:0] bq_count;
  wire [AXI_ID_W-1:0] bid_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WQ_W-1:0] wq_head;
  wire [BURST_BEAT_W-1:0] wq_len;
  wire [LANE_IDX_W-1:0] wq_lane;
  wire wq_line_end;
  wire w_beat;
  wire bq_valid;
  wire [BQ_W-1:0] bq_head;
  wire [LANE_IDX_W-1:0] bq_lane;
  wire [DEC_TAG_W-1:0] bq_tag;
  wire bq_line_end;
  wire bq_concealed;
  wire bq_frame_end;
  wire b_beat;
  integer t;

  assign axi_awid_o = {AXI_ID_W{1'b0}};
  assign axi_awsize_o = AXI_SIZE_32B;
  assign axi_awburst_o = AXI_BURST_INCR;
  assign axi_awcache_o = AXI_CACHE_NORMAL;
  assign axi_awprot_o = 3'b000;
  assign bid_unused = axi_bid_i;

  fb_wdma_setup #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_setup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dec_cfg_i(dec_cfg_i),
      .dec_frame_start_i(dec_frame_start_i),
      .lb_wb_valid_i(lb_wb_valid_i),
      .lb_wb_desc_i(lb_wb_desc_i),
      .lb_wb_height_i(lb_wb_height_i),
      .lane_release_i(wdma_wb_done_o),
      .lane_take_o(wdma_wb_take_o),
      .job_valid_o(job_valid),
      .job_take_i(job_take),
      .job_lane_o(job_lane),
      .job_beat_o(job_beat),
      .job_offset_o(job_offset),
      .job_beats_o(job_beats),
      .job_words_o(job_words),
      .job_container_o(job_container),
      .job_tag_o(job_tag),
      .job_concealed_o(job_concealed),
      .job_frame_end_o(job_frame_end),
      .end_line_o(end_line),
      .end_line_tag_o(end_line_tag),
      .setup_busy_o(setup_busy)
  );

  assign job_take = job_valid && pack_free && (aw_left_q == {SLOT_ROW_W{1'b0}});

  fb_wdma_pack #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS)
  ) u_pack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(job_take),
      .start_lane_i(job_lane),
      .start_offset_i(job_offset),
      .start_words_i(job_words),
      .start_container_i(job_container),
      .pack_idle_o(pack_idle),
      .pack_free_o(pack_free),
      .wdma_rd_req_o(wdma_rd_req_o),
      .wdma_rd_word_o(wdma_rd_word_o),
      .lb_rd_gnt_i(lb_rd_gnt_i),
      .lb_rd_valid_i(lb_rd_valid_i),
      .lb_rd_data_i(lb_rd_data_i),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_data_o(axi_wdata_o),
      .beat_strb_o(axi_wstrb_o)
  );

  // write addresses: a burst stops at the end of the stripe, at 16 beats and at a 4 KB boundary
  assign page_left = PAGE_BEATS - {1'b0, aw_beat_q[PAGE_BEAT_W-1:0]};

  always @* begin
    burst_beats = aw_left_q;
    if (burst_beats > BURST_BEATS_MAX) begin
      burst_beats = BURST_BEATS_MAX;
    end
    if ({{(PAGE_LEFT_W - BURST_W) {1'b0}}, burst_beats} > page_left) begin
      burst_beats = page_left[BURST_W-1:0];
    end
  end

  assign aw_issue = (aw_left_q != {SLOT_ROW_W{1'b0}}) && (!axi_awvalid_o || axi_awready_i) &&
                    (outstanding_q < OUTSTANDING_MAX) && wq_ready && bq_ready;
  assign aw_last = burst_beats == aw_left_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_left_q <= {SLOT_ROW_W{1'b0}};
      aw_beat_q <= {BEAT_ADDR_W{1'b0}};
      axi_awvalid_o <= 1'b0;
      axi_awaddr_o <= {ADDR_W{1'b0}};
      axi_awlen_o <= {AXI_LEN_W{1'b0}};
      outstanding_q <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (job_take) begin
        aw_left_q <= job_beats;
        aw_beat_q <= job_beat;
      end else if (aw_issue) begin
        aw_left_q <= aw_left_q - burst_beats;
        aw_beat_q <= aw_beat_q + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, burst_beats};
      end
      if (aw_issue) begin
        axi_awvalid_o <= 1'b1;
        axi_awaddr_o  <= {aw_beat_q, {BEAT_OFFSET_W{1'b0}}};
        axi_awlen_o   <= {{(AXI_LEN_W - BURST_W) {1'b0}}, burst_beats - 1'b1};
      end else if (axi_awready_i) begin
        axi_awvalid_o <= 1'b0;
      end
      if (aw_issue && !b_beat) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_beat && !aw_issue) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (job_take) begin
      aw_lane_q <= job_lane;
      aw_tag_q <= job_tag;
      aw_concealed_q <= job_concealed;
      aw_frame_end_q <= job_frame_end;
    end
  end

  // bursts waiting for their data, and for their response
  fb_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_wq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_issue),
      .in_ready_o(wq_ready),
      .in_data_i({aw_last, aw_lane_q, burst_beats[BURST_BEAT_W-1:0] - 1'b1}),
      .out_valid_o(wq_valid),
      .out_ready_i(w_beat && axi_wlast_o),
      .out_data_o(wq_head),
      .count_o(wq_count)
  );

  fb_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_bq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_issue),
      .in_ready_o(bq_ready),
      .in_data_i({aw_last, aw_concealed_q, aw_frame_end_q, aw_tag_q, aw_lane_q}),
      .out_valid_o(bq_valid),
      .out_ready_i(b_beat),
      .out_data_o(bq_head),
      .count_o(bq_count)
  );

  assign wq_len = wq_head[BURST_BEAT_W-1:0];
  assign wq_lane = wq_head[BURST_BEAT_W+:LANE_IDX_W];
  assign wq_line_end = wq_head[WQ_W-1];

  // write data follows its address
  assign axi_wvalid_o = beat_valid && wq_valid;
  // the queue's head is unknown while the queue is empty
  assign axi_wlast_o = wq_valid && (w_count_q == wq_len);
  assign w_beat = axi_wvalid_o && axi_wready_i;
  assign beat_ready = w_beat;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= {BURST_BEAT_W{1'b0}};
      wdma_wb_done_o <= {LANES{1'b0}};
    end else begin
      wdma_wb_done_o <= {LANES{1'b0}};
      if (w_beat) begin
        if (axi_wlast_o) begin
          w_count_q <= {BURST_BEAT_W{1'b0}};
          wdma_wb_done_o[wq_lane] <= wq_line_end;
        end else begin
          w_count_q <= w_count_q + 1'b1;
        end
      end
    end
  end

  // responses and events
  assign axi_bready_o = bready_q;
  assign b_beat = axi_bvalid_i && bready_q;
  assign bq_lane = bq_head[LANE_IDX_W-1:0];
  assign bq_tag = bq_head[LANE_IDX_W+:DEC_TAG_W];
  assign bq_frame_end = bq_head[LANE_IDX_W+DEC_TAG_W];
  assign bq_concealed = bq_head[LANE_IDX_W+DEC_TAG_W+1];
  assign bq_line_end = bq_head[BQ_W-1];

  // last lines in flight from setup to their response, a count a tag; the lines in flight at a frame start of
  // their tag belong to an older frame, and since responses return in order, that many responses of the tag
  // end nothing
  reg [END_COUNT_W-1:0] end_lines_q[0:DEC_COPIES-1];
  reg [END_COUNT_W-1:0] stale_ends_q[0:DEC_COPIES-1];
  reg [END_COUNT_W-1:0] end_lines_d[0:DEC_COPIES-1];
  wire b_end_line;

  assign b_end_line = b_beat && bq_valid && bq_line_end && bq_frame_end;

  always @* begin
    for (t = 0; t < DEC_COPIES; t = t + 1) begin
      end_lines_d[t] = end_lines_q[t];
      if (end_line && (end_line_tag == t[DEC_TAG_W-1:0])) begin
        end_lines_d[t] = end_lines_d[t] + 1'b1;
      end
      if (b_end_line && (bq_tag == t[DEC_TAG_W-1:0])) begin
        end_lines_d[t] = end_lines_d[t] - 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (t = 0; t < DEC_COPIES; t = t + 1) begin
        end_lines_q[t]  <= {END_COUNT_W{1'b0}};
        stale_ends_q[t] <= {END_COUNT_W{1'b0}};
      end
    end else begin
      for (t = 0; t < DEC_COPIES; t = t + 1) begin
        end_lines_q[t] <= end_lines_d[t];
        if (dec_frame_start_i && (dec_frame_tag_i == t[DEC_TAG_W-1:0])) begin
          stale_ends_q[t] <= end_lines_d[t];
        end else if (b_end_line && (bq_tag == t[DEC_TAG_W-1:0]) && (stale_ends_q[t] != {END_COUNT_W{1'b0}})) begin
          stale_ends_q[t] <= stale_ends_q[t] - 1'b1;
        end
      end
    end
  end

  // frame ends, one lane mask a tag
  reg [DEC_TAG_W-1:0] newest_q;
  reg [DEC_COPIES-1:0] live_q;
  reg [LANES-1:0] done_q[0:DEC_COPIES-1];
  reg [LANES-1:0] joined_q[0:DEC_COPIES-1];
  reg [ENDS_W-1:0] ends_q;
  reg [LANES-1:0] done_d[0:DEC_COPIES-1];
  reg [LANES-1:0] joined_d[0:DEC_COPIES-1];
  reg [DEC_COPIES-1:0] live_d;
  reg [ENDS_W-1:0] ends_now;
  reg [ENDS_W-1:0] ends_total;
  reg [DEC_TAG_W-1:0] start_tag;
  reg [DEC_TAG_W-1:0] age_start;
  reg [DEC_TAG_W-1:0] age_mask;
  reg [LANES-1:0] join_bits;
  wire b_frame_end;
  integer k;

  assign b_frame_end = b_end_line && (stale_ends_q[bq_tag] == {END_COUNT_W{1'b0}});

  always @* begin
    ends_now = {ENDS_W{1'b0}};
    for (t = 0; t < DEC_COPIES; t = t + 1) begin
      done_d[t] = done_q[t];
      joined_d[t] = joined_q[t];
      join_bits = {LANES{1'b0}};
      age_mask = newest_q - t[DEC_TAG_W-1:0];
      for (k = 0; k < LANES; k = k + 1) begin
        start_tag = lane_start_tag_i[k*DEC_TAG_W+:DEC_TAG_W];
        age_start = newest_q - start_tag;
        if (b_frame_end && (bq_lane == k[LANE_IDX_W-1:0]) && (bq_tag == t[DEC_TAG_W-1:0])) begin
          done_d[t][k] = 1'b1;
        end
        if (lane_leave_i[k] && (lane_leave_tag_i[k*DEC_TAG_W+:DEC_TAG_W] == t[DEC_TAG_W-1:0])) begin
          done_d[t][k] = 1'b1;
        end
        if (lane_start_i[k] && (age_mask > age_start) && !joined_q[t][k]) begin
          done_d[t][k] = 1'b1;
        end
        if (lane_start_i[k] && (start_tag == t[DEC_TAG_W-1:0])) begin
          join_bits[k] = 1'b1;
          joined_d[t][k] = 1'b1;
          done_d[t][k] = 1'b0;
        end
      end

      live_d[t] = live_q[t];
      if (dec_frame_start_i && (dec_frame_tag_i == t[DEC_TAG_W-1:0])) begin
        if (live_q[t]) begin
          ends_now = ends_now + 1'b1;
        end
        live_d[t] = 1'b1;
        done_d[t] = {LANES{1'b0}};
        joined_d[t] = join_bits;
      end else if (live_q[t] && (&done_d[t])) begin
        ends_now = ends_now + 1'b1;
        live_d[t] = 1'b0;
      end
    end
    ends_total = ends_q + ends_now;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      evt_dec_line_o <= 1'b0;
      evt_dec_frame_o <= 1'b0;
      evt_wr_err_o <= 1'b0;
      evt_conceal_o <= 1'b0;
      newest_q <= {DEC_TAG_W{1'b0}};
      live_q <= {DEC_COPIES{1'b0}};
      ends_q <= {ENDS_W{1'b0}};
      for (t = 0; t < DEC_COPIES; t = t + 1) begin
        done_q[t]   <= {LANES{1'b0}};
        joined_q[t] <= {LANES{1'b0}};
      end
    end else begin
      bready_q <= 1'b1;
      evt_dec_line_o <= 1'b0;
      evt_wr_err_o <= 1'b0;
      evt_conceal_o <= 1'b0;
      if (b_beat) begin
        evt_wr_err_o <= axi_bresp_i != AXI_RESP_OKAY;
        if (bq_valid && bq_line_end) begin
          evt_dec_line_o <= 1'b1;
          evt_conceal_o  <= bq_concealed;
        end
      end
      if (dec_frame_start_i) begin
        newest_q <= dec_frame_tag_i;
      end
      live_q <= live_d;
      for (t = 0; t < DEC_COPIES; t = t + 1) begin
        done_q[t]   <= done_d[t];
        joined_q[t] <= joined_d[t];
      end

      // frames ended in one cycle are reported one a cycle
      evt_dec_frame_o <= ends_total != {ENDS_W{1'b0}};
      ends_q <= ends_total - (ends_total != {ENDS_W{1'b0}});
    end
  end

  assign wdma_busy_o = (|lb_wb_valid_i) || (ends_q != {ENDS_W{1'b0}}) || setup_busy || job_valid || !pack_idle ||
                       beat_valid || axi_awvalid_o || (outstanding_q != {OUTSTANDING_W{1'b0}}) ||
                       (aw_left_q != {SLOT_ROW_W{1'b0}});

endmodule
