`timescale 1ns / 100ps

module tb_fb_wdma;

  parameter int LANES = 8;
  parameter int MAX_BITS = 16;
  parameter int ADDR_W = 32;
  parameter int COLOR = 1;

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_dec.vh"

  localparam int DLINE_W = `FB_DLINE_W;
  localparam int WB_WORD_W = 2 * WORD_W;

  logic clk = 1'b0;
  logic rst_n;
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end
  always #5 clk = !clk;

  logic [DEC_COPIES*DEC_CFG_W-1:0] dec_cfg;
  logic dec_frame_start;
  logic [DEC_TAG_W-1:0] dec_frame_tag;
  logic [LANES-1:0] lane_start;
  logic [LANES*DEC_TAG_W-1:0] lane_start_tag;
  logic [LANES-1:0] wb_valid;
  logic [LANES*DLINE_W-1:0] wb_desc;
  logic [LANES*HEIGHT_W-1:0] wb_height;
  logic [LANES-1:0] rd_req;
  logic [WB_WORD_ADDR_W-1:0] rd_word;
  logic [LANES-1:0] rd_gnt;
  logic [LANES-1:0] wb_take;
  logic [LANES-1:0] rd_valid;
  logic [LANES*WB_WORD_W-1:0] rd_data;
  logic [LANES-1:0] wb_done;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic evt_dec_line;
  logic evt_dec_frame;
  logic evt_wr_err;
  logic evt_conceal;
  logic wdma_busy;

  // lane side
  logic [LANES-1:0] line_valid;
  logic [LANES-1:0] line_start;
  logic [WORD_ADDR_W:0] line_words;
  logic [LANES-1:0] word_valid;
  logic [LANES-1:0] word_ready;
  logic [LANES*WORD_W-1:0] word_above;
  logic [LANES-1:0] word_last;
  logic [LANES-1:0] wr_en;
  logic [LANES*WORD_ADDR_W-1:0] wr_word;
  logic [LANES*8-1:0] wr_mask;
  logic [LANES*WORD_W-1:0] wr_data;
  logic [LANES-1:0] line_done;
  logic [LANES*DLINE_W-1:0] done_desc;
  logic [LANES*HEIGHT_W-1:0] done_height;

  // concealed lines offered by the lane stand-ins
  logic [LANES-1:0] cw_valid;
  logic [LANES*DLINE_W-1:0] cw_desc;
  logic [LANES*HEIGHT_W-1:0] cw_height;
  logic [LANES*DEC_SLOT_W-1:0] cw_slot;
  logic [LANES-1:0] cw_zero;
  logic [LANES-1:0] cw_take;
  logic [LANES*DEC_SLOTS-1:0] pin_mask;
  logic [LANES*DEC_SLOT_W-1:0] above_slot;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    fb_linebuf #(
        .LANES(LANES),
        .MAX_BITS(MAX_BITS),
        .DECODER(1)
    ) u_lb (
        .clk_i(clk),
        .rst_ni(rst_n),
        .lb_line_valid_o(line_valid[l]),
        .lb_line_frame_o(),
        .lb_line_num_o(),
        .lb_line_last_o(),
        .lb_line_start_i(line_start[l]),
        .lb_line_words_i(line_words),
        .lb_line_comp_i(2'd0),
        .lb_line_xform_i(1'b0),
        .lb_word_valid_o(word_valid[l]),
        .lb_word_ready_i(word_ready[l]),
        .lb_word_src_o(),
        .lb_word_above_o(word_above[l*WORD_W+:WORD_W]),
        .lb_word_last_o(word_last[l]),
        .lb_wr_en_i(wr_en[l]),
        .lb_wr_word_i(wr_word[l*WORD_ADDR_W+:WORD_ADDR_W]),
        .lb_wr_mask_i(wr_mask[l*8+:8]),
        .lb_wr_data_i(wr_data[l*WORD_W+:WORD_W]),
        .lb_line_done_i(line_done[l]),
        .lb_line_abort_i(1'b0),
        .lb_done_desc_i(done_desc[l*DLINE_W+:DLINE_W]),
        .lb_done_height_i(done_height[l*HEIGHT_W+:HEIGHT_W]),
        .lb_above_slot_o(above_slot[l*DEC_SLOT_W+:DEC_SLOT_W]),
        .pin_mask_i(pin_mask[l*DEC_SLOTS+:DEC_SLOTS]),
        .cw_valid_i(cw_valid[l]),
        .cw_desc_i(cw_desc[l*DLINE_W+:DLINE_W]),
        .cw_height_i(cw_height[l*HEIGHT_W+:HEIGHT_W]),
        .cw_slot_i(cw_slot[l*DEC_SLOT_W+:DEC_SLOT_W]),
        .cw_zero_i(cw_zero[l]),
        .cw_take_o(cw_take[l]),
        .lb_src_free_o(),
        .lb_src_slot_o(),
        .lb_src_busy_o(),
        .rdma_alloc_i(1'b0),
        .rdma_alloc_frame_i('0),
        .rdma_alloc_line_i('0),
        .rdma_alloc_last_i(1'b0),
        .rdma_alloc_offset_i('0),
        .rdma_alloc_container_i('0),
        .rdma_alloc_bits_i('0),
        .rdma_wr_en_i(1'b0),
        .rdma_wr_slot_i(1'b0),
        .rdma_wr_row_i('0),
        .rdma_wr_data_i('0),
        .lb_wb_valid_o(wb_valid[l]),
        .lb_wb_desc_o(wb_desc[l*DLINE_W+:DLINE_W]),
        .lb_wb_height_o(wb_height[l*HEIGHT_W+:HEIGHT_W]),
        .wdma_wb_take_i(wb_take[l]),
        .wdma_rd_req_i(rd_req[l]),
        .wdma_rd_word_i(rd_word),
        .lb_rd_gnt_o(rd_gnt[l]),
        .lb_rd_valid_o(rd_valid[l]),
        .lb_rd_data_o(rd_data[l*WB_WORD_W+:WB_WORD_W]),
        .wdma_wb_done_i(wb_done[l])
    );
  end

  fb_wdma #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .dec_cfg_i(dec_cfg),
      .dec_frame_start_i(dec_frame_start),
      .dec_frame_tag_i(dec_frame_tag),
      .lb_wb_valid_i(wb_valid),
      .lb_wb_desc_i(wb_desc),
      .lb_wb_height_i(wb_height),
      .wdma_wb_take_o(wb_take),
      .wdma_rd_req_o(rd_req),
      .wdma_rd_word_o(rd_word),
      .lb_rd_gnt_i(rd_gnt),
      .lb_rd_valid_i(rd_valid),
      .lb_rd_data_i(rd_data),
      .wdma_wb_done_o(wb_done),
      .lane_leave_i('0),
      .lane_leave_tag_i('0),
      .lane_start_i(lane_start),
      .lane_start_tag_i(lane_start_tag),
      .axi_awid_o(awid),
      .axi_awaddr_o(awaddr),
      .axi_awlen_o(awlen),
      .axi_awsize_o(awsize),
      .axi_awburst_o(awburst),
      .axi_awcache_o(awcache),
      .axi_awprot_o(awprot),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o(wdata),
      .axi_wstrb_o(wstrb),
      .axi_wlast_o(wlast),
      .axi_wvalid_o(wvalid),
      .axi_wready_i(wready),
      .axi_bid_i(bid),
      .axi_bresp_i(bresp),
      .axi_bvalid_i(bvalid),
      .axi_bready_o(bready),
      .evt_dec_line_o(evt_dec_line),
      .evt_dec_frame_o(evt_dec_frame),
      .evt_wr_err_o(evt_wr_err),
      .evt_conceal_o(evt_conceal),
      .wdma_busy_o(wdma_busy)
  );

  // settings
  int unsigned width;
  int unsigned height;
  int unsigned bits;
  int unsigned container;
  int unsigned stride;
  // frame f of a case takes tag (f + 1) mod 4, and its own destination, which is written into the copy of
  // its tag at its frame start
  localparam int FRAMES_MAX = 8;
  longint unsigned base_addr[FRAMES_MAX];
  longint unsigned plane_addr[FRAMES_MAX][1:2];
  int unsigned mode = 0;
  int unsigned latency_min = 20;
  int unsigned latency_max = 100;
  int unsigned ready_percent = 70;
  int unsigned error_percent = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned container_bits(input int unsigned c);
    case (c)
      0: return 8;
      1: return 10;
      2: return 12;
      default: return 16;
    endcase
  endfunction

  // component-lines of a line, and whether the descriptor can carry a component
  localparam bit DESC_HAS_COMP = (DLINE_W > DL_COLOR_BIT);

  function automatic int unsigned components();
    return (mode != 0) ? 3 : 1;
  endfunction

  function automatic int unsigned frame_tag(input int unsigned frame);
    return (frame + 1) % DEC_COPIES;
  endfunction

  function automatic longint unsigned plane_base(input int unsigned frame, input int unsigned comp);
    return (comp == 0) ? base_addr[frame] : plane_addr[frame][comp];
  endfunction

  // line descriptor as the decoder lane builds it
  function automatic logic [DLINE_W-1:0] line_desc(input bit concealed, input int unsigned y,
                                                  input int unsigned f, input int unsigned comp);
    logic [DLINE_W-1:0] d;
    d = '0;
    d[DL_TAG_LSB+:DEC_TAG_W] = frame_tag(f);
    d[DL_LINE_LSB+:LINE_W] = y[LINE_W-1:0];
    d[DL_WIDTH_LSB+:WIDTH_W] = width[WIDTH_W-1:0];
    d[DL_CONCEALED_BIT] = concealed;
    if (DESC_HAS_COMP) begin
      d[DL_COMP_LSB+:COMP_W] = comp[COMP_W-1:0];
      d[DL_COLOR_BIT] = (mode != 0);
    end
    return d;
  endfunction

  // reconstructed pixel of the test frames
  function automatic int unsigned pixel(input int unsigned frame, input int unsigned line,
                                        input int unsigned x, input int unsigned comp = 0);
    longint unsigned h;
    h = (longint'(frame) * 1000003 + longint'(line) * 7919 + x + longint'(comp) * 104729 +
         64'h9e3779b97f4a7c15) * 64'hbf58476d1ce4e5b9;
    h = h ^ (h >> 31);
    return int'(h[31:0]) & ((1 << bits) - 1);
  endfunction

  // expected byte of a destination line, packed independently of the design; each component-line
  // carries its own line and component, those it was concealed from (4 x line + component), or -1 for zeros
  int source_line[FRAMES_MAX][3][64][LANES];
  int unsigned conceal_percent = 0;

  function automatic logic [7:0] stored_byte(input int unsigned frame, input int unsigned line,
                                             input int unsigned index, input int unsigned comp);
    int unsigned cb;
    int unsigned sw;
    logic [7:0] value;
    cb = container_bits(container);
    sw = width / LANES;
    value = 0;
    for (int b = 0; b < 8; b++) begin
      int unsigned p;
      int unsigned x;
      int source;
      p = index * 8 + b;
      x = p / cb;
      source = source_line[frame][comp][line][x/sw];
      if (source >= 0) value[b] = (pixel(frame, source / 4, x, source % 4) >> (p % cb)) & 1;
    end
    return value;
  endfunction

  function automatic logic [DEC_CFG_W-1:0] make_cfg(input int unsigned frame);
    logic [DEC_CFG_W-1:0] c;
    c = '0;
    c[DC_CONTAINER_LSB+:CONTAINER_W] = container;
    c[DC_STRIDE_LSB+:STRIDE_W] = stride;
    c[DC_BASE_LSB+:ADDR_W] = base_addr[frame];
    c[DC_BASE1_LSB+:ADDR_W] = plane_addr[frame][1];
    c[DC_BASE2_LSB+:ADDR_W] = plane_addr[frame][2];
    return c;
  endfunction

  // decoder frame starts: frame f starts when its first lane reaches it, and not before frame f - 4,
  // which held the same tag, has ended; each lane then reports that it starts the frame
  int unsigned frames_started = 0;
  int unsigned frame_events = 0;
  bit [LANES-1:0] start_request = '0;

  initial begin
    dec_frame_start = 1'b0;
    dec_frame_tag = '0;
    forever begin
      @(negedge clk);
      dec_frame_start = 1'b0;
      if (rst_n && start_request != '0 && (frames_started < DEC_COPIES ||
                                             frame_events > frames_started - DEC_COPIES)) begin
        dec_frame_start = 1'b1;
        dec_frame_tag = frame_tag(frames_started);
        dec_cfg[frame_tag(frames_started)*DEC_CFG_W+:DEC_CFG_W] = make_cfg(frames_started);
        frames_started++;
      end
    end
  end

  // axi write memory
  logic [7:0] mem[longint unsigned];
  int unsigned written[longint unsigned];
  typedef struct {
    longint unsigned addr;
    int unsigned len;
  } burst_t;
  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
  } resp_t;
  burst_t aw_queue[$];
  resp_t b_queue[$];
  int unsigned w_beat = 0;
  int unsigned outstanding = 0;
  int unsigned outstanding_max = 0;
  int unsigned error_bursts = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= 2'b00;
      bid <= '0;
      aw_queue.delete();
      b_queue.delete();
      w_beat = 0;
      outstanding = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        if (awaddr[4:0] != 0 || awlen > 15 || awsize != 3'd5 || awburst != 2'b01 || awid != 0) begin
          $error("bad write burst addr %h len %0d", awaddr, awlen);
          errors++;
        end
        if ((awaddr % 4096) + (awlen + 1) * 32 > 4096) begin
          $error("write burst crosses 4 KB: addr %h len %0d", awaddr, awlen);
          errors++;
        end
        b.addr = awaddr;
        b.len  = awlen + 1;
        aw_queue.push_back(b);
        outstanding++;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
      end
      if (wvalid && wready) begin
        longint unsigned a;
        a = aw_queue[0].addr + 32 * w_beat;
        for (int k = 0; k < 32; k++) begin
          if (wstrb[k]) begin
            mem[a+k] = wdata[k*8+:8];
            if (written.exists(a + k)) written[a+k]++;
            else written[a+k] = 1;
          end
        end
        if (wlast != (w_beat == aw_queue[0].len - 1)) begin
          $error("wlast at beat %0d of %0d", w_beat, aw_queue[0].len);
          errors++;
        end
        if (w_beat == aw_queue[0].len - 1) begin
          resp_t r;
          r.due  = cycle + $urandom_range(latency_max, latency_min);
          r.resp = ($urandom_range(99, 0) < error_percent) ? 2'b10 : 2'b00;
          if (r.resp != 0) error_bursts++;
          b_queue.push_back(r);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      awready <= ($urandom_range(99, 0) < ready_percent);
      wready  <= (aw_queue.size() != 0) && ($urandom_range(99, 0) < ready_percent);
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        outstanding--;
      end
      if ((!bvalid || bready) && b_queue.size() != 0 && b_queue[0].due <= cycle && $urandom_range(
              99, 0
          ) < ready_percent) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
        void'(b_queue.pop_front());
      end
    end
  end

  // hand-over time: line done to its last data beat and to its write response
  longint unsigned done_time[LANES][$];
  longint unsigned data_sum = 0;
  longint unsigned data_max = 0;
  int unsigned data_lines = 0;
  longint unsigned data_first = 0;
  longint unsigned data_last = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (line_done[l]) begin
          if (data_lines == 0 && done_time[l].size() == 0) data_first = cycle;
          done_time[l].push_back(cycle);
        end
        if (wb_done[l] && done_time[l].size() != 0) begin
          longint unsigned d;
          d = cycle - done_time[l].pop_front();
          data_sum += d;
          data_lines++;
          data_last = cycle;
          if (d > data_max) data_max = d;
        end
      end
    end else begin
      for (int l = 0; l < LANES; l++) done_time[l].delete();
    end
  end

  // write dma reads that the line buffer refused
  int unsigned refused_reads = 0;
  always @(posedge clk) begin
    if (rst_n && ((rd_req & ~rd_gnt) != '0)) refused_reads++;
  end

  // events
  int unsigned line_events = 0;
  int unsigned conceal_events = 0;
  int unsigned error_events = 0;

  // a frame event only after every component-line of its frame has been written
  function automatic int unsigned frame_bytes_missing(input int unsigned f);
    int unsigned missing;
    int unsigned line_bytes;
    missing = 0;
    line_bytes = width * container_bits(container) / 8;
    for (int k = 0; k < components(); k++)
      for (int y = 0; y < height; y++)
        for (int i = 0; i < line_bytes; i++)
          if (!written.exists(plane_base(f, k) + longint'(y) * stride + i)) missing++;
    return missing;
  endfunction

  always @(posedge clk) begin
    if (rst_n && evt_dec_line) line_events++;
    if (rst_n && evt_dec_frame) begin
      int unsigned missing;
      missing = frame_bytes_missing(frame_events);
      if (missing != 0) begin
        $error("frame %0d ended with %0d bytes not yet written", frame_events, missing);
        errors++;
      end
    end
    if (rst_n && evt_dec_frame) frame_events++;
    if (rst_n && evt_conceal) conceal_events++;
    if (rst_n && evt_wr_err) error_events++;
  end

  // decoder lane stand-ins: take a slot, read the row above, write the line, hand it over
  int unsigned lines_done[LANES];
  int unsigned concealed_lines = 0;
  int unsigned frames;
  bit lanes_on = 1'b0;
  bit [LANES-1:0] lane_finished = '0;

  assign line_words = width / LANES / 8;

  for (genvar l = 0; l < LANES; l++) begin : g_producer
    initial begin
      bit first;
      bit immediate;
      int last_line;
      int last_frame;
      int last_comp;
      first = 1'b1;
      immediate = 1'b0;
      cw_valid[l] = 1'b0;
      pin_mask[l*DEC_SLOTS+:DEC_SLOTS] = '0;
      lane_start[l] = 1'b0;
      line_start[l] = 1'b0;
      word_ready[l] = 1'b0;
      wr_en[l] = 1'b0;
      line_done[l] = 1'b0;
      forever begin
        wait (lanes_on && !lane_finished[l]);
        @(negedge clk);
        first = 1'b1;
        immediate = 1'b0;
        last_line = -1;
        last_frame = -1;
        for (int f = 0; f < frames && rst_n; f++) begin
          start_request[l] = 1'b1;
          while (frames_started <= f && rst_n) @(negedge clk);
          start_request[l] = 1'b0;
          lane_start[l] = 1'b1;
          lane_start_tag[l*DEC_TAG_W+:DEC_TAG_W] = frame_tag(f);
          @(negedge clk);
          lane_start[l] = 1'b0;
          for (int yk = 0; yk < height * components() && rst_n; yk++) begin
            int unsigned sw;
            int unsigned w;
            int unsigned concealed;
            int unsigned y;
            int unsigned k;
            y = yk / components();
            k = yk % components();
            sw = width / LANES;
            source_line[f][k][y][l] = 4 * y + k;
            // a concealed line: a copy of the last line written in this frame, or zeros
            if ($urandom_range(99, 0) < conceal_percent) begin
              @(negedge clk);
              cw_valid[l] = 1'b1;
              cw_desc[l*DLINE_W+:DLINE_W] = line_desc(1'b1, y, f, k);
              cw_height[l*HEIGHT_W+:HEIGHT_W] = height;
              cw_zero[l] = (last_frame != f);
              cw_slot[l*DEC_SLOT_W+:DEC_SLOT_W] = above_slot[l*DEC_SLOT_W+:DEC_SLOT_W];
              if (last_frame == f) begin
                pin_mask[l*DEC_SLOTS+:DEC_SLOTS] = 1 << above_slot[l*DEC_SLOT_W+:DEC_SLOT_W];
                source_line[f][k][y][l] = source_line[f][last_comp][last_line][l];
              end else begin
                source_line[f][k][y][l] = -1;
              end
              do @(posedge clk); while (!cw_take[l] && rst_n);
              @(negedge clk);
              cw_valid[l] = 1'b0;
              pin_mask[l*DEC_SLOTS+:DEC_SLOTS] = '0;
              concealed_lines++;
              lines_done[l]++;
              immediate = 1'b1;
              continue;
            end
            // the next line may start in the cycle after line done
            if (!(immediate && line_valid[l])) begin
              while (!line_valid[l] && rst_n) @(posedge clk);
              if (!rst_n) break;
              @(negedge clk);
            end
            immediate = 1'b0;
            line_start[l] = 1'b1;
            @(negedge clk);
            line_start[l] = 1'b0;
            // row above, while the line is written in two masked halves
            w = 0;
            while (w < sw / 8 && rst_n) begin
              word_ready[l] = ($urandom_range(99, 0) < 80);
              wr_en[l] = 1'b1;
              wr_word[l*WORD_ADDR_W+:WORD_ADDR_W] = w;
              wr_mask[l*8+:8] = 8'h0f;
              for (int p = 0; p < 8; p++)
              wr_data[l*WORD_W+p*MAX_BITS+:MAX_BITS] = (p < 4) ?
                  pixel(f, y, l * sw + w * 8 + p, k) : {MAX_BITS{1'b1}};
              @(posedge clk);
              if (word_valid[l] && word_ready[l]) begin
                if (!first) begin
                  for (int p = 0; p < 8; p++) begin
                    if (word_above[l*WORD_W+p*MAX_BITS+:MAX_BITS] != pixel(
                            last_frame, last_line, l * sw + w * 8 + p, last_comp
                        )) begin
                      if (errors < 20)
                        $error("lane %0d line %0d: row above wrong at word %0d", l, y, w);
                      errors++;
                    end
                  end
                end
                w++;
              end
              @(negedge clk);
            end
            word_ready[l] = 1'b0;
            if (!rst_n) break;
            for (int i = 0; i < sw / 8 && rst_n; i++) begin
              wr_en[l] = 1'b1;
              wr_word[l*WORD_ADDR_W+:WORD_ADDR_W] = i;
              wr_mask[l*8+:8] = 8'hf0;
              for (int p = 0; p < 8; p++)
              wr_data[l*WORD_W+p*MAX_BITS+:MAX_BITS] = (p >= 4) ?
                  pixel(f, y, l * sw + i * 8 + p, k) : {MAX_BITS{1'b1}};
              @(negedge clk);
            end
            if (!rst_n) break;
            concealed = ($urandom_range(9, 0) == 0);
            if (concealed) concealed_lines++;
            wr_en[l] = 1'b0;
            line_done[l] = 1'b1;
            done_desc[l*DLINE_W+:DLINE_W] = line_desc(concealed[0], y, f, k);
            done_height[l*HEIGHT_W+:HEIGHT_W] = height;
            @(negedge clk);
            line_done[l] = 1'b0;
            first = 1'b0;
            last_line = y;
            last_frame = f;
            last_comp = k;
            lines_done[l]++;
            immediate = $urandom_range(1, 0);
            if (!immediate) repeat ($urandom_range(30, 0)) @(negedge clk);
          end
        end
        wr_en[l] = 1'b0;
        word_ready[l] = 1'b0;
        line_start[l] = 1'b0;
        line_done[l] = 1'b0;
        lane_finished[l] = 1'b1;
      end
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("FAIL: %s", what);
      errors++;
    end
  endtask

  task automatic run_case(input string name, input int unsigned c, input int unsigned b,
                          input int unsigned words, input int unsigned stride_extra,
                          input int unsigned nframes);
    int unsigned errors_before;
    int unsigned line_bytes;
    int unsigned t;
    errors_before = errors;
    container = c;
    bits = (b > MAX_BITS) ? MAX_BITS : b;
    width = words * 8 * LANES;
    height = 6;
    frames = nframes;
    line_bytes = width * container_bits(c) / 8;
    stride = ((line_bytes + 31) / 32) * 32 + stride_extra * 32;
    for (int f = 0; f < FRAMES_MAX; f++) begin
      base_addr[f] = 64'h4000_0000 + 64'h0100_0000 * f + 32 * $urandom_range(200, 0);
      plane_addr[f][1] = 64'h6000_0000 + 64'h0100_0000 * f + 32 * $urandom_range(300, 0);
      plane_addr[f][2] = 64'h7000_0fe0 + 64'h0100_0000 * f - 32 * $urandom_range(3, 0);
    end
    mem.delete();
    written.delete();
    for (int l = 0; l < LANES; l++) lines_done[l] = 0;
    concealed_lines = 0;
    line_events = 0;
    frame_events = 0;
    conceal_events = 0;
    error_events = 0;
    error_bursts = 0;
    frames_started = 0;
    lane_finished = '0;
    lanes_on = 1'b1;
    t = 0;
    while ((!(&lane_finished) || wdma_busy) && t < 400000) begin
      @(posedge clk);
      t++;
    end
    lanes_on = 1'b0;
    check(t < 400000, $sformatf("%s: finished in time", name));
    repeat (20) @(posedge clk);
    check(!wdma_busy, $sformatf("%s: idle at the end", name));
    check(line_events == nframes * height * LANES * components(), $sformatf(
          "%s: %0d line events", name, line_events));
    check(frame_events == nframes, $sformatf("%s: %0d frame events", name, frame_events));
    check(conceal_events == concealed_lines, $sformatf(
          "%s: %0d concealment events for %0d", name, conceal_events, concealed_lines));
    check(error_events == error_bursts, $sformatf(
          "%s: %0d error events for %0d", name, error_events, error_bursts));
    // every byte of every line once, nothing between lines
    for (int f = 0; f < nframes; f++) begin
      for (int yk = 0; yk < height * components(); yk++) begin
        longint unsigned a;
        int unsigned y;
        int unsigned k;
        y = yk / components();
        k = yk % components();
        a = plane_base(f, k) + longint'(y) * stride;
        for (int i = 0; i < stride; i++) begin
          if (i < line_bytes) begin
            if (!written.exists(a + i) || written[a+i] != 1) begin
              if (errors < 20)
                $error(
                    "%s: frame %0d line %0d byte %0d written %0d times",
                    name,
                    f,
                    y,
                    i,
                    written.exists(
                        a + i
                    ) ? written[a+i] : 0
                );
              errors++;
            end else if (mem[a+i] != stored_byte(f, y, i, k)) begin
              if (errors < 20)
                $error(
                    "%s: frame %0d line %0d comp %0d byte %0d is %h, expected %h",
                    name,
                    f,
                    y,
                    k,
                    i,
                    mem[a+i],
                    stored_byte(
                        f, y, i, k
                    )
                );
              errors++;
            end
          end else if (written.exists(a + i)) begin
            if (errors < 20)
              $error("%s: frame %0d line %0d byte %0d past the line written", name, f, y, i);
            errors++;
          end
        end
      end
    end
    check(written.size() == nframes * height * components() * line_bytes, $sformatf(
          "%s: %0d bytes written, expected %0d", name, written.size(),
          nframes * height * components() * line_bytes));
    if (errors == errors_before) $display("PASS %s", name);
    else $display("FAIL %s", name);
  endtask

  // reset in mid-traffic, then a line in the first cycle after it
  task automatic run_reset_case();
    int unsigned errors_before;
    int unsigned t;
    errors_before = errors;
    container = 3;
    bits = MAX_BITS;
    width = 60 * 8 * LANES;
    height = 6;
    frames = 2;
    stride = width * 2;
    for (int f = 0; f < FRAMES_MAX; f++) base_addr[f] = 64'h4000_0000 + 64'h0800_0000 * f;
    frames_started = 0;
    lane_finished = '0;
    lanes_on = 1'b1;
    t = 0;
    while (outstanding < 4 && t < 100000) begin
      @(posedge clk);
      t++;
    end
    check(outstanding >= 4, "reset: write bursts in flight when reset is asserted");
    @(negedge clk);
    rst_n = 1'b0;
    lanes_on = 1'b0;
    repeat (3) @(negedge clk);
    check(!awvalid && !wvalid && !bready && rd_req == '0, "reset: write port idle in reset");
    check(line_valid == '0, "reset: no line offered in reset");
    while (!(&lane_finished)) @(negedge clk);
    rst_n = 1'b1;
    if (errors == errors_before) $display("PASS reset in mid-traffic");
    else $display("FAIL reset in mid-traffic");
  endtask

  initial begin
    dec_cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    run_reset_case();
    run_case("container 8 full width", 0, 8, 60, 1, 2);
    run_case("container 10 full width", 1, 10, 60, 0, 2);
    run_case("container 12 full width", 2, 12, 60, 2, 2);
    run_case("container 16 full width", 3, 16, 60, 0, 2);
    run_case("container 16 at 12 bits", 3, 12, 23, 1, 2);
    run_case("container 10 narrow", 1, 9, 3, 1, 2);
    run_case("container 12 one word", 2, 12, 1, 0, 2);
    // more frames than tags: a tag is taken again once the frame four starts back has ended
    run_case("container 8 seven frames", 0, 8, 4, 0, 7);
    error_percent = 10;
    ready_percent = 40;
    run_case("container 12 with write errors", 2, 11, 37, 0, 2);
    error_percent = 0;
    latency_min = 1;
    latency_max = 3;
    ready_percent = 100;
    data_sum = 0;
    data_max = 0;
    data_lines = 0;
    run_case("container 16 fast memory", 3, 16, 60, 0, 2);
    $display("16-bit container, lanes faster than the write port: %0.1f cycles a stripe-line",
             real'(data_last - data_first) / real'(data_lines));
    run_case("container 8 fast memory", 0, 8, 60, 0, 2);
    // concealed lines meet the lanes' own reads on the line buffer port
    latency_min = 20;
    latency_max = 100;
    ready_percent = 90;
    conceal_percent = 30;
    run_case("container 16 with concealed lines", 3, 16, 60, 0, 2);
    run_case("container 12 narrow with concealed lines", 2, 12, 5, 1, 2);
    check(refused_reads != 0, "concealed line reads refused for a lane's own reads");
    conceal_percent = 0;

    // color frames: each component-line to its own plane, the frame ends with component 2
    if (COLOR != 0 && DESC_HAS_COMP) begin
      mode = 2;
      run_case("color container 16 full width", 3, 16, 60, 0, 2);
      run_case("color container 10 narrow", 1, 10, 3, 1, 2);
      conceal_percent = 30;
      run_case("color container 12 with concealed component-lines", 2, 12, 20, 0, 2);
      run_case("color container 8 six frames with concealed component-lines", 0, 8, 2, 1, 6);
      conceal_percent = 0;
      mode = 0;
      run_case("grayscale after color", 0, 8, 30, 0, 1);
    end else begin
      $display("NOTE color cases not run: COLOR %0d, line descriptor of %0d bits", COLOR, DLINE_W);
    end
    $display("outstanding bursts at most %0d", outstanding_max);
    check(outstanding_max <= 8, "at most 8 write bursts outstanding");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #100ms;
    $error("watchdog");
    $finish;
  end

endmodule
