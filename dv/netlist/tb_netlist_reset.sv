`timescale 1ns / 10ps

module tb_netlist_reset;

  localparam realtime HALF_PERIOD = 6.25;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // peers held in reset: handshake inputs low, data unknown
  logic [11:0] paddr = 'x;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'bx;
  logic [31:0] pwdata = 'x;
  logic [3:0] pstrb = 'x;
  logic [2:0] pprot = 'x;
  logic lines_ready = 1'b0;
  logic frame_start = 1'b0;
  logic arready = 1'b0;
  logic [3:0] rid = 'x;
  logic [255:0] rdata = 'x;
  logic [1:0] rresp = 'x;
  logic rlast = 1'bx;
  logic rvalid = 1'b0;
  logic awready = 1'b0;
  logic wready = 1'b0;
  logic [3:0] bid = 'x;
  logic [1:0] bresp = 'x;
  logic bvalid = 1'b0;
  logic tx_tready = 1'b0;
  logic [127:0] rx_tdata = 'x;
  logic rx_tlast = 1'bx;
  logic rx_tvalid = 1'b0;

  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [3:0] arid;
  wire [31:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire arvalid;
  wire rready;
  wire [3:0] awid;
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire awvalid;
  wire [255:0] wdata;
  wire [31:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;
  wire [127:0] tx_tdata;
  wire tx_tlast;
  wire tx_tvalid;
  wire rx_tready;
  wire irq;

  // the renamed top of the netlist copy, which the RTL does not define
  fb_top_netlist dut (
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

  // control outputs, every output but the fields carried under a valid
  localparam int CONTROLS = 12;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "pready_o",
      "pslverr_o",
      "axi_arvalid_o",
      "axi_rready_o",
      "axi_awvalid_o",
      "axi_wvalid_o",
      "axi_wlast_o",
      "axi_bready_o",
      "tx_tvalid_o",
      "tx_tlast_o",
      "rx_tready_o",
      "irq_o"
  };
  wire [CONTROLS-1:0] controls = {
    irq, rx_tready, tx_tlast, tx_tvalid, bready, wlast, wvalid, awvalid, rready, arvalid, pslverr, pready
  };

  int unsigned idle_checked = 0;
  int unsigned not_idle = 0;
  int unsigned checked = 0;
  int unsigned unknown = 0;
  int unsigned first_unknown[CONTROLS];
  bit seen_unknown[CONTROLS];

  task automatic count_unknown(input int index, input int cycle);
    unknown++;
    if (!seen_unknown[index]) begin
      seen_unknown[index] = 1'b1;
      first_unknown[index] = cycle;
    end
  endtask

  // every control output low until the release has passed the synchronizer
  task automatic check_idle(input string when);
    idle_checked++;
    if (controls !== '0) begin
      not_idle++;
      $display("not idle %s: %b (irq first, pready last)", when, controls);
    end
  endtask

  initial begin
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_idle($sformatf("at edge %0d in the reset", cycle));
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle == 0) check_idle("at the first edge after the release");
      for (int i = 0; i < CONTROLS; i++) begin
        checked++;
        if ($isunknown(controls[i])) count_unknown(i, cycle);
      end
    end

    for (int i = 0; i < CONTROLS; i++) begin
      if (seen_unknown[i]) begin
        $display("unknown: %s from edge %0d after the reset", CONTROL_NAMES[i], first_unknown[i]);
      end
    end
    if (checked != CONTROLS * CHECK_CYCLES) begin
      $error("%0d samples taken, %0d expected", checked, CONTROLS * CHECK_CYCLES);
      $display("FAIL netlist_reset");
    end else if (unknown != 0) begin
      $error("%0d of %0d samples of the control outputs are unknown", unknown, checked);
      $display("FAIL netlist_reset");
    end else if (idle_checked != RESET_CYCLES + 1 || not_idle != 0) begin
      $error("%0d of %0d samples in the reset are not idle", not_idle, idle_checked);
      $display("FAIL netlist_reset");
    end else begin
      $display("%0d ports idle at %0d edges in the reset, all of them known at each of %0d edges after it",
               CONTROLS, idle_checked, CHECK_CYCLES);
      $display("PASS netlist_reset");
    end
    $finish;
  end

endmodule
