`timescale 1ns / 100ps

module tb_fb_rdma;

  parameter int LANES = 8;
  parameter int MAX_BITS = 16;
  parameter int ADDR_W = 32;
  parameter int COLOR = 1;

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  logic clk = 1'b0;
  logic rst_n;
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end
  always #5 clk = !clk;

  // dut signals
  logic lines_ready;
  logic frame_start;
  logic enc_en;
  logic enc_start;
  logic enc_cfg_ok;
  logic [2*ENC_CFG_W-1:0] enc_cfg;
  logic [HEIGHT_W-1:0] enc_height;
  logic rdma_frame_start;
  logic rdma_frame_parity;
  logic enc_busy;
  logic evt_sync_err;
  logic evt_rd_err;
  logic evt_cfg_err;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [LANES-1:0] src_free;
  logic [LANES-1:0] src_slot;
  logic [LANES-1:0] src_busy;
  logic [LANES-1:0] alloc;
  logic [FRAME_W-1:0] alloc_frame;
  logic [LINE_W-1:0] alloc_line;
  logic [COMP_W-1:0] alloc_comp;
  logic alloc_last;
  logic [LANES*BEAT_OFFSET_W-1:0] alloc_offset;
  logic [CONTAINER_W-1:0] alloc_container;
  logic [BITS_W-1:0] alloc_bits;
  logic [LANES-1:0] wr_en;
  logic wr_slot;
  logic [SLOT_ROW_W-1:0] wr_row;
  logic [AXI_DATA_W-1:0] wr_data;

  // lane side
  logic [LANES-1:0] line_valid;
  logic [LANES*FRAME_W-1:0] line_frame;
  logic [LANES*LINE_W-1:0] line_num;
  logic [LANES-1:0] line_last;
  logic [LANES-1:0] line_start;
  logic [WORD_ADDR_W:0] line_words;
  logic [LANES-1:0] word_valid;
  logic [LANES-1:0] word_ready;
  logic [LANES*WORD_W-1:0] word_src;
  logic [LANES*WORD_W-1:0] word_above;
  logic [LANES-1:0] word_last;
  logic [LANES-1:0] line_done;
  logic [LANES-1:0] rec_en;
  logic [LANES*WORD_ADDR_W-1:0] rec_word;
  logic [LANES*WORD_W-1:0] rec_data;

  fb_rdma #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .lines_ready_i(lines_ready),
      .frame_start_i(frame_start),
      .enc_en_i(enc_en),
      .enc_start_i(enc_start),
      .enc_cfg_ok_i(enc_cfg_ok),
      .enc_cfg_i(enc_cfg),
      .enc_height_i(enc_height),
      .rdma_frame_start_o(rdma_frame_start),
      .rdma_frame_parity_o(rdma_frame_parity),
      .enc_busy_o(enc_busy),
      .evt_sync_err_o(evt_sync_err),
      .evt_rd_err_o(evt_rd_err),
      .evt_cfg_err_o(evt_cfg_err),
      .axi_arid_o(arid),
      .axi_araddr_o(araddr),
      .axi_arlen_o(arlen),
      .axi_arsize_o(arsize),
      .axi_arburst_o(arburst),
      .axi_arcache_o(arcache),
      .axi_arprot_o(arprot),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i(rid),
      .axi_rdata_i(rdata),
      .axi_rresp_i(rresp),
      .axi_rlast_i(rlast),
      .axi_rvalid_i(rvalid),
      .axi_rready_o(rready),
      .lb_src_free_i(src_free),
      .lb_src_slot_i(src_slot),
      .lb_src_busy_i(src_busy),
      .rdma_alloc_o(alloc),
      .rdma_alloc_frame_o(alloc_frame),
      .rdma_alloc_line_o(alloc_line),
      .rdma_alloc_comp_o(alloc_comp),
      .rdma_alloc_last_o(alloc_last),
      .rdma_alloc_offset_o(alloc_offset),
      .rdma_alloc_container_o(alloc_container),
      .rdma_alloc_bits_o(alloc_bits),
      .rdma_wr_en_o(wr_en),
      .rdma_wr_slot_o(wr_slot),
      .rdma_wr_row_o(wr_row),
      .rdma_wr_data_o(wr_data)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    fb_linebuf #(
        .LANES(LANES),
        .MAX_BITS(MAX_BITS),
        .DECODER(0)
    ) u_lb (
        .clk_i(clk),
        .rst_ni(rst_n),
        .lb_line_valid_o(line_valid[l]),
        .lb_line_frame_o(line_frame[l*FRAME_W+:FRAME_W]),
        .lb_line_num_o(line_num[l*LINE_W+:LINE_W]),
        .lb_line_last_o(line_last[l]),
        .lb_line_start_i(line_start[l]),
        .lb_line_words_i(line_words),
        .lb_line_comp_i(2'd0),
        .lb_line_xform_i(1'b0),
        .lb_word_valid_o(word_valid[l]),
        .lb_word_ready_i(word_ready[l]),
        .lb_word_src_o(word_src[l*WORD_W+:WORD_W]),
        .lb_word_above_o(word_above[l*WORD_W+:WORD_W]),
        .lb_word_last_o(word_last[l]),
        .lb_wr_en_i(rec_en[l]),
        .lb_wr_word_i(rec_word[l*WORD_ADDR_W+:WORD_ADDR_W]),
        .lb_wr_mask_i(8'hff),
        .lb_wr_data_i(rec_data[l*WORD_W+:WORD_W]),
        .lb_line_done_i(line_done[l]),
        .lb_line_abort_i(1'b0),
        .lb_done_desc_i('0),
        .lb_done_height_i('0),
        .lb_above_slot_o(),
        .pin_mask_i('0),
        .cw_valid_i(1'b0),
        .cw_desc_i('0),
        .cw_height_i('0),
        .cw_slot_i('0),
        .cw_zero_i(1'b0),
        .cw_take_o(),
        .lb_src_free_o(src_free[l]),
        .lb_src_slot_o(src_slot[l]),
        .lb_src_busy_o(src_busy[l]),
        .rdma_alloc_i(alloc[l]),
        .rdma_alloc_frame_i(alloc_frame),
        .rdma_alloc_line_i(alloc_line),
        .rdma_alloc_last_i(alloc_last),
        .rdma_alloc_offset_i(alloc_offset[l*BEAT_OFFSET_W+:BEAT_OFFSET_W]),
        .rdma_alloc_container_i(alloc_container),
        .rdma_alloc_bits_i(alloc_bits),
        .rdma_wr_en_i(wr_en[l]),
        .rdma_wr_slot_i(wr_slot),
        .rdma_wr_row_i(wr_row),
        .rdma_wr_data_i(wr_data),
        .lb_wb_valid_o(),
        .lb_wb_desc_o(),
        .lb_wb_height_o(),
        .wdma_wb_take_i(1'b0),
        .wdma_rd_req_i(1'b0),
        .wdma_rd_word_i('0),
        .lb_rd_gnt_o(),
        .lb_rd_valid_o(),
        .lb_rd_data_o(),
        .wdma_wb_done_i(1'b0)
    );
  end

  // source memory: every byte is a fixed function of its address
  function automatic logic [7:0] mem_byte(input longint unsigned addr);
    longint unsigned h;
    h = (addr + 64'h9e3779b97f4a7c15) * 64'hbf58476d1ce4e5b9;
    h = h ^ (h >> 29);
    return h[7:0];
  endfunction

  // test settings
  int unsigned width;
  int unsigned height;
  int unsigned bits;
  int unsigned container;
  int unsigned stride;
  longint unsigned base_addr[2];
  longint unsigned plane_addr[2][1:2];
  int unsigned mode = 0;
  int unsigned frames;
  int unsigned latency_min = 20;
  int unsigned latency_max = 100;
  int unsigned arready_percent = 70;
  int unsigned rgap_percent = 20;
  int unsigned ready_percent = 80;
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

  // component-lines of a line in the frame's mode; frame_modes, when given, sets the mode of each frame
  int unsigned frame_modes[$];

  function automatic int unsigned components();
    return (mode != 0) ? 3 : 1;
  endfunction

  function automatic int unsigned mode_of(input int unsigned frame);
    return (frame < frame_modes.size()) ? frame_modes[frame] : mode;
  endfunction

  function automatic int unsigned components_of(input int unsigned frame);
    return (mode_of(frame) != 0) ? 3 : 1;
  endfunction

  // expected pixel, read from the byte image independently of the design
  function automatic int unsigned pixel(input int unsigned frame, input int unsigned line,
                                        input int unsigned x, input int unsigned comp = 0);
    int unsigned cb;
    longint unsigned bit_pos;
    longint unsigned line_addr;
    int unsigned value;
    cb = container_bits(container);
    line_addr = ((comp == 0) ? base_addr[frame%2] : plane_addr[frame%2][comp]) + longint'(line) * stride;
    bit_pos = longint'(x) * cb;
    value = 0;
    for (int b = 0; b < cb; b++) begin
      longint unsigned p;
      p = bit_pos + b;
      value |= ((mem_byte(line_addr + p / 8) >> (p % 8)) & 1) << b;
    end
    return value & ((1 << bits) - 1);
  endfunction

  // FRAME_SIZE.HEIGHT as software holds it, and the HEIGHT that each frame took at its frame start
  int unsigned frame_heights[$];

  assign enc_height = height[HEIGHT_W-1:0];

  function automatic int unsigned height_of(input int unsigned frame);
    return (frame < frame_heights.size()) ? frame_heights[frame] : height;
  endfunction

  // configuration copies, applied the cycle after a frame start
  logic [ENC_CFG_W-1:0] cfg_pending;

  function automatic logic [ENC_CFG_W-1:0] make_cfg(input int unsigned parity,
                                                   input int unsigned frame_mode);
    logic [ENC_CFG_W-1:0] c;
    c = '0;
    c[EC_WIDTH_LSB+:WIDTH_W] = width;
    c[EC_HEIGHT_LSB+:HEIGHT_W] = height;
    c[EC_BITS_LSB+:BITS_W] = bits;
    c[EC_CONTAINER_LSB+:CONTAINER_W] = container;
    c[EC_STRIDE_LSB+:STRIDE_W] = stride;
    c[EC_BASE_LSB+:ADDR_W] = base_addr[parity];
    c[EC_MODE_LSB+:MODE_W] = frame_mode;
    c[EC_BASE1_LSB+:ADDR_W] = plane_addr[parity][1];
    c[EC_BASE2_LSB+:ADDR_W] = plane_addr[parity][2];
    return c;
  endfunction

  int unsigned frame_starts = 0;
  int unsigned sync_errors = 0;
  int unsigned cfg_errors = 0;
  int unsigned rd_errors = 0;
  int unsigned parity_expected;
  int unsigned setup_starts = 0;
  bit [4:0] setup_start_cycles = '0;

  always @(posedge clk) begin
    if (rst_n && rdma_frame_start) begin
      enc_cfg[rdma_frame_parity*ENC_CFG_W+:ENC_CFG_W] <= make_cfg(rdma_frame_parity, mode_of(frame_starts));
      if (rdma_frame_parity != frame_starts % 2) begin
        $error("frame %0d started with parity %0d", frame_starts, rdma_frame_parity);
        errors++;
      end
      frame_heights.push_back(height);
      frame_starts++;
    end
    if (rst_n && evt_sync_err) sync_errors++;
    if (rst_n && evt_cfg_err) cfg_errors++;
    if (rst_n && evt_rd_err) rd_errors++;
    // frame starts seen by the line sequence in the setup cycles of a frame
    if (rst_n && dut.u_seq.state_q == 3'd2 && dut.u_seq.line_pulse_q && dut.u_seq.frame_pulse_q) begin
      setup_starts++;
      setup_start_cycles[dut.u_seq.setup_count_q] = 1'b1;
    end
  end

  // axi read memory with latency, ready gaps and error injection
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    longint unsigned due;
    bit error;
  } burst_t;
  burst_t bursts[$];
  int unsigned beat_index = 0;
  int unsigned outstanding = 0;
  int unsigned outstanding_max = 0;
  int unsigned error_bursts = 0;
  int unsigned beats_total = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= 2'b00;
      rid <= '0;
      rdata <= '0;
      bursts.delete();
      beat_index  = 0;
      outstanding = 0;
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        if (araddr[4:0] != 0 || arlen > 15 || arsize != 3'd5 || arburst != 2'b01 || arid != 0) begin
          $error("bad read burst addr %h len %0d", araddr, arlen);
          errors++;
        end
        if ((araddr % 4096) + (arlen + 1) * 32 > 4096) begin
          $error("read burst crosses 4 KB: addr %h len %0d", araddr, arlen);
          errors++;
        end
        b.addr  = araddr;
        b.len   = arlen + 1;
        b.due   = cycle + $urandom_range(latency_max, latency_min);
        b.error = ($urandom_range(99, 0) < error_percent);
        if (b.error) error_bursts++;
        bursts.push_back(b);
        outstanding++;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
      end
      arready <= ($urandom_range(99, 0) < arready_percent);
      if (rvalid && !rready) begin
        $error("rready low while data is offered");
        errors++;
      end
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (bursts.size() != 0 && bursts[0].due <= cycle && $urandom_range(
                99, 0
            ) >= rgap_percent) begin
          longint unsigned a;
          a = bursts[0].addr + 32 * beat_index;
          for (int k = 0; k < 32; k++) rdata[k*8+:8] <= mem_byte(a + k);
          rvalid <= 1'b1;
          rresp  <= (bursts[0].error && beat_index == bursts[0].len - 1) ? 2'b10 : 2'b00;
          rlast  <= (beat_index == bursts[0].len - 1);
          beats_total++;
          if (beat_index == bursts[0].len - 1) begin
            beat_index = 0;
            void'(bursts.pop_front());
            outstanding--;
          end else begin
            beat_index++;
          end
        end
      end
    end
  end

  // landing rate
  bit measure_on = 1'b0;
  longint unsigned measure_first;
  longint unsigned measure_last;
  int unsigned measure_beats;

  always @(posedge clk) begin
    if (measure_on && rvalid && rready) begin
      if (measure_beats == 0) measure_first = cycle;
      measure_last = cycle;
      measure_beats++;
    end
  end

  // pulse to read address, lines other than a frame's first
  bit latency_on = 1'b0;
  bit latency_armed = 1'b0;
  longint unsigned latency_start;
  longint unsigned pulse_latency_max = 0;
  logic arvalid_q;

  always @(posedge clk) begin
    arvalid_q <= arvalid;
    if (latency_on && lines_ready && !frame_start) begin
      latency_armed = 1'b1;
      latency_start = cycle;
    end else if (latency_armed && arvalid && !arvalid_q) begin
      latency_armed = 1'b0;
      if (cycle - latency_start > pulse_latency_max) pulse_latency_max = cycle - latency_start;
    end
  end

  // lane consumers
  int unsigned lines_seen[LANES];
  int unsigned words_checked = 0;
  int unsigned lane_frame[LANES];
  int unsigned lane_line[LANES];
  int unsigned lane_comp[LANES];
  bit consumers_on = 1'b0;
  bit have_above[LANES];
  int unsigned above_frame[LANES];
  int unsigned above_line[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_consumer
    initial begin
      bit immediate;
      immediate = 1'b0;
      line_start[l] = 1'b0;
      word_ready[l] = 1'b0;
      line_done[l] = 1'b0;
      rec_en[l] = 1'b0;
      forever begin
        if (!immediate) @(negedge clk);
        immediate = 1'b0;
        if (consumers_on && line_valid[l] && rst_n) begin
          int unsigned f;
          int unsigned y;
          int unsigned k;
          bit last;
          int unsigned sw;
          int unsigned w;
          bit taken;
          logic [WORD_W-1:0] src;
          logic [WORD_W-1:0] above;
          f = lane_frame[l];
          y = lane_line[l];
          k = lane_comp[l];
          last = (y == height_of(f) - 1) && (k == components_of(f) - 1);
          if (line_frame[l*FRAME_W+:FRAME_W] != f[FRAME_W-1:0] ||
              line_num[l*LINE_W+:LINE_W] != y[LINE_W-1:0] || line_last[l] != last) begin
            $error("lane %0d: line tag frame %0d line %0d last %0d, expected %0d %0d %0d", l,
                   line_frame[l*FRAME_W+:FRAME_W], line_num[l*LINE_W+:LINE_W], line_last[l], f, y,
                   last);
            errors++;
          end
          sw = width / LANES;
          line_start[l] = 1'b1;
          @(negedge clk);
          line_start[l] = 1'b0;
          w = 0;
          while (w < sw / 8 && rst_n) begin
            word_ready[l] = ($urandom_range(99, 0) < ready_percent);
            @(posedge clk);
            taken = word_valid[l] && word_ready[l];
            src   = word_src[l*WORD_W+:WORD_W];
            above = word_above[l*WORD_W+:WORD_W];
            if (taken && word_last[l] != (w == sw / 8 - 1)) begin
              $error("lane %0d: last flag wrong at word %0d", l, w);
              errors++;
            end
            @(negedge clk);
            rec_en[l] = 1'b0;
            if (taken) begin
              for (int p = 0; p < 8; p++) begin
                int unsigned expected;
                expected = pixel(f, y, l * sw + w * 8 + p, k);
                if (src[p*MAX_BITS+:MAX_BITS] != expected) begin
                  if (errors < 20)
                    $error(
                        "lane %0d frame %0d line %0d comp %0d x %0d: pixel %h, expected %h",
                        l,
                        f,
                        y,
                        k,
                        w * 8 + p,
                        src[p*MAX_BITS+:MAX_BITS],
                        expected
                    );
                  errors++;
                end
                if (have_above[l] && above[p*MAX_BITS+:MAX_BITS] != pixel(
                        above_frame[l], above_line[l], l * sw + w * 8 + p
                    )) begin
                  if (errors < 20)
                    $error(
                        "lane %0d frame %0d line %0d x %0d: row above %h, expected %h",
                        l,
                        f,
                        y,
                        w * 8 + p,
                        above[p*MAX_BITS+:MAX_BITS],
                        pixel(
                            above_frame[l], above_line[l], l * sw + w * 8 + p
                        )
                    );
                  errors++;
                end
              end
              // the line is reconstructed as its source, as at NEAR 0
              rec_en[l] = 1'b1;
              rec_word[l*WORD_ADDR_W+:WORD_ADDR_W] = w;
              rec_data[l*WORD_W+:WORD_W] = src;
              words_checked++;
              w++;
            end
          end
          word_ready[l] = 1'b0;
          if (!rst_n) begin
            rec_en[l] = 1'b0;
            continue;
          end
          // the last write may share its cycle with the line done
          repeat ($urandom_range(
              2, 0
          )) begin
            @(negedge clk);
            rec_en[l] = 1'b0;
          end
          line_done[l] = 1'b1;
          @(negedge clk);
          line_done[l] = 1'b0;
          rec_en[l] = 1'b0;
          lines_seen[l]++;
          // the row above of a component-line belongs to the line buffer's color rows, not checked here
          have_above[l]  = (components_of(f) == 1);
          above_frame[l] = f;
          above_line[l]  = y;
          if (k + 1 < components_of(f)) begin
            lane_comp[l] = k + 1;
          end else if (y == height_of(f) - 1) begin
            lane_comp[l]  = 0;
            lane_line[l]  = 0;
            lane_frame[l] = f + 1;
          end else begin
            lane_comp[l] = 0;
            lane_line[l] = y + 1;
          end
          // the next line may start in the cycle after line done
          immediate = $urandom_range(1, 0);
        end
      end
    end
  end

  assign line_words = (width / LANES / 8);

  // source pacing
  task automatic pace_frame(input int unsigned lines, input int unsigned gap);
    @(negedge clk);
    pace_frame_now(lines, gap);
  endtask

  // called at a negedge, which drives the first pulse
  task automatic pace_frame_now(input int unsigned lines, input int unsigned gap);
    for (int y = 0; y < lines; y++) begin
      if (y != 0) @(negedge clk);
      lines_ready = 1'b1;
      frame_start = (y == 0);
      repeat (gap) begin
        @(negedge clk);
        lines_ready = 1'b0;
        frame_start = 1'b0;
      end
    end
    @(negedge clk);
    lines_ready = 1'b0;
    frame_start = 1'b0;
  endtask

  // pulses in consecutive cycles: the given number of lines of each frame, each frame from its frame start
  task automatic pace_burst(input int unsigned counts[$]);
    @(negedge clk);
    foreach (counts[f]) begin
      for (int y = 0; y < counts[f]; y++) begin
        lines_ready = 1'b1;
        frame_start = (y == 0);
        @(negedge clk);
      end
    end
    lines_ready = 1'b0;
    frame_start = 1'b0;
  endtask

  // a lone frame start, the line 0 pulse of a frame whose other pulses do not follow
  task automatic pace_frame_start();
    @(negedge clk);
    lines_ready = 1'b1;
    frame_start = 1'b1;
    @(negedge clk);
    lines_ready = 1'b0;
    frame_start = 1'b0;
  endtask

  // the negedge before the frame credited ahead begins
  task automatic wait_next_frame_setup();
    do @(negedge clk);
    while (!(dut.u_seq.state_q == 3'd3 && !dut.u_seq.more_lines && dut.u_seq.issue_idle_i &&
             dut.u_seq.ahead_q != 0 && !dut.u_seq.drop_q && enc_en));
  endtask

  task automatic wait_lines(input int unsigned total, input int unsigned limit);
    int unsigned t;
    t = 0;
    while (t < limit) begin
      bit all;
      all = 1'b1;
      for (int l = 0; l < LANES; l++) if (lines_seen[l] < total) all = 1'b0;
      if (all) break;
      @(posedge clk);
      t++;
    end
    if (t >= limit) begin
      for (int l = 0; l < LANES; l++)
      $display(
          "lane %0d: %0d lines, valid %0d free %0d", l, lines_seen[l], line_valid[l], src_free[l]
      );
      $display("seq state %0d issued %0d received %0d, outstanding %0d", dut.u_seq.state_q,
               dut.u_seq.issued_q, dut.u_seq.received_q, outstanding);
      $error("time-out waiting for %0d lines a lane", total);
      errors++;
    end
  endtask

  task automatic reset_counts();
    for (int l = 0; l < LANES; l++) begin
      have_above[l] = 1'b0;
      lines_seen[l] = 0;
      lane_frame[l] = 0;
      lane_line[l]  = 0;
      lane_comp[l]  = 0;
    end
    frame_starts = 0;
    frame_heights.delete();
    sync_errors = 0;
    cfg_errors = 0;
    rd_errors = 0;
    error_bursts = 0;
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("FAIL: %s", what);
      errors++;
    end
  endtask

  task automatic stop_and_idle();
    enc_en <= 1'b0;
    repeat (10) @(posedge clk);
    for (int t = 0; t < 100000 && enc_busy; t++) @(posedge clk);
    check(!enc_busy, "busy falls after the enable is cleared");
  endtask

  task automatic run_case_setup(input int unsigned c, input int unsigned b,
                                input int unsigned words, input int unsigned stride_extra);
    container = c;
    bits = (b > MAX_BITS) ? MAX_BITS : b;
    width = words * 8 * LANES;
    height = 8;
    stride = ((width * container_bits(c) / 8 + 31) / 32) * 32 + stride_extra * 32;
    base_addr[0] = 64'h8000_0000 + 32 * $urandom_range(200, 0);
    base_addr[1] = 64'h9000_0fe0 - 32 * $urandom_range(3, 0);
    set_planes();
    reset_counts();
  endtask

  // planes 1 and 2 away from plane 0 and from each other, one of them next to a 4 KB boundary
  task automatic set_planes();
    for (int parity = 0; parity < 2; parity++) begin
      plane_addr[parity][1] = 64'hA000_0000 + 64'h0100_0000 * parity + 32 * $urandom_range(500, 0);
      plane_addr[parity][2] = 64'hB000_0fe0 + 64'h0100_0000 * parity - 32 * $urandom_range(3, 0);
    end
  endtask

  // one configuration: several frames, each line checked pixel by pixel
  task automatic run_case(input string name, input int unsigned c, input int unsigned b,
                          input int unsigned words, input int unsigned stride_extra,
                          input int unsigned nframes, input int unsigned gap);
    int unsigned errors_before;
    errors_before = errors;
    container = c;
    bits = (b > MAX_BITS) ? MAX_BITS : b;
    width = words * 8 * LANES;
    height = 8;
    stride = ((width * container_bits(c) / 8 + 31) / 32) * 32 + stride_extra * 32;
    base_addr[0] = 64'h8000_0000 + 32 * $urandom_range(200, 0);
    base_addr[1] = 64'h9000_0fe0 - 32 * $urandom_range(3, 0);
    set_planes();
    reset_counts();
    enc_cfg_ok <= 1'b1;
    enc_en <= 1'b1;
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
    for (int f = 0; f < nframes; f++) pace_frame(height, gap);
    wait_lines(nframes * height * components(), 200000);
    stop_and_idle();
    check(frame_starts == nframes, $sformatf("%s: %0d frame starts", name, frame_starts));
    check(sync_errors == 0, $sformatf("%s: no sync error", name));
    check(rd_errors == error_bursts, $sformatf(
          "%s: %0d read error events for %0d bursts", name, rd_errors, error_bursts));
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == nframes * height * components(), $sformatf(
            "%s: lane %0d component-lines %0d", name, l, lines_seen[l]));
    if (errors == errors_before) $display("PASS %s", name);
    else $display("FAIL %s", name);
  endtask

  // grayscale and color frames back to back in one enable, each with its own mode
  task automatic run_mixed_case();
    int unsigned errors_before;
    int unsigned total;
    int unsigned late_delay;
    errors_before = errors;
    late_delay = $urandom_range(4, 1);
    setup_starts = 0;
    setup_start_cycles = '0;
    frame_modes = '{0, 2, 1, 0, 2, 0};
    run_case_setup(3, 16, 12, 0);
    enc_cfg_ok <= 1'b1;
    enc_en <= 1'b1;
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
    total = 0;
    // an odd frame waits until the frame before it has begun and then sends all its lines at once, ahead
    // of the fetch; the even frame after it starts in a setup cycle of that odd frame, the first time in
    // its first cycle
    foreach (frame_modes[f]) begin
      if (f % 2 == 1) begin
        while (frame_starts < f) @(posedge clk);
        pace_frame(height, 1);
      end else if (f != 0) begin
        wait_next_frame_setup();
        check(frame_starts == f - 1, $sformatf(
              "mixed: frame %0d is sent in the setup of frame %0d, not %0d", f, f - 1, frame_starts - 1));
        repeat ((f == 2) ? 0 : late_delay) @(negedge clk);
        pace_frame_now(height, 10 * components_of(f));
      end else begin
        repeat (10) @(posedge clk);
        pace_frame(height, 10 * components_of(f));
      end
      total += height * components_of(f);
    end
    wait_lines(total, 400000);
    stop_and_idle();
    check(frame_starts == frame_modes.size(), $sformatf("mixed: %0d frame starts", frame_starts));
    check(sync_errors == 0, $sformatf("mixed: %0d sync errors", sync_errors));
    check(setup_starts >= 2 && setup_start_cycles[0] && setup_start_cycles[late_delay], $sformatf(
          "mixed: frame starts in setup cycles %b", setup_start_cycles));
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == total, $sformatf(
            "mixed: lane %0d component-lines %0d of %0d", l, lines_seen[l], total));
    frame_modes.delete();
    if (errors == errors_before) $display("PASS grayscale and color frames in one enable");
    else $display("FAIL grayscale and color frames in one enable");
  endtask

  // early frame start: the old frame finishes, the next frame start after it begins a frame
  task automatic run_sync_case();
    int unsigned errors_before;
    errors_before = errors;
    container = 3;
    bits = MAX_BITS;
    width = 8 * 8 * LANES;
    height = 8;
    stride = width * 2;
    base_addr[0] = 64'h8000_0000;
    base_addr[1] = 64'h8100_0000;
    set_planes();
    reset_counts();
    enc_en <= 1'b1;
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
    pace_frame(3, 20 * components());
    pace_frame(height, 20);
    // the old frame is still being fetched: this frame is discarded too
    pace_frame(height, 20);
    repeat (5000) @(posedge clk);
    pace_frame(height, 20);
    wait_lines(2 * height * components(), 200000);
    stop_and_idle();
    check(sync_errors == 1, $sformatf("sync: %0d sync errors", sync_errors));
    check(frame_starts == 2, $sformatf("sync: %0d frame starts", frame_starts));
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == 2 * height * components(), $sformatf(
            "sync: lane %0d component-lines %0d", l, lines_seen[l]));
    if (errors == errors_before) $display("PASS early frame start, mode %0d", mode);
    else $display("FAIL early frame start, mode %0d", mode);
  endtask

  task automatic start_encoder(input bit from_idle);
    enc_cfg_ok <= 1'b1;
    enc_en <= 1'b1;
    enc_start <= from_idle;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
  endtask

  task automatic finish_case(input string name, input int unsigned errors_before, input int unsigned nframes,
                             input int unsigned total, input int unsigned syncs);
    check(frame_starts == nframes, $sformatf("%s: %0d frame starts, expected %0d", name, frame_starts, nframes));
    check(sync_errors == syncs, $sformatf("%s: %0d sync errors, expected %0d", name, sync_errors, syncs));
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == total, $sformatf(
            "%s: lane %0d component-lines %0d of %0d", name, l, lines_seen[l], total));
    if (errors == errors_before) $display("PASS %s", name);
    else $display("FAIL %s", name);
  endtask

  // a source three frames ahead: every frame start after the HEIGHT pulses of its frame, all in
  // consecutive cycles, so every frame is credited and none is a sync error
  task automatic run_ahead_case();
    int unsigned errors_before;
    errors_before = errors;
    run_case_setup(3, 16, 12, 0);
    start_encoder(1'b1);
    pace_burst('{height, height, height});
    check(frame_starts == 1, $sformatf("ahead: %0d frames begun while the source was ahead", frame_starts));
    wait_lines(3 * height * components(), 200000);
    repeat (200) @(posedge clk);
    stop_and_idle();
    finish_case($sformatf("source ahead by two frames, mode %0d", mode), errors_before, 3,
                3 * height * components(), 0);
  endtask

  // a frame start after k pulses of a frame not yet begun: that frame is finished with its other lines
  // taken as ready, pulses are discarded until its last line has been fetched, and the encoder starts again
  // at the next frame start
  task automatic run_behind_case(input int unsigned k);
    int unsigned errors_before;
    int unsigned counts[$];
    errors_before = errors;
    run_case_setup(0, 8, 20, 0);
    start_encoder(1'b1);
    pace_burst('{height});
    while (!(arvalid && arready)) @(posedge clk);
    counts = '{k, 1};
    // a whole frame after the early frame start, still ahead of the fetch, is discarded too
    counts.push_back(height);
    pace_burst(counts);
    check(frame_starts == 1, $sformatf("behind k %0d: %0d frames begun while the source was ahead", k,
                                       frame_starts));
    wait_lines(2 * height * components(), 200000);
    repeat (500) @(posedge clk);
    check(frame_starts == 2, $sformatf("behind k %0d: %0d frame starts before the restart", k, frame_starts));
    pace_frame(height, 3);
    wait_lines(3 * height * components(), 200000);
    stop_and_idle();
    finish_case($sformatf("early frame start for a frame not yet begun, k %0d", k), errors_before, 3,
                3 * height * components(), 1);
  endtask

  // a frame start that would credit a fourth frame ahead is a sync error; the three credited frames are
  // finished, and the encoder starts again at the next frame start
  task automatic run_overflow_case();
    int unsigned errors_before;
    errors_before = errors;
    run_case_setup(0, 8, 20, 0);
    start_encoder(1'b1);
    pace_burst('{height, height, height, height, height, height});
    check(frame_starts == 1, $sformatf("overflow: %0d frames begun while the source was ahead", frame_starts));
    wait_lines(4 * height * components(), 200000);
    repeat (500) @(posedge clk);
    check(frame_starts == 4, $sformatf("overflow: %0d frame starts before the restart", frame_starts));
    pace_frame(height, 3);
    wait_lines(5 * height * components(), 200000);
    stop_and_idle();
    finish_case("three frames credited ahead, then one more", errors_before, 5, 5 * height * components(), 1);
  endtask

  // a frame not yet begun is judged against the HEIGHT register: 8 pulses are early for a HEIGHT of 12,
  // though the frame being fetched has 8 lines; the early frame then takes HEIGHT 12 with 4 lines taken as
  // ready
  task automatic run_height_case();
    int unsigned errors_before;
    errors_before = errors;
    run_case_setup(0, 8, 20, 0);
    start_encoder(1'b1);
    pace_burst('{height});
    check(frame_starts == 1, "height: the first frame has begun");
    height = 12;
    pace_burst('{8, 1});
    check(frame_starts == 1, $sformatf("height: %0d frames begun while the source was ahead", frame_starts));
    wait_lines((8 + 12) * components(), 200000);
    repeat (500) @(posedge clk);
    check(frame_starts == 2, $sformatf("height: %0d frame starts before the restart", frame_starts));
    pace_frame(height, 3);
    wait_lines((8 + 12 + 12) * components(), 200000);
    stop_and_idle();
    finish_case("frame ahead judged against the HEIGHT register", errors_before, 3, (8 + 12 + 12) * components(),
                1);
    height = 8;
  endtask

  // an enable without a start (the block was still busy) keeps the frame numbers, so the next frame takes
  // the other copy; an enable from idle numbers the next frame 0
  task automatic run_reenable_case();
    int unsigned errors_before;
    errors_before = errors;
    run_case_setup(3, 12, 8, 0);
    start_encoder(1'b1);
    pace_frame(height, 10);
    wait_lines(height * components(), 100000);
    stop_and_idle();
    start_encoder(1'b0);
    pace_frame(height, 10);
    wait_lines(2 * height * components(), 100000);
    stop_and_idle();
    check(frame_starts == 2 && frame_heights.size() == 2, "reenable: the frame after an enable without a start");
    reset_counts();
    start_encoder(1'b1);
    pace_frame(height, 10);
    wait_lines(height * components(), 100000);
    stop_and_idle();
    finish_case($sformatf("numbering kept without a start, mode %0d", mode), errors_before, 1,
                height * components(), 0);
  endtask

  // lost first pulse and configuration error
  task automatic run_start_cases();
    int unsigned errors_before;
    errors_before = errors;
    container = 0;
    bits = 8;
    width = 16 * 8 * LANES;
    height = 8;
    stride = 4096;
    base_addr[0] = 64'h8000_0000;
    base_addr[1] = 64'h8200_0000;
    reset_counts();
    enc_en <= 1'b1;
    enc_cfg_ok <= 1'b0;
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
    pace_frame(height, 10);
    repeat (50) @(posedge clk);
    check(cfg_errors == 1, $sformatf("start: %0d configuration errors", cfg_errors));
    check(frame_starts == 0, "start: no frame after a configuration error");
    // the register block clears the enable at a configuration error
    enc_en <= 1'b0;
    @(posedge clk);
    enc_en <= 1'b1;
    enc_cfg_ok <= 1'b1;
    enc_start  <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    // pulses without a frame start are discarded
    @(negedge clk);
    lines_ready = 1'b1;
    @(negedge clk);
    lines_ready = 1'b0;
    repeat (5) @(posedge clk);
    pace_frame(height, 10);
    wait_lines(height, 100000);
    stop_and_idle();
    check(frame_starts == 1, $sformatf("start: %0d frame starts", frame_starts));
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == height, $sformatf("start: lane %0d lines %0d", l, lines_seen[l]));
    if (errors == errors_before) $display("PASS start and configuration error");
    else $display("FAIL start and configuration error");
  endtask

  // enable cleared in mid-frame: the missing lines are taken as ready after the time-out
  task automatic run_timeout_case();
    int unsigned errors_before;
    errors_before = errors;
    container = 2;
    bits = (MAX_BITS < 12) ? MAX_BITS : 12;
    width = 4 * 8 * LANES;
    height = 8;
    stride = 8192;
    base_addr[0] = 64'h8000_0000;
    base_addr[1] = 64'h8200_0000;
    reset_counts();
    enc_en <= 1'b1;
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
    pace_frame(4, 10);
    repeat (200) @(posedge clk);
    enc_en <= 1'b0;
    repeat (60000) @(posedge clk);
    check(enc_busy, "timeout: still busy before the time-out");
    wait_lines(height, 20000);
    for (int t = 0; t < 10000 && enc_busy; t++) @(posedge clk);
    check(!enc_busy, "timeout: idle after the time-out");
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == height, $sformatf("timeout: lane %0d lines %0d", l, lines_seen[l]));
    if (errors == errors_before) $display("PASS enable cleared in mid-frame");
    else $display("FAIL enable cleared in mid-frame");
  endtask

  // reset in mid-traffic, then a start in the first cycle after it
  task automatic run_reset_case();
    int unsigned errors_before;
    errors_before = errors;
    run_case_setup(0, 8, 60, 0);
    enc_en <= 1'b1;
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    consumers_on = 1'b1;
    // lines every 60 cycles until a burst is in flight
    begin
      int unsigned y;
      y = 0;
      for (int t = 0; t < 20000 && !(outstanding != 0 && y > 2); t++) begin
        @(negedge clk);
        lines_ready = (t % 60 == 0) && (y < height);
        frame_start = (t % 60 == 0) && (y == 0);
        if (t % 60 == 0 && y < height) y++;
      end
      lines_ready = 1'b0;
      frame_start = 1'b0;
    end
    check(outstanding != 0, "reset: bursts in flight when reset is asserted");
    @(negedge clk);
    rst_n = 1'b0;
    consumers_on = 1'b0;
    enc_en = 1'b0;
    repeat (3) @(negedge clk);
    check(!arvalid && !rready && alloc == '0, "reset: read port idle in reset");
    rst_n = 1'b1;
    enc_en = 1'b1;
    enc_start = 1'b1;
    @(negedge clk);
    enc_start = 1'b0;
    reset_counts();
    consumers_on = 1'b1;
    for (int f = 0; f < 2; f++) pace_frame(height, 50);
    wait_lines(2 * height, 200000);
    stop_and_idle();
    check(frame_starts == 2, $sformatf("reset: %0d frame starts", frame_starts));
    for (int l = 0; l < LANES; l++)
      check(lines_seen[l] == 2 * height, $sformatf("reset: lane %0d lines %0d", l, lines_seen[l]));
    if (errors == errors_before) $display("PASS reset in mid-traffic");
    else $display("FAIL reset in mid-traffic");
  endtask

  initial begin
    lines_ready = 1'b0;
    frame_start = 1'b0;
    enc_en = 1'b0;
    enc_start = 1'b0;
    enc_cfg_ok = 1'b1;
    enc_cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    run_case("container 8 full width", 0, 8, 60, 0, 2, 100);
    run_case("container 10 full width", 1, 10, 60, 1, 2, 100);
    run_case("container 12 full width", 2, 12, 60, 0, 2, 100);
    run_case("container 16 full width", 3, 16, 60, 3, 2, 100);
    run_case("container 16 at 12 bits", 3, 12, 37, 0, 2, 50);
    run_case("container 10 narrow", 1, 9, 3, 0, 2, 20);
    run_case("container 12 one word", 2, 11, 1, 2, 2, 20);
    latency_min = 1;
    latency_max = 5;
    arready_percent = 100;
    rgap_percent = 0;
    ready_percent = 100;
    measure_first = 0;
    measure_last = 0;
    measure_beats = 0;
    measure_on = 1'b1;
    run_case("container 12 fast memory", 2, 12, 60, 0, 2, 0);
    measure_on = 1'b0;
    $display("landing rate, 12-bit container: %0d beats in %0d cycles, %0.1f pixels a cycle",
             measure_beats, measure_last - measure_first,
             real'(measure_beats) * 256.0 / 12.0 / real'(measure_last - measure_first));
    if (LANES >= 4)
      check(real'(measure_beats) * 256.0 / 12.0 / real'(measure_last - measure_first) >= 16.0,
            "landing rate of at least 16 pixels a cycle");
    latency_min = 20;
    latency_max = 100;
    arready_percent = 50;
    rgap_percent = 30;
    ready_percent = 60;
    error_percent = 10;
    run_case("container 8 with read errors", 0, 8, 45, 0, 2, 100);
    error_percent = 0;
    latency_on = 1'b1;
    run_case("container 16 paced lines", 3, 16, 60, 0, 1, 1500);
    latency_on = 1'b0;
    $display("line pulse to first read address: at most %0d cycles", pulse_latency_max);
    check(pulse_latency_max <= 3, "read address within 3 cycles of a line pulse");
    run_sync_case();
    run_ahead_case();
    for (int k = 1; k < 8; k += 3) run_behind_case(k);
    run_overflow_case();
    run_height_case();
    run_reenable_case();
    run_start_cases();
    run_timeout_case();
    run_reset_case();

    // color frames: three component-lines a credit, each from its own plane
    if (COLOR != 0) begin
      for (int m = 1; m <= 2; m++) begin
        mode = m;
        run_case($sformatf("mode %0d container 16 full width", m), 3, 16, 60, 1, 2, 100);
        run_case($sformatf("mode %0d container 10 narrow", m), 1, 10, 3, 0, 2, 20);
      end
      run_case("mode 2 container 12 one word", 2, 12, 1, 2, 2, 0);
      error_percent = 10;
      mode = 1;
      run_case("mode 1 container 8 with read errors", 0, 8, 45, 0, 2, 100);
      error_percent = 0;
      run_sync_case();
      run_ahead_case();
      run_reenable_case();
      run_mixed_case();
      // back to grayscale in the next enable, then color again, on the same lanes
      mode = 0;
      run_case("grayscale after color", 3, 16, 20, 0, 1, 30);
      mode = 2;
      latency_on = 1'b1;
      pulse_latency_max = 0;
      run_case("mode 2 paced lines", 3, 16, 60, 0, 1, 4500);
      latency_on = 1'b0;
      $display("color: line pulse to first read address: at most %0d cycles", pulse_latency_max);
      check(pulse_latency_max <= 3, "color: read address within 3 cycles of a line pulse");
      mode = 0;
    end

    $display("outstanding bursts at most %0d, %0d words checked", outstanding_max, words_checked);
    check(outstanding_max <= 16, "at most 16 bursts in flight");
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
