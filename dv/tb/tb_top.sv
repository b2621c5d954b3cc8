`ifndef TB_LANES
`define TB_LANES 8
`endif
`ifndef TB_MAX_BITS
`define TB_MAX_BITS 16
`endif
`ifndef TB_COLOR
`define TB_COLOR 1
`endif

module tb_top;

  localparam int LANES = `TB_LANES;
  localparam int MAX_BITS = `TB_MAX_BITS;
  localparam int COLOR = `TB_COLOR;
  localparam int ADDR_W = 32;
  localparam int ID_W = 4;
  localparam int AXI_W = 256;
  localparam int LATENCY_TARGET = 1234;
  localparam int CPP_TARGET_MILLI = 1200;
  // color frames are measured at their own line pace, 1,851 cycles, against two line periods
  localparam int COLOR_LATENCY_TARGET = 3702;

  // plane 0 keeps the grayscale base registers, and each HI register follows its LO register
  localparam logic [11:0] PLANE_SRC_BASE_LO[3] = '{REG_SRC_BASE_LO, REG_SRC_BASE1_LO, REG_SRC_BASE2_LO};
  localparam logic [11:0] PLANE_DST_BASE_LO[3] = '{REG_DST_BASE_LO, REG_DST_BASE1_LO, REG_DST_BASE2_LO};
  localparam int HDR_COMP_LSB = 58;
  localparam int HDR_MODE_LSB = 60;

  `include "fb_defs.vh"
  `include "fb_pkt.vh"
  `include "fb_regs.vh"

  logic clk = 1'b0;
  // reset starts high for a moment so that its assertion is an edge the design sees
  logic rst_n;
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end
  always #6.25 clk = ~clk;

  // apb
  logic [11:0] paddr;
  logic psel, penable, pwrite, pready, pslverr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;

  // sideband
  logic lines_ready, frame_start;

  // axi read
  logic [ID_W-1:0] arid, rid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize, arprot;
  logic [1:0] arburst, rresp;
  logic [3:0] arcache;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [AXI_W-1:0] rdata;

  // axi write
  logic [ID_W-1:0] awid, bid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst, bresp;
  logic [3:0] awcache;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic [  AXI_W-1:0] wdata;
  logic [AXI_W/8-1:0] wstrb;

  // streams
  logic [BEAT_W-1:0] tx_tdata, rx_tdata;
  logic tx_tlast, tx_tvalid, tx_tready;
  logic rx_tlast, rx_tvalid, rx_tready;
  logic irq;

  fb_top #(
      .LANES   (LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W  (ADDR_W),
      .COLOR   (COLOR)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .lines_ready_i(lines_ready),
      .frame_start_i(frame_start),
      .axi_arid_o   (arid),
      .axi_araddr_o (araddr),
      .axi_arlen_o  (arlen),
      .axi_arsize_o (arsize),
      .axi_arburst_o(arburst),
      .axi_arcache_o(arcache),
      .axi_arprot_o (arprot),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i    (rid),
      .axi_rdata_i  (rdata),
      .axi_rresp_i  (rresp),
      .axi_rlast_i  (rlast),
      .axi_rvalid_i (rvalid),
      .axi_rready_o (rready),
      .axi_awid_o   (awid),
      .axi_awaddr_o (awaddr),
      .axi_awlen_o  (awlen),
      .axi_awsize_o (awsize),
      .axi_awburst_o(awburst),
      .axi_awcache_o(awcache),
      .axi_awprot_o (awprot),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o  (wdata),
      .axi_wstrb_o  (wstrb),
      .axi_wlast_o  (wlast),
      .axi_wvalid_o (wvalid),
      .axi_wready_i (wready),
      .axi_bid_i    (bid),
      .axi_bresp_i  (bresp),
      .axi_bvalid_i (bvalid),
      .axi_bready_o (bready),
      .tx_tdata_o   (tx_tdata),
      .tx_tlast_o   (tx_tlast),
      .tx_tvalid_o  (tx_tvalid),
      .tx_tready_i  (tx_tready),
      .rx_tdata_i   (rx_tdata),
      .rx_tlast_i   (rx_tlast),
      .rx_tvalid_i  (rx_tvalid),
      .rx_tready_o  (rx_tready),
      .irq_o        (irq)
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

  fb_axi_mem #(
      .ADDR_W(ADDR_W),
      .DATA_W(AXI_W),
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

  fb_lines_pacer u_pacer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lines_ready_o(lines_ready),
      .frame_start_o(frame_start)
  );

  logic sink_hold;

  fb_stream_sink #(
      .DATA_W(BEAT_W),
      .NAME  ("transmit")
  ) u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_i (tx_tdata),
      .tlast_i (tx_tlast),
      .tvalid_i(tx_tvalid),
      .tready_o(tx_tready),
      .hold_i  (sink_hold)
  );

  fb_stream_source #(
      .DATA_W(BEAT_W),
      .NAME  ("receive")
  ) u_source (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_o (rx_tdata),
      .tlast_o (rx_tlast),
      .tvalid_o(rx_tvalid),
      .tready_i(rx_tready)
  );

  fb_rate_monitor #(
      .LANES(LANES),
      .NAME ("rate")
  ) u_rate_monitor (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pready_i (pready),
      .tdata_i  (tx_tdata),
      .tlast_i  (tx_tlast),
      .tvalid_i (tx_tvalid),
      .tready_i (tx_tready)
  );

  // covergroups of the receive error classes and the coding corners of the requirements
  fb_stream_coverage #(
      .LANES   (LANES),
      .MAX_BITS(MAX_BITS),
      .COLOR   (COLOR),
      .NAME    ("coverage")
  ) u_coverage (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .paddr_i    (paddr),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .pwdata_i   (pwdata),
      .pready_i   (pready),
      .tx_tdata_i (tx_tdata),
      .tx_tlast_i (tx_tlast),
      .tx_tvalid_i(tx_tvalid),
      .tx_tready_i(tx_tready),
      .rx_tdata_i (rx_tdata),
      .rx_tlast_i (rx_tlast),
      .rx_tvalid_i(rx_tvalid),
      .rx_tready_i(rx_tready)
  );

  // the length each lane reports to rate control is the LENGTH of its packet, SW x BITS for a raw one
  int lengths_matched[LANES];

  always @(posedge clk) begin
    for (int s = 0; s < LANES; s++) begin
      if (!rst_n) begin
        lengths_matched[s] = 0;
      end else begin
        while (lengths_matched[s] < u_rate_monitor.packet_bits[s].size() &&
               lengths_matched[s] < dut.u_rate.u_rate_chk.reported_bits[s].size()) begin
          int sent = u_rate_monitor.packet_bits[s][lengths_matched[s]];
          int reported = dut.u_rate.u_rate_chk.reported_bits[s][lengths_matched[s]];
          if (sent != reported) begin
            fb_tb_pkg::fail("rate", $sformatf("lane %0d reported %0d bits to rate control for a packet of LENGTH %0d",
                                              s, reported, sent));
          end
          lengths_matched[s]++;
        end
      end
    end
  end

  function automatic void check_lengths_matched();
    for (int s = 0; s < LANES; s++) begin
      if (lengths_matched[s] != u_rate_monitor.packet_bits[s].size()) begin
        fb_tb_pkg::fail("rate", $sformatf("stripe %0d: %0d packets whose length never reached rate control", s,
                                          u_rate_monitor.packet_bits[s].size() - lengths_matched[s]));
      end
    end
  endfunction

  fb_watchdog u_watchdog (
      .clk_i(clk),
      .activity_i((arvalid && arready) || (rvalid && rready) || (wvalid && wready) || (bvalid && bready) ||
                  (tx_tvalid && tx_tready) || (rx_tvalid && rx_tready) || psel || lines_ready)
  );

`ifdef TB_CONTEXT_PROBE
  fb_context_probe #(.LANES(LANES)) u_probe (.clk_i(clk));
