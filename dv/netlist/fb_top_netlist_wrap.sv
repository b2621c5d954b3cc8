// The netlist's top is renamed fb_top_netlist when it is copied into the build folder, and has no
// parameters. Its build is given by NETLIST_LANES, NETLIST_MAX_BITS and NETLIST_COLOR, so that a testbench
// built for another one stops at time 0.
`ifndef NETLIST_LANES
`define NETLIST_LANES 0
`endif
`ifndef NETLIST_MAX_BITS
`define NETLIST_MAX_BITS 0
`endif
`ifndef NETLIST_COLOR
`define NETLIST_COLOR -1
`endif

module fb_top #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    input wire clk_i,
    input wire rst_ni,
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
    input wire lines_ready_i,
    input wire frame_start_i,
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
    output wire [127:0] tx_tdata_o,
    output wire tx_tlast_o,
    output wire tx_tvalid_o,
    input wire tx_tready_i,
    input wire [127:0] rx_tdata_i,
    input wire rx_tlast_i,
    input wire rx_tvalid_i,
    output wire rx_tready_o,
    output wire irq_o
);

  initial begin
    if (LANES != `NETLIST_LANES || MAX_BITS != `NETLIST_MAX_BITS || COLOR != `NETLIST_COLOR || ADDR_W != 32) begin
      $fatal(1, "netlist LANES %0d MAX_BITS %0d COLOR %0d, testbench LANES %0d MAX_BITS %0d COLOR %0d ADDR_W %0d",
             `NETLIST_LANES, `NETLIST_MAX_BITS, `NETLIST_COLOR, LANES, MAX_BITS, COLOR, ADDR_W);
    end
  end

  fb_top_netlist u_netlist (.*);

  // The testbench reads two records of bound checkers inside the RTL, which a netlist does not have: the
  // length each lane reports to rate control, and the context stores at band ends. The first is taken from
  // the packer's registers in the netlist, by the assigns that dv/netlist/line_lengths.py writes. The second
  // is not compared on a netlist, and the request for it is answered with a note.
  fb_netlist_rate u_rate ();
  fb_netlist_ctxstore u_ctxstore_chk ();

  logic [`NETLIST_LANES-1:0] line_done;
  logic [12:0] line_bits[`NETLIST_LANES];
  `include "fb_netlist_lines.svh"

  // sampled between edges, so that the update of the registers at an edge is not raced
  always @(negedge clk_i or negedge rst_ni) begin
    for (int lane = 0; lane < `NETLIST_LANES; lane++) begin
      if (!rst_ni) begin
        u_rate.u_rate_chk.reported_bits[lane].delete();
      end else if (line_done[lane]) begin
        u_rate.u_rate_chk.reported_bits[lane].push_back(int'(line_bits[lane]));
      end
    end
  end

endmodule

module fb_netlist_rate;
  fb_netlist_rate_record u_rate_chk ();
endmodule

module fb_netlist_rate_record;
  int reported_bits[`NETLIST_LANES][$];
endmodule

module fb_netlist_ctxstore;
  bit check_request = 1'b0;
  bit check_done = 1'b0;

  always @(posedge check_request) begin
    $display("NOTE ctxstore: the context stores are not compared on a netlist");
    check_done = 1'b1;
  end
endmodule
