module fb_axi_mem #(
    parameter int ADDR_W = 32,
    parameter int DATA_W = 256,
    parameter int ID_W = 4,
    parameter string NAME = "axi_mem"
) (
    input logic clk_i,
    input logic rst_ni,

    // read slave
    input  logic [  ID_W-1:0] arid_i,
    input  logic [ADDR_W-1:0] araddr_i,
    input  logic [       7:0] arlen_i,
    input  logic [       2:0] arsize_i,
    input  logic [       1:0] arburst_i,
    input  logic              arvalid_i,
    output logic              arready_o,
    output logic [  ID_W-1:0] rid_o,
    output logic [DATA_W-1:0] rdata_o,
    output logic [       1:0] rresp_o,
    output logic              rlast_o,
    output logic              rvalid_o,
    input  logic              rready_i,

    // write slave
    input  logic [    ID_W-1:0] awid_i,
    input  logic [  ADDR_W-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [  DATA_W-1:0] wdata_i,
    input  logic [DATA_W/8-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    output logic [    ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i
);

  localparam int BYTES = DATA_W / 8;
  localparam int SIZE_CODE = $clog2(BYTES);
  localparam int PAGE_BYTES = 4096;
  localparam int ERROR_WINDOWS = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int unsigned       len;
    longint unsigned   due;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } wbeat_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [1:0]        resp;
    longint unsigned   due;
    logic [ADDR_W-1:0] addr;
    int unsigned       len;
    logic [ADDR_W-1:0] first_byte;
  } bresp_t;

  typedef struct {
    longint unsigned   cycle;
    logic [ADDR_W-1:0] addr;
    int unsigned       len;
    logic [1:0]        resp;
    logic [ADDR_W-1:0] first_byte;
  } log_t;

  // storage, one entry a data beat
  bit [DATA_W-1:0] mem[longint unsigned];
  bit [BYTES-1:0] written[longint unsigned];

  // settings
  int unsigned read_latency_min = 20;
  int unsigned read_latency_max = 100;
  int unsigned write_latency_min = 20;
  int unsigned write_latency_max = 100;
  int unsigned arready_percent = 70;
  int unsigned awready_percent = 70;
  int unsigned wready_percent = 80;
  int unsigned rvalid_gap_percent = 0;
  int unsigned max_reads_outstanding = 16;
  int unsigned max_writes_outstanding = 16;
  int unsigned write_buffer_beats = 64;
  bit require_aligned = 1'b1;

  // error windows
  bit window_used[ERROR_WINDOWS];
  logic [ADDR_W-1:0] window_low[ERROR_WINDOWS];
  logic [ADDR_W-1:0] window_high[ERROR_WINDOWS];
  logic [1:0] window_resp[ERROR_WINDOWS];
  bit window_read[ERROR_WINDOWS];
  bit window_write[ERROR_WINDOWS];

  // state
  burst_t read_queue[$];
  burst_t write_addr_queue[$];
  wbeat_t write_data_queue[$];
  bresp_t write_resp_queue[$];
  int unsigned read_beat;
  int unsigned write_beat;
  logic [1:0] write_burst_resp;
  logic [ADDR_W-1:0] write_first_byte;
  bit write_first_seen;
  longint unsigned cycle;
  int unsigned read_bursts;
  int unsigned write_bursts;
  int unsigned read_errors_injected;
  int unsigned read_error_bursts;
  bit read_burst_failed;
  int unsigned write_errors_injected;
  int unsigned write_data_first;
  log_t write_log[$];
  log_t read_log[$];

  // write addresses taken in bursts: AWREADY high for a drawn number of cycles, then low; off while the high
  // maximum is 0
  int unsigned aw_high_min = 0;
  int unsigned aw_high_max = 0;
  int unsigned aw_low_min = 0;
  int unsigned aw_low_max = 0;
  int unsigned aw_phase_left = 0;
  bit aw_phase_high = 1'b0;

  // every data beat written, with its cycle, for checks of what reached each address and when
  typedef struct {
    longint unsigned   cycle;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
  } trace_t;

  bit trace_writes = 1'b0;
  trace_t write_trace[$];

  // write responses held back (BVALID low) until released, a response already presented stays until taken
  bit hold_responses = 1'b0;

  function automatic void hold_write_responses(input bit hold);
    hold_responses = hold;
  endfunction

  // bursts whose last data beat has been taken and whose response has not
  function automatic int unsigned responses_owed();
    return write_resp_queue.size();
  endfunction

  function automatic void set_aw_bursts(input int unsigned high_min, input int unsigned high_max,
                                        input int unsigned low_min, input int unsigned low_max);
    aw_high_min = high_min;
    aw_high_max = high_max;
    aw_low_min = low_min;
    aw_low_max = low_max;
    aw_phase_left = 0;
  endfunction

  function automatic bit aw_ready_draw();
    if (aw_high_max == 0) return fb_tb_pkg::chance(awready_percent);
    if (aw_phase_left == 0) begin
      aw_phase_high = !aw_phase_high;
      aw_phase_left = aw_phase_high ? fb_tb_pkg::rand_range(aw_high_min, aw_high_max) :
          fb_tb_pkg::rand_range(aw_low_min, aw_low_max);
    end
    aw_phase_left--;
    return aw_phase_high;
  endfunction

  initial begin
    for (int i = 0; i < ERROR_WINDOWS; i++) window_used[i] = 1'b0;
    cycle = 0;
    read_bursts = 0;
    write_bursts = 0;
    read_errors_injected = 0;
    read_error_bursts = 0;
    read_burst_failed = 1'b0;
    write_errors_injected = 0;
    write_data_first = 0;
  end

  task automatic configure(input int unsigned latency_min, input int unsigned latency_max,
                           input int unsigned ready_percent, input int unsigned gap_percent);
    read_latency_min = latency_min;
    read_latency_max = latency_max;
    write_latency_min = latency_min;
    write_latency_max = latency_max;
    arready_percent = ready_percent;
    awready_percent = ready_percent;
    wready_percent = ready_percent;
    rvalid_gap_percent = gap_percent;
  endtask

  task automatic add_error_window(input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high, input logic [1:0] resp,
                                  input bit on_read, input bit on_write);
    for (int i = 0; i < ERROR_WINDOWS; i++) begin
      if (!window_used[i]) begin
        window_used[i]  = 1'b1;
        window_low[i]   = low;
        window_high[i]  = high;
        window_resp[i]  = resp;
        window_read[i]  = on_read;
        window_write[i] = on_write;
        return;
      end
    end
    fb_tb_pkg::fail(NAME, "no free error window");
  endtask

  task automatic clear_error_windows();
    for (int i = 0; i < ERROR_WINDOWS; i++) window_used[i] = 1'b0;
  endtask

  function automatic logic [1:0] window_lookup(input logic [ADDR_W-1:0] addr, input bit is_write);
    for (int i = 0; i < ERROR_WINDOWS; i++) begin
      if (window_used[i] && addr >= window_low[i] && addr < window_high[i] &&
          (is_write ? window_write[i] : window_read[i])) begin
        return window_resp[i];
      end
    end
    return RESP_OKAY;
  endfunction

  // backdoor access
  function automatic longint unsigned beat_index(input logic [ADDR_W-1:0] addr);
    return longint'(addr) / BYTES;
  endfunction

  function automatic void write_byte(input logic [ADDR_W-1:0] addr, input logic [7:0] value);
    longint unsigned index = beat_index(addr);
    int unsigned lane = addr % BYTES;
    if (!mem.exists(index)) begin
      mem[index] = '0;
      written[index] = '0;
    end
    // backdoor data does not count as written by the bus
    mem[index][lane*8+:8] = value;
  endfunction

  function automatic logic [7:0] read_byte(input logic [ADDR_W-1:0] addr);
    longint unsigned index = beat_index(addr);
    int unsigned lane = addr % BYTES;
    if (!mem.exists(index)) return 8'h00;
    return mem[index][lane*8+:8];
  endfunction

  function automatic bit byte_written(input logic [ADDR_W-1:0] addr);
    longint unsigned index = beat_index(addr);
    if (!written.exists(index)) return 1'b0;
    return written[index][addr%BYTES];
  endfunction

  function automatic void clear_region(input logic [ADDR_W-1:0] addr, input longint unsigned length);
    for (longint unsigned offset = 0; offset < length; offset += BYTES) begin
      longint unsigned index = beat_index(addr + offset);
      if (mem.exists(index)) mem.delete(index);
      if (written.exists(index)) written.delete(index);
    end
  endfunction

  function automatic logic [DATA_W-1:0] read_beat_data(input logic [ADDR_W-1:0] addr);
    longint unsigned index = beat_index(addr);
    // unwritten memory reads as a marker pattern so stray reads show up
    if (!mem.exists(index)) return {(DATA_W / 32) {32'hDEAD_BEEF}};
    return mem[index];
  endfunction

  function automatic void write_beat_data(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                                          input logic [BYTES-1:0] strb);
    longint unsigned index = beat_index(addr);
    if (!mem.exists(index)) begin
      mem[index] = '0;
      written[index] = '0;
    end
    for (int i = 0; i < BYTES; i++) begin
      if (strb[i]) begin
        mem[index][i*8+:8] = data[i*8+:8];
        written[index][i]  = 1'b1;
      end
    end
  endfunction

  function automatic string burst_text(input logic [ADDR_W-1:0] addr, input logic [7:0] len);
    return $sformatf("addr %h len %0d", addr, len);
  endfunction

  // request checks shared by both address channels
  function automatic void check_request(input string channel, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst);
    longint unsigned first = longint'(addr);
    longint unsigned last = first + (longint'(len) + 1) * BYTES - 1;
    if (burst !== BURST_INCR) fb_tb_pkg::fail(NAME, {channel, " burst type not INCR, ", burst_text(addr, len)});
    if (size !== 3'(SIZE_CODE)) fb_tb_pkg::fail(NAME, {channel, " size not the bus width, ", burst_text(addr, len)});
    if (first / PAGE_BYTES != last / PAGE_BYTES) begin
      fb_tb_pkg::fail(NAME, {channel, " burst crosses a 4 KB boundary, ", burst_text(addr, len)});
    end
    if (require_aligned && (addr % BYTES) != 0) begin
      fb_tb_pkg::fail(NAME, {channel, " address not aligned to the bus width, ", burst_text(addr, len)});
    end
  endfunction

  initial begin
    arready_o = 1'b0;
    rvalid_o  = 1'b0;
    rlast_o   = 1'b0;
    awready_o = 1'b0;
    wready_o  = 1'b0;
    bvalid_o  = 1'b0;
  end

  // read channels
  // edge count shared by every bus model, read as the number of the current edge
  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_queue.delete();
      read_beat = 0;
      read_burst_failed = 1'b0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= RESP_OKAY;
      rlast_o <= 1'b0;
    end else begin

      if (arvalid_i && arready_o) begin
        burst_t request;
        check_request("read", araddr_i, arlen_i, arsize_i, arburst_i);
        request.id   = arid_i;
        request.addr = araddr_i;
        request.len  = arlen_i;
        request.due  = cycle + fb_tb_pkg::rand_range(read_latency_min, read_latency_max);
        read_queue.push_back(request);
        read_bursts++;
        read_log.push_back('{cycle, araddr_i, arlen_i, RESP_OKAY, araddr_i});
      end
      arready_o <= (read_queue.size() < max_reads_outstanding) && fb_tb_pkg::chance(arready_percent);

      if (rvalid_o && rready_i) begin
        if (rresp_o != RESP_OKAY) read_burst_failed = 1'b1;
        if (read_beat == read_queue[0].len) begin
          if (read_burst_failed) read_error_bursts++;
          read_burst_failed = 1'b0;
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end

      // a presented beat stays until taken
      if (!(rvalid_o && !rready_i)) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle && !fb_tb_pkg::chance(rvalid_gap_percent)) begin
          logic [ADDR_W-1:0] beat_addr;
          logic [1:0] resp;
          beat_addr = read_queue[0].addr + ADDR_W'(read_beat * BYTES);
          resp = window_lookup(beat_addr, 1'b0);
          if (resp != RESP_OKAY) read_errors_injected++;
          rvalid_o <= 1'b1;
          rid_o <= read_queue[0].id;
          rdata_o <= read_beat_data(beat_addr);
          rresp_o <= resp;
          rlast_o <= (read_beat == read_queue[0].len);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end
    end
  end

  // write channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_queue.delete();
      write_data_queue.delete();
      write_resp_queue.delete();
      write_beat = 0;
      write_burst_resp = RESP_OKAY;
      write_first_seen = 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= RESP_OKAY;
    end else begin
      if (awvalid_i && awready_o) begin
        burst_t request;
        check_request("write", awaddr_i, awlen_i, awsize_i, awburst_i);
        request.id   = awid_i;
        request.addr = awaddr_i;
        request.len  = awlen_i;
        request.due  = 0;
        write_addr_queue.push_back(request);
        write_bursts++;
      end

      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        if (write_addr_queue.size() == 0) write_data_first++;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        write_data_queue.push_back(beat);
      end

      // data may arrive ahead of its address
      while (write_addr_queue.size() != 0 && write_data_queue.size() != 0) begin
        wbeat_t beat;
        logic [ADDR_W-1:0] beat_addr;
        logic [1:0] resp;
        bit is_last;
        beat = write_data_queue.pop_front();
        beat_addr = write_addr_queue[0].addr + ADDR_W'(write_beat * BYTES);
        is_last = (write_beat == write_addr_queue[0].len);
        if (beat.last !== is_last) begin
          fb_tb_pkg::fail(NAME, $sformatf(
                          "WLAST %0b on beat %0d of %s",
                          beat.last,
                          write_beat,
                          burst_text(
                              write_addr_queue[0].addr, 8'(write_addr_queue[0].len)
                          )
                          ));
        end
        // first byte the burst writes, which names the stripe where stripes share a beat
        if (!write_first_seen && beat.strb != '0) begin
          for (int i = BYTES - 1; i >= 0; i--) if (beat.strb[i]) write_first_byte = beat_addr + ADDR_W'(i);
          write_first_seen = 1'b1;
        end
        resp = window_lookup(beat_addr, 1'b1);
        if (resp != RESP_OKAY) begin
          write_burst_resp = resp;
        end else begin
          write_beat_data(beat_addr, beat.data, beat.strb);
          if (trace_writes) write_trace.push_back('{cycle, beat_addr, beat.data, beat.strb});
        end
        if (is_last) begin
          bresp_t response;
          response.id = write_addr_queue[0].id;
          response.resp = write_burst_resp;
          response.due = cycle + fb_tb_pkg::rand_range(write_latency_min, write_latency_max);
          response.addr = write_addr_queue[0].addr;
          response.len = write_addr_queue[0].len;
          response.first_byte = write_first_seen ? write_first_byte : write_addr_queue[0].addr;
          write_first_seen = 1'b0;
          if (write_burst_resp != RESP_OKAY) write_errors_injected++;
          write_resp_queue.push_back(response);
          void'(write_addr_queue.pop_front());
          write_beat = 0;
          write_burst_resp = RESP_OKAY;
        end else begin
          write_beat++;
        end
      end

      awready_o <= (write_addr_queue.size() + write_resp_queue.size() < max_writes_outstanding) && aw_ready_draw();
      wready_o <= (write_data_queue.size() < write_buffer_beats) && fb_tb_pkg::chance(wready_percent);

      if (bvalid_o && bready_i) begin
        write_log.push_back('{cycle, write_resp_queue[0].addr, write_resp_queue[0].len, bresp_o,
                            write_resp_queue[0].first_byte});
        void'(write_resp_queue.pop_front());
      end
      if (!(bvalid_o && !bready_i)) begin
        if (write_resp_queue.size() != 0 && write_resp_queue[0].due <= cycle && !hold_responses) begin
          bvalid_o <= 1'b1;
          bid_o <= write_resp_queue[0].id;
          bresp_o <= write_resp_queue[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

  function automatic bit idle();
    return read_queue.size() == 0 && write_addr_queue.size() == 0 && write_data_queue.size() == 0 &&
        write_resp_queue.size() == 0 && !rvalid_o && !bvalid_o;
  endfunction

  // master side protocol
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_o |=> arvalid_i && $stable(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else fb_tb_pkg::fail(NAME, "AR request changed or withdrawn before ready");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_o |=> awvalid_i && $stable(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else fb_tb_pkg::fail(NAME, "AW request changed or withdrawn before ready");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_o |=> wvalid_i && $stable(
      {wdata_i, wstrb_i, wlast_i}
  ))
  else fb_tb_pkg::fail(NAME, "W beat changed or withdrawn before ready");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}
  ))
  else fb_tb_pkg::fail(NAME, "unknown valid or ready from the master");

  // idle ports are checked from the second edge of a reset, because a simulation from a random start state
  // applies an asynchronous reset whose internal net starts low only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !arvalid_i && !awvalid_i && !wvalid_i)
  else fb_tb_pkg::fail(NAME, "master request while in reset");

  // the design never holds rready low, so a stall here is a finding of its own
  c_read_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvalid_o && !rready_i);

endmodule