`endif

  // receive stalls, for the tests in which the port must never hold a packet back
  longint unsigned rx_stall_cycles = 0;
  longint unsigned rx_first_stall = 0;
  // the longest single wait, from the first cycle with TVALID high and TREADY low to the cycle the beat is taken
  longint unsigned rx_wait = 0;
  longint unsigned rx_wait_longest = 0;
  longint unsigned rx_wait_longest_end = 0;
  always @(posedge clk) begin
    if (rst_n && rx_tvalid && !rx_tready) begin
      if (rx_stall_cycles == 0) rx_first_stall = u_source.cycle;
      rx_stall_cycles++;
      rx_wait++;
      if (rx_wait > rx_wait_longest) begin
        rx_wait_longest = rx_wait;
        rx_wait_longest_end = u_source.cycle;
      end
    end else begin
      rx_wait = 0;
    end
  end

  // the last beat of each packet held back by the receive port: the cycle it was first offered and the cycles held,
  // by the packet's index in the stream
  longint unsigned rx_last_offered[int unsigned];
  int unsigned rx_last_held[int unsigned];
  always @(posedge clk) begin
    if (rst_n && rx_tvalid && rx_tlast) begin
      if (!rx_last_offered.exists(u_source.packet_index)) rx_last_offered[u_source.packet_index] = u_source.cycle;
      if (!rx_tready) begin
        rx_last_held[u_source.packet_index] = rx_last_held.exists(u_source.packet_index) ?
            rx_last_held[u_source.packet_index] + 1 : 1;
      end
    end
  end

  // loopback channel: transmit beats queue into the receive source
  int unsigned loopback_depth = 256;
  bit loopback = 1'b0;
  assign sink_hold = loopback && (u_source.pending_beats() >= loopback_depth);

  always @(posedge clk) begin
    if (loopback) begin
      while (u_sink.forward_data.size() != 0) begin
        u_source.push_beat(u_sink.forward_data.pop_front(), u_sink.forward_last.pop_front());
      end
    end
  end

  // idle ports are checked from the second edge of a reset, because a simulation from a random start state
  // applies an asynchronous reset whose internal net starts low only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // ports a test can see from outside
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !tx_tvalid && !rx_tready && !irq && !pready)
  else
    fb_tb_pkg::fail(
        "top", $sformatf(
        "port active in reset: tx_tvalid %b rx_tready %b irq %b pready %b", tx_tvalid, rx_tready, irq, pready));

  a_axi_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else
    fb_tb_pkg::fail("top", $sformatf(
                    "AXI port active in reset: arvalid %b awvalid %b wvalid %b rready %b bready %b",
                    arvalid,
                    awvalid,
                    wvalid,
                    rready,
                    bready
                    ));

  a_axi_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arvalid |-> arcache == 4'b0011 && arprot == 3'b000 && arid == '0) and
      (awvalid |-> awcache == 4'b0011 && awprot == 3'b000 && awid == '0))
  else fb_tb_pkg::fail("top", "AXI cache, protection or ID differ from the specification");

  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) ##4 1'b1 |-> rready && bready)
  else fb_tb_pkg::fail("top", "RREADY or BREADY low out of reset");

  a_tx_packet_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |=> tx_tvalid)
  else fb_tb_pkg::fail("top", "TVALID fell inside a transmit packet");

  // other control outputs in reset, where a register left out of the reset shows its random or unknown start
  a_control_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !tx_tlast && !wlast && !pslverr)
  else
    fb_tb_pkg::fail(
        "top", $sformatf("control output not low in reset: tx_tlast %b wlast %b pslverr %b", tx_tlast, wlast, pslverr));

  // every output but the fields carried under a valid
  wire [11:0] controls = {
    pready, pslverr, arvalid, rready, awvalid, wvalid, wlast, bready, tx_tvalid, tx_tlast, rx_tready, irq
  };

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(controls))
  else
    fb_tb_pkg::fail("top", $sformatf("control output unknown: %b, pready first and irq last", controls));

  // settings
  string test;
  string frame_path;
  string expect_path;
  string recon_path;
  string make_target;
  string capture_path;
  string destination_path;
  string line_state_path;
  string frame_list[$];
  int frames;
  int width;
  int height;
  int bits;
  int stripe_width;
  int src_fmt;
  int dst_fmt;
  int restart_lines;
  int near_ceiling;
  int lock_mask;
  int thresh[3];
  int line_period;
  int latency_min;
  int latency_max;
  int ready_percent;
  int tx_stall_percent;
  int rx_gap_percent;
  int reset_cycle;
  int drop_list[$];
  int flip_list[$];
  int cut_list[$];
  int extend_list[$];
  // state of each stripe-line of the destination after the run, from the model: 0 decoded in the last frame,
  // 1 concealed, 2 decoded in an earlier frame, -1 never written, 3 owed when its lane started a new frame, so
  // either concealed or never written
  int line_state[];
  // destination lines [first, end) whose writes are answered with an error, so memory keeps nothing there
  int error_line_first = 0;
  int error_line_end = 0;
  bit check_targets;
  bit garbage_bits;
  logic [ADDR_W-1:0] src_base;
  logic [ADDR_W-1:0] dst_base;
  // MODE of the frames under test and their planes; the settings above hold the selected plane
  int mode;
  int components;
  int plane;
  int unsigned plane_source[3][];
  int unsigned plane_recon[3][];
  int plane_line_state[3][];
  logic [ADDR_W-1:0] plane_src_base[3];
  logic [ADDR_W-1:0] plane_dst_base[3];
  int src_stride;
  int dst_stride;
  int unsigned source_pixels[];
  int unsigned recon_pixels[];
  logic [BEAT_W-1:0] expected_beats[$];
  bit expected_last[$];
  int unsigned expected_packets;

  function automatic int container_bits(input int fmt);
    case (fmt)
      0: return 8;
      1: return 10;
      2: return 12;
      default: return 16;
    endcase
  endfunction

  function automatic int default_container(input int pixel_bits);
    if (pixel_bits <= 8) return 0;
    if (pixel_bits <= 10) return 1;
    if (pixel_bits <= 12) return 2;
    return 3;
  endfunction

  function automatic int line_bytes(input int fmt);
    int bytes = (width * container_bits(fmt) + 7) / 8;
    return ((bytes + 31) / 32) * 32;
  endfunction

  function automatic int plusarg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic void parse_list(input string text, ref int values[$]);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        if (i > start) values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  function automatic void split_paths(input string text, ref string paths[$]);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        if (i > start) paths.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  task automatic read_settings();
    string text;
    if (!$value$plusargs("test=%s", test)) test = "reg_reset";
    fb_tb_pkg::test_name = test;
    if (!$value$plusargs("frame=%s", frame_path)) frame_path = "";
    if (!$value$plusargs("expect=%s", expect_path)) expect_path = "";
    if (!$value$plusargs("recon=%s", recon_path)) recon_path = "";
    if (!$value$plusargs("target=%s", make_target)) make_target = "test";
    if (!$value$plusargs("capture=%s", capture_path)) capture_path = "";
    if (!$value$plusargs("destination=%s", destination_path)) destination_path = "";
    if (!$value$plusargs("line_state=%s", line_state_path)) line_state_path = "";
    frames = plusarg_int("frames", 1);
    restart_lines = plusarg_int("restart", 16);
    near_ceiling = plusarg_int("near", 0);
    lock_mask = plusarg_int("lock", 0);
    thresh[0] = plusarg_int("t1", 0);
    thresh[1] = plusarg_int("t2", 0);
    thresh[2] = plusarg_int("t3", 0);
    line_period = plusarg_int("period", 0);
    latency_min = plusarg_int("lat_min", 20);
    latency_max = plusarg_int("lat_max", 100);
    ready_percent = plusarg_int("ready", 70);
    tx_stall_percent = plusarg_int("tx_stall", 0);
    rx_gap_percent = plusarg_int("rx_gap", 0);
    reset_cycle = plusarg_int("reset_at", 3000);
    check_targets = plusarg_int("check_targets", 0) != 0;
    garbage_bits = plusarg_int("garbage", 1) != 0;
    src_fmt = plusarg_int("src_fmt", -1);
    dst_fmt = plusarg_int("dst_fmt", -1);
    src_base = 32'h8000_0000;
    dst_base = 32'h4000_0000;
    mode = plusarg_int("mode", 0);
    components = mode == 0 ? 1 : 3;
    plane = 0;
    for (int k = 0; k < 3; k++) begin
      plane_src_base[k] = src_base + k * 32'h0100_0000;
      plane_dst_base[k] = dst_base + k * 32'h0100_0000;
    end
    if ($value$plusargs("frame_list=%s", text)) split_paths(text, frame_list);
    if ($value$plusargs("drop=%s", text)) parse_list(text, drop_list);
    if ($value$plusargs("flip=%s", text)) parse_list(text, flip_list);
    if ($value$plusargs("cut=%s", text)) parse_list(text, cut_list);
    if ($value$plusargs("extend=%s", text)) parse_list(text, extend_list);
    error_line_first = plusarg_int("wr_error_first", 0);
    error_line_end = plusarg_int("wr_error_end", 0);
    u_mem.configure(latency_min, latency_max, ready_percent, plusarg_int("r_gap", 0));
    u_sink.stall_percent  = tx_stall_percent;
    u_source.gap_percent  = rx_gap_percent;
    u_watchdog.idle_limit = plusarg_int("watchdog", 200000);
  endtask

  // register access
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    u_apb.apb_write(addr, data);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    u_apb.apb_read(addr, data);
  endtask

  // frame files
  task automatic load_frames();
    int file_width, file_height, file_bits;
    if (frame_path == "") begin
      fb_tb_pkg::fail("top", "+frame= is needed by this test");
      return;
    end
    void'(fb_tb_pkg::load_pixels(frame_path, source_pixels, width, height, bits));
    if (recon_path != "") begin
      void'(fb_tb_pkg::load_pixels(recon_path, recon_pixels, file_width, file_height, file_bits));
      if (file_width != width || file_height != height) fb_tb_pkg::fail("top", "reconstruction size differs");
    end
    if (expect_path != "") begin
      void'(fb_tb_pkg::load_beats(expect_path, expected_beats, expected_last));
      expected_packets = 0;
      foreach (expected_last[i]) if (expected_last[i]) expected_packets++;
    end
    stripe_width = width / LANES;
    if (line_state_path != "") load_line_state();
    if (src_fmt < 0) src_fmt = default_container(bits);
    if (dst_fmt < 0) dst_fmt = default_container(bits);
    src_stride = plusarg_int("src_stride", line_bytes(src_fmt) + 64);
    dst_stride = plusarg_int("dst_stride", line_bytes(dst_fmt) + 32);
    if (src_stride < line_bytes(src_fmt) || dst_stride < line_bytes(dst_fmt))
      fb_tb_pkg::fail("top", "stride below a line");
    plane_source[0] = source_pixels;
    plane_recon[0] = recon_pixels;
    plane_line_state[0] = line_state;
    if (components == 3) load_color_planes();
  endtask

  // through a local array, because the second simulator takes no array element by reference here
  task automatic load_plane(input string path, output int unsigned values[], output int file_width,
                            output int file_height, output int file_bits);
    int unsigned loaded[];
    void'(fb_tb_pkg::load_pixels(path, loaded, file_width, file_height, file_bits));
    values = loaded;
  endtask

  // components 1 and 2 of a color frame, each from files of its own
  task automatic load_color_planes();
    int file_width, file_height, file_bits;
    for (int k = 1; k < 3; k++) begin
      string path;
      if (!$value$plusargs($sformatf("frame_c%0d=%%s", k), path)) begin
        fb_tb_pkg::fail("top", $sformatf("+frame_c%0d= is needed by a color test", k));
        return;
      end
      load_plane(path, plane_source[k], file_width, file_height, file_bits);
      if (file_width != width || file_height != height || file_bits != bits)
        fb_tb_pkg::fail("top", $sformatf("component %0d of the frame differs in size", k));
      plane_recon[k] = new[0];
      if ($value$plusargs($sformatf("recon_c%0d=%%s", k), path)) begin
        load_plane(path, plane_recon[k], file_width, file_height, file_bits);
        if (file_width != width || file_height != height)
          fb_tb_pkg::fail("top", $sformatf("reconstruction of component %0d differs in size", k));
      end
      if (recon_path != "" && plane_recon[k].size() == 0)
        fb_tb_pkg::fail("top", $sformatf("+recon_c%0d= is needed with +recon=", k));
      plane_line_state[k] = new[0];
      if (line_state_path != "") begin
        if (!$value$plusargs($sformatf("line_state_c%0d=%%s", k), line_state_path))
          fb_tb_pkg::fail("top", $sformatf("+line_state_c%0d= is needed with +line_state=", k));
        load_line_state();
        plane_line_state[k] = line_state;
      end
    end
    select_plane(0);
  endtask

  // the plane that the source store and the destination checks work on
  function automatic void select_plane(input int k);
    plane = k;
    source_pixels = plane_source[k];
    recon_pixels = plane_recon[k];
    line_state = plane_line_state[k];
    src_base = plane_src_base[k];
    dst_base = plane_dst_base[k];
  endfunction

  task automatic store_source_planes();
    if (components == 1) begin
      store_source_frame();
      return;
    end
    for (int k = 0; k < components; k++) begin
      select_plane(k);
      store_source_frame();
    end
    select_plane(0);
  endtask

  function automatic void check_destination_planes(input bit exact);
    if (components == 1) begin
      check_destination(exact);
      return;
    end
    for (int k = 0; k < components; k++) begin
      select_plane(k);
      fb_tb_pkg::note("decode", $sformatf("component %0d", k));
      check_destination(exact);
    end
    select_plane(0);
  endfunction

  // the plane and line of a destination address, -1 outside every plane
  function automatic int destination_plane(input longint address, output longint offset);
    for (int k = 0; k < components; k++) begin
      offset = address - longint'(plane_dst_base[k]);
      if (offset >= 0 && offset < longint'(height) * dst_stride) return k;
    end
    offset = -1;
    return -1;
  endfunction

  // one "line stripe state" triple a line, every stripe-line of the frame exactly once
  task automatic load_line_state();
    int fd;
    int line;
    int stripe;
    int state;
    int entries = 0;
    line_state = new[height * LANES];
    foreach (line_state[i]) line_state[i] = -2;
    fd = $fopen(line_state_path, "r");
    if (fd == 0) begin
      fb_tb_pkg::fail("top", {"cannot read ", line_state_path});
      return;
    end
    while ($fscanf(fd, "%d %d %d", line, stripe, state) == 3) begin
      if (line < 0 || line >= height || stripe < 0 || stripe >= LANES || state < -1 || state > 3) begin
        fb_tb_pkg::fail("top", $sformatf("line state file: bad entry %0d %0d %0d", line, stripe, state));
        continue;
      end
      line_state[line*LANES+stripe] = state;
      entries++;
    end
    $fclose(fd);
    if (entries != height * LANES) begin
      fb_tb_pkg::fail("top", $sformatf("line state file holds %0d entries, %0d expected", entries, height * LANES));
    end
  endtask

  // frames of a decode_frames test, each with its own geometry and destination, in stream order. Each entry
  // names its packets [first, end) of the stream, its files, and the counters the model gives before them
  typedef struct {
    int first_packet;
    int end_packet;
    int width;
    int height;
    int bits;
    logic [ADDR_W-1:0] dst_base;
    int dst_stride;
    int dst_fmt;
    string source_path;
    string recon_path;
    string line_state_path;
    int lines_before;
    int lost_before;
    int concealed_before;
    int frames_before;
  } frame_plan_t;

  frame_plan_t frame_plan[$];

  task automatic load_frame_plan(input string path);
    int fd;
    int fields;
    frame_plan_t entry;
    int first, end_packet, plan_width, plan_height, plan_bits, stride, fmt;
    int lines_before, lost_before, concealed_before, frames_before;
    logic [ADDR_W-1:0] base;
    string source, recon, states;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fb_tb_pkg::fail("top", {"cannot read ", path});
      return;
    end
    forever begin
      fields = $fscanf(fd, "%d %d %d %d %d %h %d %d %s %s %s %d %d %d %d", first, end_packet, plan_width,
                       plan_height, plan_bits, base, stride, fmt, source, recon, states, lines_before, lost_before,
                       concealed_before, frames_before);
      if (fields != 15) break;
      entry.first_packet = first;
      entry.end_packet = end_packet;
      entry.width = plan_width;
      entry.height = plan_height;
      entry.bits = plan_bits;
      entry.dst_base = base;
      entry.dst_stride = stride;
      entry.dst_fmt = fmt;
      entry.source_path = source;
      entry.recon_path = recon;
      entry.line_state_path = states;
      entry.lines_before = lines_before;
      entry.lost_before = lost_before;
      entry.concealed_before = concealed_before;
      entry.frames_before = frames_before;
      frame_plan.push_back(entry);
    end
    $fclose(fd);
    if (frame_plan.size() == 0) fb_tb_pkg::fail("top", {"no frames in ", path});
  endtask

  // the destination settings of a planned frame, for the register writes and the checks
  function automatic void take_planned_destination(input int index);
    dst_base = frame_plan[index].dst_base;
    dst_stride = frame_plan[index].dst_stride;
    dst_fmt = frame_plan[index].dst_fmt;
  endfunction

  // a planned frame becomes the frame that the destination checks compare
  task automatic select_planned_frame(input int index);
    int file_width, file_height, file_bits;
    take_planned_destination(index);
    width = frame_plan[index].width;
    height = frame_plan[index].height;
    bits = frame_plan[index].bits;
    stripe_width = width / LANES;
    void'(fb_tb_pkg::load_pixels(frame_plan[index].source_path, source_pixels, file_width, file_height, file_bits));
    if (file_width != width || file_height != height || file_bits != bits)
      fb_tb_pkg::fail("top", $sformatf("source of planned frame %0d differs in size", index));
    void'(fb_tb_pkg::load_pixels(frame_plan[index].recon_path, recon_pixels, file_width, file_height, file_bits));
    if (file_width != width || file_height != height || file_bits != bits)
      fb_tb_pkg::fail("top", $sformatf("reconstruction of planned frame %0d differs in size", index));
    line_state_path = frame_plan[index].line_state_path;
    load_line_state();
  endtask

  // bytes written on the bus outside the lines of every planned frame
  function automatic int unsigned writes_outside_plan();
    int unsigned outside = 0;
    foreach (u_mem.written[index]) begin
      for (int i = 0; i < AXI_W / 8; i++) begin
        longint address;
        bit in_frame;
        if (!u_mem.written[index][i]) continue;
        address = longint'(index) * (AXI_W / 8) + i;
        in_frame = 1'b0;
        foreach (frame_plan[k]) begin
          longint offset = address - longint'(frame_plan[k].dst_base);
          int used = (frame_plan[k].width * container_bits(frame_plan[k].dst_fmt) + 7) / 8;
          if (offset >= 0 && offset < longint'(frame_plan[k].height) * frame_plan[k].dst_stride &&
              offset % frame_plan[k].dst_stride < used)
            in_frame = 1'b1;
        end
        if (!in_frame) outside++;
      end
    end
    return outside;
  endfunction

  // lines in a little-endian bit stream, with random bits above BITS and in the stride padding
  task automatic store_source_frame();
    int bits_per_pixel = container_bits(src_fmt);
    for (int y = 0; y < height; y++) begin
      logic [7:0] bytes[];
      logic [ADDR_W-1:0] line_base = src_base + y * src_stride;
      bytes = new[src_stride];
      foreach (bytes[i]) bytes[i] = 8'h00;
      for (int x = 0; x < width; x++) begin
        logic [31:0] value = source_pixels[y*width+x];
        int position = x * bits_per_pixel;
        if (garbage_bits && bits < bits_per_pixel) begin
          value = value | (($urandom << bits) & ((32'd1 << bits_per_pixel) - 1));
        end
        value = value << (position % 8);
        for (int k = 0; k < 4; k++) begin
          if (position / 8 + k < src_stride) bytes[position/8+k] = bytes[position/8+k] | value[k*8+:8];
        end
      end
      for (int i = (width * bits_per_pixel + 7) / 8; i < src_stride; i++) begin
        if (garbage_bits) bytes[i] = 8'($urandom);
      end
      foreach (bytes[i]) u_mem.write_byte(line_base + i, bytes[i]);
    end
  endtask

  function automatic int unsigned destination_pixel(input int x, input int y);
    int bits_per_pixel = container_bits(dst_fmt);
    int position = x * bits_per_pixel;
    logic [31:0] word = '0;
    logic [ADDR_W-1:0] line_base = dst_base + y * dst_stride;
    for (int k = 0; k < 3; k++) word[k*8+:8] = u_mem.read_byte(line_base + position / 8 + k);
    word = word >> (position % 8);
    // the 16-bit container must carry zeros above BITS, the packed ones leave those bits open
    if (dst_fmt == 3) return word & ((32'd1 << bits_per_pixel) - 1);
    return word & ((32'd1 << bits) - 1);
  endfunction

  function automatic bit destination_written(input int x, input int y);
    int bits_per_pixel = container_bits(dst_fmt);
    int first = (x * bits_per_pixel) / 8;
    int last = (x * bits_per_pixel + bits_per_pixel - 1) / 8;
    logic [ADDR_W-1:0] line_base = dst_base + y * dst_stride;
    for (int i = first; i <= last; i++) if (!u_mem.byte_written(line_base + i)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit destination_touched(input int x, input int y);
    int bits_per_pixel = container_bits(dst_fmt);
    int first = (x * bits_per_pixel) / 8;
    int last = (x * bits_per_pixel + bits_per_pixel - 1) / 8;
    logic [ADDR_W-1:0] line_base = dst_base + y * dst_stride;
    for (int i = first; i <= last; i++) if (u_mem.byte_written(line_base + i)) return 1'b1;
    return 1'b0;
  endfunction

  // configuration
  // register writes go through one loop, so that each configuration step is a single call site
  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
  } register_write_t;

  task automatic write_registers(input register_write_t writes[$]);
    foreach (writes[i]) reg_write(writes[i].addr, writes[i].data);
  endtask

  task automatic program_encoder();
    register_write_t writes[$];
    writes.push_back('{REG_FRAME_SIZE, (height << FRAME_HEIGHT_LSB) | (width << FRAME_WIDTH_LSB)});
    writes.push_back('{REG_FRAME_FMT, (mode << FRAME_MODE_LSB) | (bits << FRAME_BITS_LSB)});
    writes.push_back('{REG_SRC_BASE_LO, plane_src_base[0]});
    writes.push_back('{REG_SRC_BASE_HI, 32'h0});
    // a build without color has no plane 1 and 2 registers
    if (mode != 0 && COLOR != 0) begin
      for (int k = 1; k < 3; k++) begin
        writes.push_back('{PLANE_SRC_BASE_LO[k], plane_src_base[k]});
        writes.push_back('{PLANE_SRC_BASE_LO[k] + 12'h4, 32'h0});
      end
    end
    writes.push_back('{REG_SRC_STRIDE, src_stride});
    writes.push_back('{REG_SRC_FMT, src_fmt << FMT_CONTAINER_LSB});
    writes.push_back('{REG_NEAR, (lock_mask << NEAR_LOCK_LSB) | (near_ceiling << NEAR_CEILING_LSB)});
    writes.push_back('{REG_BUDGET, (restart_lines << BUDGET_RESTART_LSB) | ((stripe_width * bits) << BUDGET_BITS_LSB)});
    writes.push_back('{REG_RATE, 32'h0});
    writes.push_back('{REG_THRESH_A, (thresh[1] << THRESH_T2_LSB) | (thresh[0] << THRESH_T1_LSB)});
    writes.push_back('{REG_THRESH_B, thresh[2] << THRESH_T3_LSB});
    writes.push_back('{REG_IRQ_ENABLE, 32'hFFFF_FFFF});
    write_registers(writes);
  endtask

  task automatic program_decoder();
    register_write_t writes[$];
    writes.push_back('{REG_IRQ_ENABLE, 32'hFFFF_FFFF});
    writes.push_back('{REG_DST_BASE_LO, components == 3 ? plane_dst_base[0] : dst_base});
    writes.push_back('{REG_DST_BASE_HI, 32'h0});
    if (components == 3 && COLOR != 0) begin
      for (int k = 1; k < 3; k++) begin
        writes.push_back('{PLANE_DST_BASE_LO[k], plane_dst_base[k]});
        writes.push_back('{PLANE_DST_BASE_LO[k] + 12'h4, 32'h0});
      end
    end
    writes.push_back('{REG_DST_STRIDE, dst_stride});
    writes.push_back('{REG_DST_FMT, dst_fmt << FMT_CONTAINER_LSB});
    write_registers(writes);
  endtask

  task automatic set_enables(input bit encoder, input bit decoder);
    reg_write(REG_CTRL, (decoder << CTRL_DEC_EN_BIT) | (encoder << CTRL_ENC_EN_BIT));
  endtask

  task automatic reset_block(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    // released just after a rising edge, so an access can start in the first cycle
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // waits
  task automatic wait_packets(input int unsigned packets, input int unsigned idle_limit);
    longint unsigned idle = 0;
    int unsigned seen = u_sink.packets;
    while (u_sink.packets < packets && idle < idle_limit) begin
      @(posedge clk);
      if (u_sink.packets != seen) begin
        seen = u_sink.packets;
        idle = 0;
      end else begin
        idle++;
      end
    end
    if (u_sink.packets < packets) begin
      fb_tb_pkg::fail("top", $sformatf(
                      "%0d packets after %0d idle cycles, expected %0d", u_sink.packets, idle_limit, packets));
    end
    // extra packets would land here
    repeat (200) @(posedge clk);
  endtask

  task automatic wait_writes_done(input int unsigned idle_limit);
    longint unsigned idle = 0;
    int unsigned seen = 0;
    while (idle < idle_limit) begin
      @(posedge clk);
      if (u_mem.write_log.size() != seen || u_source.pending_beats() != 0 || rx_tvalid) begin
        seen = u_mem.write_log.size();
        idle = 0;
      end else begin
        idle++;
      end
    end
  endtask

  // checks
  function automatic string header_text(input logic [BEAT_W-1:0] beat);
    return $sformatf(
        "line %0d comp %0d stripe %0d near %0d raw %0b length %0d",
        beat[H0_LINE_LSB+:LINE_W],
        beat[HDR_COMP_LSB+:2],
        beat[H0_STRIPE_LSB+:LANE_W],
        beat[H0_NEAR_LSB+:NEAR_W],
        beat[H0_RAW_BIT],
        beat[H0_LEN_LSB+:PKT_LEN_W]
    );
  endfunction

  function automatic void check_packets();
    int unsigned packet = 0;
    int unsigned beat = 0;
    int unsigned header_index = 0;
    int unsigned mismatches = 0;
    int unsigned count = u_sink.beat_queue.size();
    if (count != expected_beats.size()) begin
      fb_tb_pkg::fail("packets", $sformatf("%0d beats sent, %0d expected", count, expected_beats.size()));
    end
    if (expected_beats.size() == 0) fb_tb_pkg::fail("packets", "no expected packets to compare with");
    for (int i = 0; i < count && i < expected_beats.size(); i++) begin
      if (u_sink.beat_queue[i] !== expected_beats[i] || u_sink.last_queue[i] !== expected_last[i]) begin
        mismatches++;
        if (mismatches <= 8) begin
          fb_tb_pkg::fail("packets", $sformatf(
                          "packet %0d (%s) beat %0d: got %h%s, expected %h%s",
                          packet,
                          header_text(
                              expected_beats[header_index]
                          ),
                          beat,
                          u_sink.beat_queue[i],
                          u_sink.last_queue[i] ? " L" : "",
                          expected_beats[i],
                          expected_last[i] ? " L" : ""
                          ));
        end
      end
      if (expected_last[i]) begin
        packet++;
        beat = 0;
        header_index = i + 1;
      end else begin
        beat++;
      end
    end
    fb_tb_pkg::note("packets", $sformatf(
                    "%0d packets, %0d beats compared, %0d beats differ",
                    packet,
                    count < expected_beats.size() ? count : expected_beats.size(),
                    mismatches
                    ));
  endfunction

  // NEAR of each stripe-line as sent, from the packet headers
  function automatic void collect_near(ref logic [BEAT_W-1:0] beats[$], ref bit last[$], ref int near_of[]);
    bit at_header = 1'b1;
    near_of = new[height * LANES];
    foreach (near_of[i]) near_of[i] = -1;
    foreach (beats[i]) begin
      if (at_header && beats[i][H0_SYNC_LSB+:H0_SYNC_W] == PKT_SYNC) begin
        int line;
        int stripe;
        line   = beats[i][H0_LINE_LSB+:LINE_W];
        stripe = beats[i][H0_STRIPE_LSB+:LANE_W];
        if (line < height && stripe < LANES) near_of[line*LANES+stripe] = beats[i][H0_NEAR_LSB+:NEAR_W];
      end
      at_header = last[i];
    end
  endfunction

  // owed stripe-lines that were never written because their lane started a new frame first. Each is written
  // whole or not at all, and a lane writes its owed lines in line order, so a dropped line is never followed
  // by a written one of the same lane
  function automatic int unsigned owed_lines_dropped();
    int unsigned dropped = 0;
    for (int stripe = 0; stripe < LANES; stripe++) begin
      bit seen_dropped = 1'b0;
      for (int y = 0; y < height; y++) begin
        int touched = 0;
        if (line_state.size() == 0 || line_state[y*LANES+stripe] != 3) continue;
        for (int x = stripe * stripe_width; x < (stripe + 1) * stripe_width; x++) touched += destination_touched(x, y);
        if (touched == 0) begin
          dropped++;
          seen_dropped = 1'b1;
        end else if (touched != stripe_width) begin
          fb_tb_pkg::fail("decode", $sformatf("owed line %0d of stripe %0d written in part", y, stripe));
        end else if (seen_dropped) begin
          fb_tb_pkg::fail("decode", $sformatf("owed line %0d of stripe %0d written after a line above it was dropped", y, stripe));
        end
      end
    end
    return dropped;
  endfunction

  function automatic bit has_owed_lines();
    foreach (line_state[i]) if (line_state[i] == 3) return 1'b1;
    return 1'b0;
  endfunction

  // NEAR of each stripe-line from the packets sent when the encoder ran, else from the expected packets
  function automatic void check_destination(input bit exact);
    int near_of[];
    if (u_sink.beat_queue.size() != 0) collect_near(u_sink.beat_queue, u_sink.last_queue, near_of);
    else collect_near(expected_beats, expected_last, near_of);
    check_destination_near(exact, near_of);
  endfunction

  function automatic void check_destination_near(input bit exact, input int near_of[]);
    int unsigned mismatches = 0;
    int unsigned unwritten = 0;
    int unsigned bound_misses = 0;
    int unsigned stray = 0;
    int unsigned kept_unwritten = 0;
    int unsigned skipped = 0;
    int bits_per_pixel = container_bits(dst_fmt);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int stripe = x / stripe_width;
        int unsigned got = destination_pixel(x, y);
        int unsigned source = source_pixels[y*width+x];
        int near = near_of[y*LANES+stripe];
        int difference = int'(got) - int'(source);
        int state = line_state.size() != 0 ? line_state[y*LANES+stripe] : 0;
        if (y >= error_line_first && y < error_line_end) begin
          skipped++;
          continue;
        end
        if (state == 3 && !destination_touched(x, y)) continue;
        if (state == -1) begin
          if (destination_touched(x, y)) begin
            kept_unwritten++;
            if (kept_unwritten <= 4) begin
              fb_tb_pkg::fail("decode", $sformatf(
                              "pixel (%0d, %0d) written, the model leaves line %0d of stripe %0d unwritten",
                              x,
                              y,
                              y,
                              stripe
                              ));
            end
          end
          continue;
        end
        if (!destination_written(x, y)) begin
          unwritten++;
          if (unwritten <= 4) fb_tb_pkg::fail("decode", $sformatf("pixel (%0d, %0d) never written", x, y));
          continue;
        end
        if (recon_pixels.size() != 0 && got !== recon_pixels[y*width+x]) begin
          mismatches++;
          if (mismatches <= 8) begin
            fb_tb_pkg::fail("decode", $sformatf(
                            "pixel (%0d, %0d) stripe %0d: %0d, model %0d, source %0d",
                            x,
                            y,
                            stripe,
                            got,
                            recon_pixels[y*width+x],
                            source
                            ));
          end
        end
        if (near < 0) near = 0;
        if (((lock_mask >> stripe) & 1) != 0) near = 0;
        // a concealed line, or one left from an earlier frame, is bound by the model's values alone
        if (state == 0 && (difference > near || -difference > near)) begin
          bound_misses++;
          if (bound_misses <= 4) begin
            fb_tb_pkg::fail("decode", $sformatf("pixel (%0d, %0d) off by %0d, NEAR %0d", x, y, difference, near));
          end
        end
      end
      // nothing beyond the line
      for (int i = (width * bits_per_pixel + 7) / 8; i < dst_stride; i++) begin
        if (u_mem.byte_written(dst_base + y * dst_stride + i)) stray++;
      end
    end
    if (stray != 0) fb_tb_pkg::fail("decode", $sformatf("%0d bytes written outside the lines", stray));
    if (exact && recon_pixels.size() == 0) fb_tb_pkg::fail("decode", "no reconstruction to compare with");
    if (width * height == 0) fb_tb_pkg::fail("decode", "no pixels to compare");
    if (skipped == width * height) fb_tb_pkg::fail("decode", "every pixel lies in the error window");
    fb_tb_pkg::note("decode", $sformatf(
                    "%0d pixels compared, %0d differ from the model, %0d unwritten, %0d beyond NEAR, %0d written against the model, %0d in the error window",
                    width * height - skipped,
                    mismatches,
                    unwritten,
                    bound_misses,
                    kept_unwritten,
                    skipped
                    ));
  endfunction

  // files for checks made after the run
  function automatic void write_captured_packets(input string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fb_tb_pkg::fail("top", {"cannot write ", path});
      return;
    end
    foreach (u_sink.beat_queue[i]) $fdisplay(fd, "%0d%032h", u_sink.last_queue[i], u_sink.beat_queue[i]);
    $fclose(fd);
  endfunction

  function automatic void write_destination(input string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fb_tb_pkg::fail("top", {"cannot write ", path});
      return;
    end
    $fdisplay(fd, "%0d %0d %0d", width, height, bits);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) $fdisplay(fd, "%h", 16'(destination_pixel(x, y)));
    end
    $fclose(fd);
  endfunction

  // measurements
  // latency is a target at the 617-cycle line pace, cycles a pixel with every line or packet available at once
  function automatic void measure_encoder(input bit latency, input bit rate);
    longint unsigned worst = 0;
    int worst_line = -1;
    int unsigned lines = 0;
    int target = components == 3 ? COLOR_LATENCY_TARGET : LATENCY_TARGET;
    string unit = components == 3 ? "sample" : "pixel";
    if (u_pacer.pulse_cycle.size() < height || u_sink.packet_end_cycle.size() < height * LANES * components) begin
      fb_tb_pkg::fail("measure", $sformatf(
                      "encoder cannot be measured: %0d pulses, %0d packets",
                      u_pacer.pulse_cycle.size(),
                      u_sink.packet_end_cycle.size()
                      ));
      return;
    end
    if (latency) begin
      for (int y = 0; y < height; y++) begin
        longint unsigned start = u_pacer.pulse_cycle[y];
        longint unsigned finish = u_sink.packet_end_cycle[(y+1)*LANES*components-1];
        if (start == 0) continue;
        lines++;
        if (finish - start > worst) begin
          worst = finish - start;
          worst_line = y;
        end
      end
      $display("MEASURE encoder_latency %0d cycles (worst of %0d lines, at line %0d), target %0d, make %s", worst,
               lines, worst_line, target, make_target);
      if (check_targets && worst > target) fb_tb_pkg::fail("measure", "encoder latency over target");
    end
    if (rate) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint unsigned span;
        longint unsigned milli;
        span  = u_sink.packet_end_cycle[(height*components-1)*LANES+lane] - u_pacer.pulse_cycle[0];
        milli = span * 1000 / (stripe_width * height * components);
        $display("MEASURE encoder_cycles_per_%s lane %0d %0d.%03d (upper bound), target 1.200, make %s", unit, lane,
                 milli / 1000, milli % 1000, make_target);
        if (check_targets && milli > CPP_TARGET_MILLI) begin
          fb_tb_pkg::fail("measure", $sformatf("encoder lane %0d over 1.2 cycles a %s", lane, unit));
        end
      end
    end
  endfunction

  function automatic void measure_decoder(input bit latency, input bit rate);
    longint unsigned line_done[];
    longint unsigned lane_done[];
    longint unsigned worst = 0;
    int worst_line = -1;
    int bits_per_pixel = container_bits(dst_fmt);
    int target = components == 3 ? COLOR_LATENCY_TARGET : LATENCY_TARGET;
    string unit = components == 3 ? "sample" : "pixel";
    if (u_source.packet_end_cycle.size() < height * LANES * components || u_mem.write_log.size() == 0) begin
      fb_tb_pkg::fail("measure", $sformatf(
                      "decoder cannot be measured: %0d packets, %0d responses",
                      u_source.packet_end_cycle.size(),
                      u_mem.write_log.size()
                      ));
      return;
    end
    line_done = new[height];
    lane_done = new[LANES];
    foreach (line_done[i]) line_done[i] = 0;
    foreach (lane_done[i]) lane_done[i] = 0;

    // the first byte a burst writes names its line and stripe
    foreach (u_mem.write_log[i]) begin
      longint offset;
      int line;
      int lane;
      offset = longint'(u_mem.write_log[i].first_byte) - longint'(dst_base);
      if (components == 3 && destination_plane(longint'(u_mem.write_log[i].first_byte), offset) < 0) continue;
      if (offset < 0) continue;
      line = offset / dst_stride;
      lane = ((offset % dst_stride) * 8 / bits_per_pixel) / stripe_width;
      if (line >= height) continue;
      if (lane >= LANES) lane = LANES - 1;
      if (u_mem.write_log[i].cycle > line_done[line]) line_done[line] = u_mem.write_log[i].cycle;
      if (line == height - 1 && u_mem.write_log[i].cycle > lane_done[lane]) lane_done[lane] = u_mem.write_log[i].cycle;
    end
    if (latency) begin
      for (int y = 0; y < height; y++) begin
        longint unsigned last_beat = u_source.packet_end_cycle[(y+1)*LANES*components-1];
        if (line_done[y] <= last_beat) begin
          fb_tb_pkg::fail("measure", $sformatf("no write response for line %0d after its last packet", y));
          continue;
        end
        if (line_done[y] - last_beat > worst) begin
          worst = line_done[y] - last_beat;
          worst_line = y;
        end
      end
      $display("MEASURE decoder_latency %0d cycles (worst of %0d lines, at line %0d), target %0d, make %s", worst,
               height, worst_line, target, make_target);
      if (check_targets && worst > target) fb_tb_pkg::fail("measure", "decoder latency over target");
    end
    if (rate) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint unsigned span;
        longint unsigned milli;
        if (lane_done[lane] <= u_source.packet_end_cycle[0]) begin
          fb_tb_pkg::fail("measure", $sformatf("no write response for lane %0d on the last line", lane));
          continue;
        end
        span  = lane_done[lane] - u_source.packet_end_cycle[0];
        milli = span * 1000 / (stripe_width * height * components);
        $display("MEASURE decoder_cycles_per_%s lane %0d %0d.%03d (upper bound), target 1.200, make %s", unit, lane,
                 milli / 1000, milli % 1000, make_target);
        if (check_targets && milli > CPP_TARGET_MILLI) begin
          fb_tb_pkg::fail("measure", $sformatf("decoder lane %0d over 1.2 cycles a %s", lane, unit));
        end
      end
    end
  endfunction

  `include "tb_tests.svh"

  initial begin
    read_settings();
    $display("NOTE test %s LANES %0d MAX_BITS %0d", test, LANES, MAX_BITS);
    repeat (4) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;
    if (frame_path != "") begin
      load_frames();
      store_source_planes();
    end
    run_test(test);
    final_checks();
    fb_tb_pkg::report_result($sformatf("LANES=%0d MAX_BITS=%0d", LANES, MAX_BITS));
    if (fb_tb_pkg::error_count != 0) $fatal(1, "test %s failed", test);
    $finish;
  end

endmodule
