module tb_selftest;

  localparam int ADDR_W = 32;
  localparam int DATA_W = 256;
  localparam int BYTES = DATA_W / 8;
  localparam int ID_W = 4;
  localparam int BEAT_W = 128;
  localparam int BURSTS = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  // axi wires
  logic [ID_W-1:0] arid, rid, awid, bid;
  logic [ADDR_W-1:0] araddr, awaddr;
  logic [7:0] arlen, awlen;
  logic [2:0] arsize, awsize;
  logic [1:0] arburst, awburst, rresp, bresp;
  logic arvalid, arready, rlast, rvalid, rready;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic [DATA_W-1:0] rdata, wdata;
  logic [ BYTES-1:0] wstrb;

  // stream wires
  logic [BEAT_W-1:0] tdata;
  logic tlast, tvalid, tready;

  // apb wires
  logic [11:0] paddr;
  logic psel, penable, pwrite, pready, pslverr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;

  logic lines_ready, frame_start;

  fb_axi_mem #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W),
      .NAME  ("memory")
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready)
  );

  fb_stream_source #(
      .DATA_W(BEAT_W),
      .NAME  ("source")
  ) u_source (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_o (tdata),
      .tlast_o (tlast),
      .tvalid_o(tvalid),
      .tready_i(tready)
  );

  fb_stream_sink #(
      .DATA_W(BEAT_W),
      .NAME  ("sink")
  ) u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_i (tdata),
      .tlast_i (tlast),
      .tvalid_i(tvalid),
      .tready_o(tready),
      .hold_i  (1'b0)
  );

  fb_apb_master #(
      .NAME("apb")
  ) u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  fb_lines_pacer u_pacer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lines_ready_o(lines_ready),
      .frame_start_o(frame_start)
  );

  fb_watchdog u_watchdog (
      .clk_i     (clk),
      .activity_i(arvalid | rvalid | awvalid | wvalid | bvalid | tvalid | psel | lines_ready)
  );

  // small apb slave: 16 words, word 15 read only, above that PSLVERR, one wait state
  logic [31:0] apb_regs[16];
  logic apb_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait <= 1'b1;
      foreach (apb_regs[i]) apb_regs[i] <= 32'h100 + i;
    end else if (psel && penable && pready) begin
      apb_wait <= 1'b1;
      if (pwrite && paddr[11:2] < 15) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) apb_regs[paddr[5:2]][b*8+:8] <= pwdata[b*8+:8];
      end
    end else if (psel && penable) begin
      apb_wait <= 1'b0;
    end
  end
  assign pready  = psel && penable && !apb_wait;
  assign pslverr = pready && (paddr[11:2] > 15 || (pwrite && paddr[11:2] == 15));
  assign prdata  = (pready && paddr[11:2] <= 15) ? apb_regs[paddr[5:2]] : 32'h0;

  // axi master driving the memory model
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned len;
  } request_t;

  bit [DATA_W-1:0] shadow[longint unsigned];
  request_t write_requests[$];
  request_t read_requests[$];
  logic [DATA_W-1:0] write_beats[$];
  bit bad_wlast_on_burst = 1'b0;
  int unsigned responses_seen = 0;
  int unsigned error_responses_seen = 0;
  int unsigned read_beats_checked = 0;

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // drives change on the falling edge, ready is looked at just after it
  task automatic wait_ready(ref logic ready);
    forever begin
      #1;
      if (ready) break;
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic drive_aw(input request_t request);
    @(negedge clk);
    awvalid = 1'b1;
    awid = 4'd1;
    awaddr = request.addr;
    awlen = 8'(request.len);
    awsize = 3'd5;
    awburst = 2'b01;
    wait_ready(awready);
    awvalid = 1'b0;
  endtask

  task automatic drive_w(input request_t request, input bit wrong_last);
    @(negedge clk);
    for (int unsigned beat = 0; beat <= request.len; beat++) begin
      logic [DATA_W-1:0] value;
      value = random_beat();
      shadow[(request.addr+beat*BYTES)/BYTES] = value;
      wvalid = 1'b1;
      wdata = value;
      wstrb = '1;
      wlast = wrong_last ? (beat == 0) : (beat == request.len);
      wait_ready(wready);
      wvalid = 1'b0;
      if ($urandom % 4 == 0) @(negedge clk);
    end
  endtask

  task automatic drive_ar(input request_t request);
    @(negedge clk);
    arvalid = 1'b1;
    arid = 4'd2;
    araddr = request.addr;
    arlen = 8'(request.len);
    arsize = 3'd5;
    arburst = 2'b01;
    wait_ready(arready);
    arvalid = 1'b0;
  endtask

  // read data check, bursts come back in request order
  request_t pending_reads[$];
  int unsigned read_beat = 0;
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      if (pending_reads.size() == 0) begin
        fb_tb_pkg::fail("selftest", "read data without a request");
      end else begin
        logic [ADDR_W-1:0] addr;
        logic [DATA_W-1:0] expected;
        addr = pending_reads[0].addr + read_beat * BYTES;
        expected = shadow.exists(addr / BYTES) ? shadow[addr/BYTES] : {8{32'hDEAD_BEEF}};
        if (rdata !== expected) fb_tb_pkg::fail("selftest", $sformatf("read data at %h", addr));
        if (rlast !== (read_beat == pending_reads[0].len)) fb_tb_pkg::fail("selftest", "RLAST position");
        read_beats_checked++;
        if (rlast) begin
          void'(pending_reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
    end
    if (rst_n && bvalid && bready) begin
      responses_seen++;
      if (bresp != 2'b00) error_responses_seen++;
    end
  end

  int unsigned read_errors_seen = 0;
  always @(posedge clk) if (rst_n && rvalid && rready && rresp != 2'b00) read_errors_seen++;

  task automatic expect_failures(input int unsigned errors_before, input string what);
    if (fb_tb_pkg::error_count == errors_before) begin
      fb_tb_pkg::fail("selftest", {"the checker missed ", what});
    end else begin
      fb_tb_pkg::note("selftest", {"planted fault caught: ", what});
      fb_tb_pkg::error_count = errors_before;
    end
  endtask

  task automatic test_memory();
    request_t request;
    int unsigned errors_before;

    // random bursts inside 4 KB pages
    for (int i = 0; i < BURSTS; i++) begin
      int unsigned len = fb_tb_pkg::rand_range(0, 15);
      int unsigned page = fb_tb_pkg::rand_range(0, 7);
      int unsigned offset = fb_tb_pkg::rand_range(0, 127 - len);
      request.addr = 32'h8000_0000 + page * 4096 + offset * BYTES;
      request.len  = len;
      write_requests.push_back(request);
    end

    // addresses and data run apart, data sometimes first
    fork
      begin
        foreach (write_requests[i]) begin
          if ($urandom % 2 == 0) repeat (3) @(posedge clk);
          drive_aw(write_requests[i]);
        end
      end
      begin
        foreach (write_requests[i]) drive_w(write_requests[i], 1'b0);
      end
    join
    while (responses_seen < BURSTS) @(posedge clk);

    // reads with several bursts in flight
    foreach (write_requests[i]) begin
      pending_reads.push_back(write_requests[i]);
      drive_ar(write_requests[i]);
    end
    while (pending_reads.size() != 0) @(posedge clk);

    // error window on reads and writes
    u_mem.add_error_window(32'h9000_0000, 32'h9000_1000, 2'b10, 1'b1, 1'b1);
    request.addr = 32'h9000_0040;
    request.len  = 3;
    fork
      drive_aw(request);
      drive_w(request, 1'b0);
    join
    while (responses_seen < BURSTS + 1) @(posedge clk);
    if (error_responses_seen != 1) fb_tb_pkg::fail("selftest", "write error window gave no SLVERR");
    for (int beat = 0; beat <= request.len; beat++) shadow.delete((request.addr + beat * BYTES) / BYTES);
    pending_reads.push_back(request);
    drive_ar(request);
    while (pending_reads.size() != 0) @(posedge clk);
    if (read_errors_seen != 4)
      fb_tb_pkg::fail("selftest", $sformatf("%0d read beats with SLVERR, expected 4", read_errors_seen));
    u_mem.clear_error_windows();

    // planted protocol faults
    errors_before = fb_tb_pkg::error_count;
    request.addr  = 32'h8000_0FC0;
    request.len   = 3;
    pending_reads.push_back(request);
    drive_ar(request);
    while (pending_reads.size() != 0) @(posedge clk);
    expect_failures(errors_before, "a burst across 4 KB");

    errors_before = fb_tb_pkg::error_count;
    request.addr  = 32'h8000_2000;
    request.len   = 2;
    fork
      drive_aw(request);
      drive_w(request, 1'b1);
    join
    while (responses_seen < BURSTS + 2) @(posedge clk);
    expect_failures(errors_before, "a misplaced WLAST");

    errors_before = fb_tb_pkg::error_count;
    u_mem.arready_percent = 0;
    repeat (2) @(negedge clk);
    arvalid = 1'b1;
    araddr  = 32'h8000_3000;
    arlen   = 8'd0;
    @(negedge clk);
    araddr = 32'h8000_3020;
    u_mem.arready_percent = 70;
    wait_ready(arready);
    arvalid = 1'b0;
    pending_reads.push_back('{32'h8000_3020, 0});
    while (pending_reads.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    expect_failures(errors_before, "an address changed before ARREADY");
  endtask

  // stream: random packets, one dropped and one with a flipped bit
  task automatic test_stream();
    logic [BEAT_W-1:0] sent_data[$];
    bit sent_last[$];
    int unsigned packet_lengths[$];
    int unsigned expected = 0;
    int unsigned packet = 0;
    int unsigned packets = 30;
    u_source.gap_percent = 30;
    u_sink.stall_percent = 30;
    for (int p = 0; p < packets; p++) packet_lengths.push_back(fb_tb_pkg::rand_range(1, 12));
    u_source.drop_packet(4);
    u_source.flip_bit(7, 0, 5);
    foreach (packet_lengths[p]) begin
      for (int b = 0; b < packet_lengths[p]; b++) begin
        logic [BEAT_W-1:0] value = {$urandom, $urandom, $urandom, $urandom};
        bit last = (b == packet_lengths[p] - 1);
        u_source.push_beat(value, last);
        if (p != 4) begin
          if (p == 7 && b == 0) value[5] = ~value[5];
          sent_data.push_back(value);
          sent_last.push_back(last);
        end
      end
    end
    while (u_source.pending_beats() != 0 || tvalid) @(posedge clk);
    repeat (4) @(posedge clk);
    if (u_sink.beat_queue.size() != sent_data.size()) begin
      fb_tb_pkg::fail("selftest", $sformatf(
                      "sink holds %0d beats, expected %0d", u_sink.beat_queue.size(), sent_data.size()));
    end else begin
      foreach (sent_data[i]) begin
        if (u_sink.beat_queue[i] !== sent_data[i] || u_sink.last_queue[i] !== sent_last[i]) begin
          fb_tb_pkg::fail("selftest", $sformatf("stream beat %0d differs", i));
        end
      end
    end
    if (u_sink.packets != packets - 1 || u_source.packets_dropped != 1) begin
      fb_tb_pkg::fail("selftest", $sformatf("%0d packets seen, %0d dropped", u_sink.packets, u_source.packets_dropped));
    end
  endtask

  task automatic test_apb();
    logic [31:0] value;
    int unsigned errors_before;
    u_apb.apb_check(12'h008, 32'h102, '1, "reset value");
    u_apb.apb_write(12'h008, 32'hCAFE_F00D);
    u_apb.apb_check(12'h008, 32'hCAFE_F00D);
    u_apb.apb_write(12'h008, 32'h1234_5678, 1'b0, 4'b0101);
    u_apb.apb_check(12'h008, 32'hCA34_F078);
    u_apb.apb_write(12'h03C, 32'h0, 1'b1);
    u_apb.apb_read(12'h100, value, 1'b1);
    errors_before = fb_tb_pkg::error_count;
    u_apb.apb_check(12'h03C, 32'h0);
    expect_failures(errors_before, "a wrong read value");
    errors_before = fb_tb_pkg::error_count;
    u_apb.apb_write(12'h100, 32'h0);
    expect_failures(errors_before, "an unexpected PSLVERR");
  endtask

  task automatic test_pacer();
    u_pacer.clear_log();
    u_pacer.run_frame(8, 5);
    u_pacer.run_frame(4, 0, 2);
    if (u_pacer.pulses != 11) fb_tb_pkg::fail("selftest", $sformatf("%0d pacer pulses, expected 11", u_pacer.pulses));
    if (u_pacer.pulse_cycle[1] - u_pacer.pulse_cycle[0] != 5) fb_tb_pkg::fail("selftest", "pacer period");
  endtask

  int unsigned frame_starts = 0;
  always @(posedge clk) if (lines_ready && frame_start) frame_starts++;

  initial begin
    fb_tb_pkg::test_name = "selftest";
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b1;
    bready = 1'b1;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = 3'd5;
    arburst = 2'b01;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = 3'd5;
    awburst = 2'b01;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    test_apb();
    test_pacer();
    if (frame_starts != 2) fb_tb_pkg::fail("selftest", "frame_start count");
    fork
      test_memory();
      test_stream();
    join
    fb_tb_pkg::note("selftest", $sformatf(
                    "%0d read beats checked, %0d write responses", read_beats_checked, responses_seen));
    fb_tb_pkg::report_result("");
    if (fb_tb_pkg::error_count != 0) $fatal(1, "selftest failed");
    $finish;
  end

endmodule
