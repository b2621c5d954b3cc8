module fb_rx_wait_chk #(
    parameter int WAIT_BASE = 2048,
    parameter int WAIT_PER_BURST = 48,
    parameter int BURSTS_MAX = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rx_tvalid_i,
    input logic rx_tready_o,
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic axi_bvalid_i,
    input logic axi_bready_o
);

  // write bursts whose response has not returned
  int outstanding;
  logic aw_taken;
  logic b_taken;
  assign aw_taken = axi_awvalid_o && axi_awready_i;
  assign b_taken  = axi_bvalid_i && axi_bready_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding <= 0;
    else outstanding <= outstanding + int'(aw_taken) - int'(b_taken);
  end

  // the memory holds the write port back when it leaves a request untaken or all bursts wait for responses
  logic waiting;
  logic held;
  assign waiting = rx_tvalid_i && !rx_tready_o;
  assign held = (axi_awvalid_o && !axi_awready_i) || (axi_wvalid_o && !axi_wready_i) || outstanding >= BURSTS_MAX;

  // cycles of the current wait: all of them, those the block itself spends, and the bursts issued meanwhile
  longint unsigned wait_cycles;
  longint unsigned own_cycles;
  longint unsigned wait_bursts;

  // the longest waits seen, for the testbench's measurement
  longint unsigned longest_wait = 0;
  longint unsigned longest_own = 0;
  longint unsigned longest_own_bursts = 0;
  longint unsigned longest_own_total = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles <= 0;
      own_cycles  <= 0;
      wait_bursts <= 0;
    end else if (waiting) begin
      wait_cycles <= wait_cycles + 1;
      own_cycles  <= own_cycles + longint'(!held);
      wait_bursts <= wait_bursts + longint'(aw_taken);
    end else begin
      wait_cycles <= 0;
      own_cycles  <= 0;
      wait_bursts <= 0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && waiting) begin
      if (wait_cycles + 1 > longest_wait) longest_wait = wait_cycles + 1;
      if (own_cycles > longest_own) begin
        longest_own = own_cycles;
        longest_own_bursts = wait_bursts;
        longest_own_total = wait_cycles;
      end
    end
  end

  a_rx_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting |-> own_cycles <= WAIT_BASE + WAIT_PER_BURST * wait_bursts)
  else
    $error("%m: the receive port has waited %0d cycles, %0d of them not held by the memory, with %0d write bursts",
           wait_cycles, own_cycles, wait_bursts);

endmodule

bind fb_top fb_rx_wait_chk u_rx_wait_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rx_tvalid_i(rx_tvalid_i),
    .rx_tready_o(rx_tready_o),
    .axi_awvalid_o(axi_awvalid_o),
    .axi_awready_i(axi_awready_i),
    .axi_wvalid_o(axi_wvalid_o),
    .axi_wready_i(axi_wready_i),
    .axi_bvalid_i(axi_bvalid_i),
    .axi_bready_o(axi_bready_o)
);
