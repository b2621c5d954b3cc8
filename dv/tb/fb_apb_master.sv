module fb_apb_master #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter int TIMEOUT_CYCLES = 1000,
    parameter string NAME = "apb"
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic [  ADDR_W-1:0] paddr_o,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [  DATA_W-1:0] pwdata_o,
    output logic [DATA_W/8-1:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic [  DATA_W-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  int unsigned transfers = 0;
  int unsigned error_responses = 0;
  int unsigned last_wait_cycles = 0;

  initial begin : idle_bus
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  typedef struct {
    logic [ADDR_W-1:0]   addr;
    bit                  write;
    logic [DATA_W-1:0]   wdata;
    logic [DATA_W/8-1:0] strb;
  } request_t;

  request_t requests[$];
  logic [DATA_W-1:0] result_data[int unsigned];
  bit result_error[int unsigned];
  int unsigned issued = 0;
  int unsigned completed = 0;

  // one process drives the bus, callers queue a request and wait for their turn, which keeps every call
  // site small
  task automatic transfer(input logic [ADDR_W-1:0] addr, input bit write, input logic [DATA_W-1:0] wdata,
                          input logic [DATA_W/8-1:0] strb, output logic [DATA_W-1:0] rdata, output bit slverr);
    int unsigned ticket = issued;
    issued++;
    requests.push_back('{addr, write, wdata, strb});
    wait (completed > ticket);
    rdata  = result_data[ticket];
    slverr = result_error[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
  endtask

  // signals change on the falling edge so that both simulators see them settled at the rising edge
  initial begin
    forever begin
      request_t request;
      int unsigned waited;
      wait (requests.size() != 0);
      request = requests.pop_front();
      waited  = 0;
      @(negedge clk_i);
      psel_o = 1'b1;
      penable_o = 1'b0;
      pwrite_o = request.write;
      paddr_o = request.addr;
      pwdata_o = request.write ? request.wdata : '0;
      pstrb_o = request.write ? request.strb : '0;
      pprot_o = '0;
      @(negedge clk_i);
      penable_o = 1'b1;
      forever begin
        #1;
        if (pready_i === 1'b1) break;
        waited++;
        if (waited > TIMEOUT_CYCLES) begin
          fb_tb_pkg::fail(NAME, $sformatf("no PREADY for %0d cycles at %h", TIMEOUT_CYCLES, request.addr));
          break;
        end
        @(negedge clk_i);
      end
      result_data[completed]  = prdata_i;
      result_error[completed] = (pslverr_i === 1'b1);
      if (pslverr_i === 1'b1) error_responses++;
      last_wait_cycles = waited;
      @(negedge clk_i);
      transfers++;
      psel_o = 1'b0;
      penable_o = 1'b0;
      pwrite_o = 1'b0;
      completed++;
    end
  end

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data, input bit expect_error = 1'b0,
                           input logic [DATA_W/8-1:0] strb = '1);
    logic [DATA_W-1:0] unused;
    bit slverr;
    transfer(addr, 1'b1, data, strb, unused, slverr);
    if (slverr !== expect_error) begin
      fb_tb_pkg::fail(NAME, $sformatf("write %h = %h: PSLVERR %0b, expected %0b", addr, data, slverr, expect_error));
    end
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data, input bit expect_error = 1'b0);
    bit slverr;
    transfer(addr, 1'b0, '0, '0, data, slverr);
    if (slverr !== expect_error) begin
      fb_tb_pkg::fail(NAME, $sformatf("read %h: PSLVERR %0b, expected %0b", addr, slverr, expect_error));
    end
  endtask

  task automatic apb_check(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] expected,
                           input logic [DATA_W-1:0] mask = '1, input string what = "");
    logic [DATA_W-1:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fb_tb_pkg::fail(NAME, $sformatf("read %h %s: %h, expected %h under mask %h", addr, what, data, expected, mask));
    end
  endtask

  // slave side protocol
  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_o && penable_o |-> !$isunknown(pready_i))
  else fb_tb_pkg::fail(NAME, "PREADY unknown in the access phase");

  a_rdata_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_o && penable_o && pready_i && !pwrite_o && !pslverr_i |-> !$isunknown(
      prdata_i
  ))
  else fb_tb_pkg::fail(NAME, "PRDATA unknown on a completed read");

endmodule
