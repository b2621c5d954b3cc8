// tests of tb_top, selected by +test=NAME

localparam logic [31:0] STATUS_IDLE_VALUE = (32'd1 << STATUS_ENC_IDLE_BIT) | (32'd1 << STATUS_DEC_IDLE_BIT);
localparam int STOP_TIMEOUT_CYCLES = 65536;

logic [11:0] unmapped_offsets[8] = '{12'h018, 12'h01C, 12'h028, 12'h02C, 12'h068, 12'h07C, 12'h0B4, 12'hFFC};

typedef struct {
  logic [11:0] addr;
  logic [31:0] mask;
  string name;
} rw_t;

task automatic check_register(input logic [11:0] addr, input logic [31:0] expected, input string what);
  u_apb.apb_check(addr, expected, 32'hFFFF_FFFF, what);
endtask

task automatic check_counter(input logic [11:0] addr, input int unsigned expected, input string what);
  logic [31:0] value;
  reg_read(addr, value);
  if (value != expected) fb_tb_pkg::fail("counters", $sformatf("%s is %0d, expected %0d", what, value, expected));
endtask

task automatic check_irq_bit(input int bit_index, input string what);
  logic [31:0] value;
  reg_read(REG_IRQ_STATUS, value);
  if (!value[bit_index]) fb_tb_pkg::fail("irq", {what, " not set in IRQ_STATUS"});
  if (irq !== 1'b1) fb_tb_pkg::fail("irq", {"interrupt low with ", what, " set and enabled"});
endtask

task automatic report_counters();
  logic [31:0] values[COUNTERS];
  for (int i = 0; i < COUNTERS; i++) reg_read(REG_ENC_LINES + 12'(4 * i), values[i]);
  fb_tb_pkg::note("counters", $sformatf(
                  "enc_lines %0d dec_lines %0d enc_frames %0d dec_frames %0d raw %0d crc %0d hdr %0d lost %0d concealed %0d rd_err %0d wr_err %0d sync %0d",
                  values[0],
                  values[1],
                  values[2],
                  values[3],
                  values[4],
                  values[5],
                  values[6],
                  values[7],
                  values[8],
                  values[9],
                  values[10],
                  values[11]
                  ));
endtask

// RAW_LINES against the raw component-lines of the model's packets, where the script gives them
task automatic check_raw_lines();
  int expected;
  if ($value$plusargs("exp_raw_lines=%d", expected)) check_counter(REG_RAW_LINES, expected, "RAW_LINES");
endtask

task automatic check_clean_counters();
  logic [11:0] counters[7] = '{
      REG_CRC_ERRORS,
      REG_HDR_ERRORS,
      REG_LOST_LINES,
      REG_CONCEALED_LINES,
      REG_RD_ERRORS,
      REG_WR_ERRORS,
      REG_SYNC_ERRORS
  };
  foreach (counters[i]) check_counter(counters[i], 0, $sformatf("error counter at %h", counters[i]));
endtask

function automatic int required_plusarg(input string name);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  fb_tb_pkg::fail("top", {"+", name, "= is needed by this test"});
  return -1;
endfunction

// the monitor's status call: lines done, CRC errors, concealed lines and the largest NEAR seen
task automatic monitor_status(output logic [31:0] lines_done, output logic [31:0] crc_errors,
                              output logic [31:0] concealed_lines, output logic [31:0] near_max_seen);
  reg_read(REG_DEC_LINES, lines_done);
  reg_read(REG_CRC_ERRORS, crc_errors);
  reg_read(REG_CONCEALED_LINES, concealed_lines);
  reg_read(REG_NEAR_MAX_SEEN, near_max_seen);
  near_max_seen = near_max_seen & 32'hF;
endtask

// counters and interrupt after a run with link faults, against the model's decode of the same stream
task automatic check_loss_counters(input bit encoder_ran);
  logic [31:0] lines_done, crc_errors, concealed_lines, near_max_seen, value;
  logic [31:0] expected_irq = '0;
  int exp_lines = required_plusarg("exp_dec_lines");
  int exp_crc = required_plusarg("exp_crc");
  int exp_hdr = required_plusarg("exp_hdr");
  int exp_lost = required_plusarg("exp_lost");
  int exp_concealed = required_plusarg("exp_concealed");
  int exp_near_max = required_plusarg("exp_near_max");
  int exp_dec_frames = required_plusarg("exp_dec_frames");
  // the model writes owed lines at once, so a line dropped at a new frame is concealed and written in its counts
  if (has_owed_lines()) begin
    int unsigned dropped = owed_lines_dropped();
    if (dropped == 0) fb_tb_pkg::fail("counters", "no owed line was left when its lane started a new frame");
    fb_tb_pkg::note("counters", $sformatf("%0d owed stripe-lines left unwritten at a new frame", dropped));
    exp_lines -= dropped;
    exp_concealed -= dropped;
  end
  monitor_status(lines_done, crc_errors, concealed_lines, near_max_seen);
  if (lines_done != exp_lines)
    fb_tb_pkg::fail("counters", $sformatf("DEC_LINES is %0d, the model gives %0d", lines_done, exp_lines));
  if (crc_errors != exp_crc)
    fb_tb_pkg::fail("counters", $sformatf("CRC_ERRORS is %0d, the model gives %0d", crc_errors, exp_crc));
  if (concealed_lines != exp_concealed) begin
    fb_tb_pkg::fail("counters", $sformatf(
                    "CONCEALED_LINES is %0d, the model gives %0d", concealed_lines, exp_concealed));
  end
  if (near_max_seen != exp_near_max) begin
    fb_tb_pkg::fail("counters", $sformatf("NEAR_MAX_SEEN is %0d, the model gives %0d", near_max_seen, exp_near_max));
  end
  check_counter(REG_LOST_LINES, exp_lost, "LOST_LINES");
  check_counter(REG_DEC_FRAMES, exp_dec_frames, "DEC_FRAMES");
  check_counter(REG_HDR_ERRORS, exp_hdr, "HDR_ERRORS");
  if (u_coverage.header_errors() != exp_hdr || u_coverage.crc_errors() != exp_crc) begin
    fb_tb_pkg::fail("coverage", $sformatf(
                    "the receive classes give %0d header and %0d CRC errors, the model %0d and %0d",
                    u_coverage.header_errors(), u_coverage.crc_errors(), exp_hdr, exp_crc));
  end
  check_counter(REG_WR_ERRORS, u_mem.write_errors_injected, "WR_ERRORS");
  check_counter(REG_RD_ERRORS, u_mem.read_error_bursts, "RD_ERRORS");
  check_counter(REG_SYNC_ERRORS, 0, "SYNC_ERRORS");

  // every IRQ_STATUS bit, set or clear, follows from the counts
  if (encoder_ran) expected_irq[IRQ_ENC_FRAME_BIT] = 1'b1;
  if (exp_dec_frames != 0) expected_irq[IRQ_DEC_FRAME_BIT] = 1'b1;
  if (exp_crc != 0) expected_irq[IRQ_CRC_ERR_BIT] = 1'b1;
  if (exp_lost != 0 || exp_concealed != 0) expected_irq[IRQ_LOST_BIT] = 1'b1;
  if (u_mem.write_errors_injected != 0 || u_mem.read_error_bursts != 0) expected_irq[IRQ_AXI_ERR_BIT] = 1'b1;
  if (exp_hdr != 0) expected_irq[IRQ_HDR_ERR_BIT] = 1'b1;
  reg_read(REG_IRQ_STATUS, value);
  if (value != expected_irq) begin
    fb_tb_pkg::fail("irq", $sformatf("IRQ_STATUS is %h, the counts give %h", value, expected_irq));
  end
  if (irq !== (expected_irq != 0)) fb_tb_pkg::fail("irq", $sformatf("irq_o %b with IRQ_STATUS %h", irq, value));
endtask

task automatic wait_status_bit(input int bit_index, input bit value, input int unsigned limit, input string what);
  logic [31:0] status;
  for (int unsigned i = 0; i < limit; i++) begin
    reg_read(REG_STATUS, status);
    if (status[bit_index] == value) return;
    repeat (20) @(posedge clk);
  end
  fb_tb_pkg::fail("status", {what, " not reached"});
endtask

task automatic check_unmapped(input logic [11:0] offset);
  logic [31:0] value;
  u_apb.apb_read(offset, value, 1'b1);
  if (value !== 32'h0) fb_tb_pkg::fail("registers", $sformatf("unmapped read at %h returned %h", offset, value));
  u_apb.apb_write(offset, 32'hFFFF_FFFF, 1'b1);
endtask

// writable bits of each RW register, ones written then a pattern then zeros
task automatic check_register_table();
  rw_t table_rw[$];
  logic [31:0] lock_bits;
  lock_bits = ((32'd1 << LANES) - 1) << NEAR_LOCK_LSB;
  table_rw.push_back('{REG_CTRL, 32'h0000_0003, "CTRL"});
  table_rw.push_back('{REG_IRQ_ENABLE, 32'h0000_00FF, "IRQ_ENABLE"});
  table_rw.push_back('{REG_FRAME_SIZE, 32'h0FFF_1FFF, "FRAME_SIZE"});
  table_rw.push_back('{REG_FRAME_FMT, 32'h0000_031F, "FRAME_FMT"});
  table_rw.push_back('{REG_SRC_BASE_LO, 32'hFFFF_FFE0, "SRC_BASE_LO"});
  table_rw.push_back('{REG_SRC_BASE_HI, 32'h0000_0000, "SRC_BASE_HI"});
  table_rw.push_back('{REG_SRC_STRIDE, 32'hFFFF_FFE0, "SRC_STRIDE"});
  table_rw.push_back('{REG_SRC_FMT, 32'h0000_0003, "SRC_FMT"});
  table_rw.push_back('{REG_DST_BASE_LO, 32'hFFFF_FFE0, "DST_BASE_LO"});
  table_rw.push_back('{REG_DST_BASE_HI, 32'h0000_0000, "DST_BASE_HI"});
  table_rw.push_back('{REG_DST_STRIDE, 32'hFFFF_FFE0, "DST_STRIDE"});
  table_rw.push_back('{REG_DST_FMT, 32'h0000_0003, "DST_FMT"});
  if (COLOR != 0) begin
    table_rw.push_back('{REG_SRC_BASE1_LO, 32'hFFFF_FFE0, "SRC_BASE1_LO"});
    table_rw.push_back('{REG_SRC_BASE1_HI, 32'h0000_0000, "SRC_BASE1_HI"});
    table_rw.push_back('{REG_SRC_BASE2_LO, 32'hFFFF_FFE0, "SRC_BASE2_LO"});
    table_rw.push_back('{REG_SRC_BASE2_HI, 32'h0000_0000, "SRC_BASE2_HI"});
    table_rw.push_back('{REG_DST_BASE1_LO, 32'hFFFF_FFE0, "DST_BASE1_LO"});
    table_rw.push_back('{REG_DST_BASE1_HI, 32'h0000_0000, "DST_BASE1_HI"});
    table_rw.push_back('{REG_DST_BASE2_LO, 32'hFFFF_FFE0, "DST_BASE2_LO"});
    table_rw.push_back('{REG_DST_BASE2_HI, 32'h0000_0000, "DST_BASE2_HI"});
  end
  table_rw.push_back('{REG_NEAR, 32'h0000_000F | lock_bits, "NEAR"});
  table_rw.push_back('{REG_BUDGET, 32'h00FF_FFFF, "BUDGET"});
  table_rw.push_back('{REG_RATE, 32'h0000_FF01, "RATE"});
  table_rw.push_back('{REG_RATE_THRESH, 32'hFFFF_FFFF, "RATE_THRESH"});
  table_rw.push_back('{REG_THRESH_A, 32'hFFFF_FFFF, "THRESH_A"});
  table_rw.push_back('{REG_THRESH_B, 32'h0000_FFFF, "THRESH_B"});

  // reset values of the configuration registers, all zero
  foreach (table_rw[i]) check_register(table_rw[i].addr, 32'h0, {table_rw[i].name, " reset value"});
  check_register(REG_STATUS, STATUS_IDLE_VALUE, "STATUS reset value");

  foreach (table_rw[i]) begin
    u_apb.apb_write(table_rw[i].addr, 32'hFFFF_FFFF);
    if (u_apb.last_wait_cycles != 0) fb_tb_pkg::fail("registers", {table_rw[i].name, " write had wait states"});
    check_register(table_rw[i].addr, table_rw[i].mask, {table_rw[i].name, " after writing ones"});
    if (u_apb.last_wait_cycles != 0) fb_tb_pkg::fail("registers", {table_rw[i].name, " read had wait states"});
    u_apb.apb_write(table_rw[i].addr, 32'h5A5A_A5A5);
    check_register(table_rw[i].addr, 32'h5A5A_A5A5 & table_rw[i].mask, {table_rw[i].name, " after a pattern"});
    u_apb.apb_write(table_rw[i].addr, 32'h0);
    check_register(table_rw[i].addr, 32'h0, {table_rw[i].name, " after writing zeros"});
  end

  // read-only, write-one-to-clear and counters keep zero under writes of ones
  u_apb.apb_write(REG_STATUS, 32'hFFFF_FFFF);
  check_register(REG_STATUS, STATUS_IDLE_VALUE, "STATUS after a write");
  u_apb.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  check_register(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after writing ones");
  for (int i = 0; i < COUNTERS; i++) begin
    u_apb.apb_write(REG_ENC_LINES + 12'(4 * i), 32'hFFFF_FFFF);
    check_register(REG_ENC_LINES + 12'(4 * i), 32'h0, $sformatf("counter %0d after a write", i));
  end
  u_apb.apb_write(REG_NEAR_MAX_SEEN, 32'hFFFF_FFFF);
  check_register(REG_NEAR_MAX_SEEN, 32'h0, "NEAR_MAX_SEEN after a write");

  // holes in the map, with the color base registers in a build without color
  foreach (unmapped_offsets[i]) check_unmapped(unmapped_offsets[i]);
  if (COLOR == 0) for (logic [11:0] offset = 12'h0C0; offset <= 12'h0DC; offset += 12'h4) check_unmapped(offset);
endtask

// reset values, access types and unmapped addresses, from the register map
task automatic test_reg_reset();
  logic [31:0] build;
  build = (32'(FORMAT_VERSION) << BUILD_VERSION_LSB) | (32'(ADDR_W) << BUILD_ADDR_W_LSB) |
      (32'(MAX_BITS) << BUILD_MAX_BITS_LSB) | (32'(COLOR != 0) << BUILD_COLOR_BIT) | (32'(LANES) << BUILD_LANES_LSB);
  check_register(REG_ID, REG_ID_VALUE, "ID");
  check_register(REG_BUILD, build, "BUILD");
  check_register(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
  for (int i = 0; i < COUNTERS; i++) check_register(REG_ENC_LINES + 12'(4 * i), 32'h0, $sformatf("counter %0d", i));
  check_register(REG_NEAR_MAX_SEEN, 32'h0, "NEAR_MAX_SEEN");
  check_register_table();

  // read-only registers keep their value
  u_apb.apb_write(REG_ID, 32'h0);
  check_register(REG_ID, REG_ID_VALUE, "ID after a write");
  u_apb.apb_write(REG_BUILD, 32'h0);
  check_register(REG_BUILD, build, "BUILD after a write");
  if (irq !== 1'b0) fb_tb_pkg::fail("registers", "interrupt raised with no event");
endtask

// an access in the first cycle after reset, then after a second reset
task automatic test_reg_after_reset();
  check_register(REG_ID, REG_ID_VALUE, "ID in the first cycle after reset");
  reg_write(REG_FRAME_SIZE, 32'h0040_0040);
  reset_block(7);
  check_register(REG_FRAME_SIZE, 32'h0, "FRAME_SIZE in the first cycle after a second reset");
  test_reg_reset();
endtask

// checks made once after every test, as the test asks for them
bit final_packets = 1'b0;
bit final_destination = 1'b0;
bit final_exact = 1'b0;
bit final_encoder_latency = 1'b0;
bit final_encoder_rate = 1'b0;
bit final_decoder_latency = 1'b0;
bit final_decoder_rate = 1'b0;
bit final_context_stores = 1'b0;

task automatic final_checks();
  string events_path;
  if (final_packets) check_packets();
  if (final_destination) check_destination_planes(final_exact);
  if (capture_path != "") write_captured_packets(capture_path);
  if (destination_path != "") begin
    for (int k = 0; k < components; k++) begin
      if (components > 1) select_plane(k);
      write_destination(k == 0 ? destination_path : $sformatf("%s_c%0d", destination_path, k));
    end
    if (components > 1) select_plane(0);
  end
  if (final_encoder_latency || final_encoder_rate) measure_encoder(final_encoder_latency, final_encoder_rate);
  if (final_decoder_latency || final_decoder_rate) measure_decoder(final_decoder_latency, final_decoder_rate);
  if (final_context_stores) begin
    dut.u_ctxstore_chk.check_request = 1'b1;
    wait (dut.u_ctxstore_chk.check_done);
  end
  check_lengths_matched();
  u_rate_monitor.final_check(make_target);
  if ($value$plusargs("coding_events=%s", events_path)) u_coverage.take_coding_events(events_path);
  if ($value$plusargs("color_events=%s", events_path)) u_coverage.take_color_events(events_path);
  u_coverage.report();
  if (u_source.beats_sent != 0) begin
    $display("MEASURE rx_wait longest %0d cycles (ending at cycle %0d), %0d wait cycles in all, make %s",
             rx_wait_longest, rx_wait_longest_end, rx_stall_cycles, make_target);
    $display("MEASURE rx_wait_own longest %0d cycles not held by the memory, in a wait of %0d cycles with %0d write bursts, make %s",
             dut.u_rx_wait_chk.longest_own, dut.u_rx_wait_chk.longest_own_total, dut.u_rx_wait_chk.longest_own_bursts,
             make_target);
  end
endtask

task automatic start_encoder_frame();
  program_encoder();
endtask

task automatic send_frames();
  for (int i = 0; i < frames; i++) u_pacer.run_frame(height, line_period);
endtask

task automatic enable_loopback();
  loopback = 1'b1;
  u_sink.forward_enable = 1'b1;
endtask

task automatic test_encode();
  start_encoder_frame();
  set_enables(1'b1, 1'b0);
  send_frames();
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  final_encoder_latency = line_period >= 617;
  final_encoder_rate = line_period == 0;
  check_clean_counters();
  check_counter(REG_ENC_FRAMES, frames, "ENC_FRAMES");
  check_counter(REG_ENC_LINES, frames * height * LANES * components, "ENC_LINES");
  check_raw_lines();
  check_irq_bit(IRQ_ENC_FRAME_BIT, "ENC_FRAME");
  report_counters();
endtask

task automatic test_decode();
  program_decoder();
  set_enables(1'b0, 1'b1);
  foreach (expected_beats[i]) u_source.push_beat(expected_beats[i], expected_last[i]);
  wait_writes_done(20000);
  final_destination = 1'b1;
  final_exact = 1'b1;
  final_decoder_rate = 1'b1;
  check_clean_counters();
  check_counter(REG_DEC_LINES, frames * height * LANES * components, "DEC_LINES");
  check_irq_bit(IRQ_DEC_FRAME_BIT, "DEC_FRAME");
  report_counters();
endtask

task automatic test_decode_toggle();
  int every = required_plusarg("dec_toggle_every");
  int toggles = required_plusarg("dec_toggles");
  int packets = 0;
  int done = 0;
  program_decoder();
  set_enables(1'b0, 1'b1);
  foreach (expected_beats[i]) begin
    u_source.push_beat(expected_beats[i], expected_last[i]);
    if (expected_last[i]) packets++;
    if (expected_last[i] && done < toggles && packets % every == 0) begin
      while (u_source.pending_beats() != 0 || rx_tvalid) @(posedge clk);
      // the packet just taken is still in a lane, so no lane can act on the stop; a netlist has no
      // receive side busy flag to show it
`ifdef NETLIST_LANES
      fb_tb_pkg::fail("toggle", "the premise needs the receive side's busy flag, which a netlist does not have");
      set_enables(1'b0, 1'b0);
      set_enables(1'b0, 1'b1);
`else
      if (!dut.rxp_busy) fb_tb_pkg::fail("toggle", "receive side quiet at the toggle, premise broken");
      set_enables(1'b0, 1'b0);
      set_enables(1'b0, 1'b1);
      if (!dut.rxp_busy) fb_tb_pkg::fail("toggle", "receive side quiet after the toggle, premise broken");
`endif
      done++;
    end
  end
  wait_writes_done(20000);
  final_destination = 1'b1;
  final_exact = 1'b1;
  check_clean_counters();
  check_counter(REG_DEC_LINES, frames * height * LANES * components, "DEC_LINES");
  check_counter(REG_DEC_FRAMES, frames, "DEC_FRAMES");
  report_counters();
endtask

task automatic add_link_faults();
  foreach (drop_list[i]) u_source.drop_packet(drop_list[i]);
  // flips come as packet, beat, bit triples, cuts and extensions as packet, beats pairs
  for (int i = 0; i + 2 < flip_list.size(); i += 3) u_source.flip_bit(flip_list[i], flip_list[i+1], flip_list[i+2]);
  for (int i = 0; i + 1 < cut_list.size(); i += 2) u_source.cut_packet(cut_list[i], cut_list[i+1]);
  for (int i = 0; i + 1 < extend_list.size(); i += 2) u_source.extend_packet(extend_list[i], extend_list[i+1]);
endtask

task automatic add_write_errors();
  if (error_line_end > error_line_first) begin
    u_mem.add_error_window(dst_base + error_line_first * dst_stride, dst_base + error_line_end * dst_stride, 2'b10,
                           1'b0, 1'b1);
  end
endtask

task automatic test_loopback();
  start_encoder_frame();
  program_decoder();
  enable_loopback();
  add_link_faults();
  add_write_errors();
  set_enables(1'b1, 1'b1);
  send_frames();
  wait_packets(expected_packets, 20000);
  wait_writes_done(20000);
  final_packets = expected_beats.size() != 0;
  final_destination = 1'b1;
  final_exact = recon_pixels.size() != 0;
  final_context_stores = 1'b1;
  if (!$test$plusargs("exp_dec_lines")) begin
    final_encoder_latency = line_period >= 617;
    final_decoder_latency = line_period >= 617;
    check_clean_counters();
  end else begin
    check_loss_counters(1'b1);
  end
  if ($test$plusargs("no_rx_stall")) check_no_rx_stall();
  check_raw_lines();
  report_counters();
endtask

task automatic check_no_rx_stall();
  if (rx_stall_cycles != 0) begin
    fb_tb_pkg::fail("receive", $sformatf(
                    "receive port stalled for %0d cycles, first at cycle %0d", rx_stall_cycles, rx_first_stall));
  end
  fb_tb_pkg::note("receive", $sformatf("%0d stall cycles", rx_stall_cycles));
endtask

// no write leaves the block and no counter moves for a number of cycles
task automatic check_quiet(input int unsigned cycles, input string what);
  logic [31:0] counts_before[COUNTERS];
  logic [31:0] counts_after[COUNTERS];
  int unsigned writes = u_mem.write_bursts;
  for (int i = 0; i < COUNTERS; i++) reg_read(REG_ENC_LINES + 12'(4 * i), counts_before[i]);
  repeat (cycles) begin
    @(posedge clk);
    if (awvalid || wvalid) begin
      fb_tb_pkg::fail("stop", {"write issued ", what});
      break;
    end
  end
  if (u_mem.write_bursts != writes) fb_tb_pkg::fail("stop", {"write burst taken ", what});
  for (int i = 0; i < COUNTERS; i++) begin
    reg_read(REG_ENC_LINES + 12'(4 * i), counts_after[i]);
    if (counts_after[i] != counts_before[i]) begin
      fb_tb_pkg::fail("stop", $sformatf("counter %0d moved from %0d to %0d %s", i, counts_before[i], counts_after[i], what));
    end
  end
endtask

// DEC_BUSY falls only once the last write response has returned
task automatic wait_decoder_stopped(input int unsigned limit);
  logic [31:0] status;
  for (int unsigned i = 0; i < limit; i++) begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_DEC_BUSY_BIT]) begin
      if (!u_mem.idle()) fb_tb_pkg::fail("stop", "DEC_BUSY low with write transfers outstanding");
      if (!status[STATUS_DEC_IDLE_BIT]) fb_tb_pkg::fail("stop", "DEC_IDLE low with DEC_EN and DEC_BUSY clear");
      fb_tb_pkg::note("stop", $sformatf("DEC_BUSY fell after %0d status reads", i + 1));
      return;
    end
    repeat (20) @(posedge clk);
  end
  fb_tb_pkg::fail("stop", "DEC_BUSY did not fall");
endtask

// receive beats from the line and the owed lines of an outage on every lane of the first frame
task automatic check_outage(input int first, input int end_line);
  longint unsigned arrival[][];
  longint unsigned next_frame;
  longint unsigned owed_done = 0;
  longint unsigned lane_found[] = new[LANES];
  longint unsigned lane_done[] = new[LANES];
  longint unsigned worst = 0;
  int worst_frame = -1;
  int worst_line = -1;
  int unsigned missing = 0;
  int bits_per_pixel = container_bits(dst_fmt);
  arrival = new[2];
  for (int f = 0; f < 2; f++) begin
    arrival[f] = new[height];
    for (int y = 0; y < height; y++) arrival[f][y] = 0;
  end
  foreach (u_source.packet_end_index[i]) begin
    int index = u_source.packet_end_index[i];
    int f = index / (height * LANES);
    int y = (index / LANES) % height;
    if (f < 2 && u_source.packet_end_cycle[i] > arrival[f][y]) arrival[f][y] = u_source.packet_end_cycle[i];
    if (f == 0 && y == end_line && u_source.packet_end_cycle[i] > lane_found[index % LANES])
      lane_found[index % LANES] = u_source.packet_end_cycle[i];
  end
  next_frame = arrival[1][0];
  if (next_frame == 0) begin
    fb_tb_pkg::fail("outage", "no packet of the second frame arrived");
    return;
  end

  // every owed stripe-line has a write response before the next frame's first line has arrived
  for (int y = first; y < end_line; y++) begin
    for (int lane = 0; lane < LANES; lane++) begin
      bit seen = 1'b0;
      foreach (u_mem.write_log[i]) begin
        longint offset = longint'(u_mem.write_log[i].first_byte) - longint'(dst_base);
        if (offset < 0 || offset / dst_stride != y) continue;
        if (((offset % dst_stride) * 8 / bits_per_pixel) / stripe_width != lane) continue;
        if (u_mem.write_log[i].cycle >= next_frame) continue;
        seen = 1'b1;
        if (u_mem.write_log[i].cycle > owed_done) owed_done = u_mem.write_log[i].cycle;
        if (u_mem.write_log[i].cycle > lane_done[lane]) lane_done[lane] = u_mem.write_log[i].cycle;
      end
      if (!seen) begin
        missing++;
        if (missing <= 4) fb_tb_pkg::fail("outage", $sformatf("owed line %0d of lane %0d not written in time", y, lane));
      end
    end
  end

  // every decoded line keeps the decoder latency: its last response after its last receive beat
  for (int f = 0; f < 2; f++) begin
    for (int y = 0; y < height; y++) begin
      longint unsigned done = 0;
      longint unsigned limit = f == 0 ? arrival[1][y] : 64'hFFFF_FFFF_FFFF_FFFF;
      if (f == 0 && y >= first && y < end_line) continue;
      if (arrival[f][y] == 0) begin
        fb_tb_pkg::fail("outage", $sformatf("no packet of line %0d in frame %0d", y, f));
        continue;
      end
      foreach (u_mem.write_log[i]) begin
        longint offset = longint'(u_mem.write_log[i].first_byte) - longint'(dst_base);
        if (offset < 0 || offset / dst_stride != y) continue;
        if (u_mem.write_log[i].cycle <= arrival[f][y] || u_mem.write_log[i].cycle >= limit) continue;
        if (u_mem.write_log[i].cycle > done) done = u_mem.write_log[i].cycle;
      end
      if (done == 0) begin
        fb_tb_pkg::fail("outage", $sformatf("no write response for line %0d of frame %0d", y, f));
        continue;
      end
      if (done - arrival[f][y] > worst) begin
        worst = done - arrival[f][y];
        worst_frame = f;
        worst_line = y;
      end
    end
  end
  $display("MEASURE outage_owed_lines %0d of %0d stripe-lines written before the next frame, the last %0d cycles after the outage ended, next frame after %0d, make %s",
           (end_line - first) * LANES - missing, (end_line - first) * LANES, owed_done - arrival[0][end_line],
           next_frame - arrival[0][end_line], make_target);
  $display("MEASURE outage_decoder_latency %0d cycles (worst decoded line, frame %0d line %0d), target %0d, make %s",
           worst, worst_frame, worst_line, LATENCY_TARGET, make_target);
  if (check_targets && worst > LATENCY_TARGET) fb_tb_pkg::fail("outage", "decoder latency over target during the outage");

  // the specification's third of a frame, for each lane from the last receive beat of its packet of line
  // end_line, where that lane finds the loss, to its last owed write response
  if ($test$plusargs("outage_third")) begin
    longint unsigned taken = 0;
    int taken_lane = -1;
    longint unsigned frame_cycles = longint'(height) * line_period;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_found[lane] == 0) fb_tb_pkg::fail("outage", $sformatf("lane %0d received no packet of line %0d", lane, end_line));
      else if (lane_done[lane] > lane_found[lane] && lane_done[lane] - lane_found[lane] > taken) begin
        taken = lane_done[lane] - lane_found[lane];
        taken_lane = lane;
      end
    end
    $display("MEASURE outage_third %0d cycles from the loss found to the last owed write response, lane %0d, bound %0d/3 (%0d lines of %0d cycles), make %s",
             taken, taken_lane, frame_cycles, height, line_period, make_target);
    if (line_period == 0) fb_tb_pkg::fail("outage", "no line period, so no third of a frame");
    else if (missing == 0 && 3 * taken > frame_cycles)
      fb_tb_pkg::fail("outage", $sformatf("last owed line written %0d cycles after the loss is found, over a third of a frame (%0d/3)", taken, frame_cycles));
  end
endtask

// a packet stream from a file with the model's decode of it: losses, a quiet link and a stop
task automatic test_decode_loss();
  string input_path;
  string after_path;
  logic [127:0] beats[$];
  bit lasts[$];
  int stop_delay = plusarg_int("stop_delay", -1);
  if (!$value$plusargs("input=%s", input_path)) begin
    fb_tb_pkg::fail("top", "+input= is needed by this test");
    return;
  end
  if (fb_tb_pkg::load_beats(input_path, beats, lasts) == 0) fb_tb_pkg::fail("top", {"no beats in ", input_path});
  program_decoder();
  add_link_faults();
  add_write_errors();
  set_enables(1'b0, 1'b1);
  if (line_period != 0) u_source.set_pace(line_period, LANES);
  foreach (beats[i]) u_source.push_beat(beats[i], lasts[i]);
  if (stop_delay >= 0) begin
    // the link goes quiet, then the decoder is disabled while it still works on the last lines
    while (u_source.pending_beats() != 0 || rx_tvalid) @(posedge clk);
    repeat (stop_delay) @(posedge clk);
    set_enables(1'b0, 1'b0);
    wait_decoder_stopped(5000);
    check_quiet(2000, "after DEC_BUSY fell");
    if ($value$plusargs("after=%s", after_path)) begin
      // packets for a disabled decoder are taken and dropped without a trace
      beats.delete();
      lasts.delete();
      void'(fb_tb_pkg::load_beats(after_path, beats, lasts));
      foreach (beats[i]) u_source.push_beat(beats[i], lasts[i]);
      while (u_source.pending_beats() != 0 || rx_tvalid) @(posedge clk);
      check_quiet(2000, "for packets sent to the disabled decoder");
    end
    if ($value$plusargs("restart_input=%s", after_path)) begin
      // enabled again, every lane starts a new frame with its next packet
      beats.delete();
      lasts.delete();
      if (fb_tb_pkg::load_beats(after_path, beats, lasts) == 0) fb_tb_pkg::fail("top", {"no beats in ", after_path});
      set_enables(1'b0, 1'b1);
      foreach (beats[i]) u_source.push_beat(beats[i], lasts[i]);
    end
  end
  wait_writes_done(20000);
  // counters read once the decoder has gone idle, for the tests that count more than the writes show
  if ($test$plusargs("wait_idle")) wait_status_bit(STATUS_DEC_BUSY_BIT, 1'b0, 20000, "DEC_BUSY low");
  final_destination = 1'b1;
  final_exact = 1'b1;
  check_loss_counters(1'b0);
  if ($test$plusargs("no_rx_stall")) check_no_rx_stall();
  if ($test$plusargs("outage_first")) check_outage(plusarg_int("outage_first", 0), plusarg_int("outage_end", 0));
  report_counters();
endtask

// a planned frame compared in its destination, with the NEAR of each stripe-line from its own packets
task automatic check_planned_frame(input int index, ref logic [127:0] beats[$], ref bit lasts[$], ref int packet_start[$],
                                   input string when);
  select_planned_frame(index);
  expected_beats.delete();
  expected_last.delete();
  for (int i = packet_start[frame_plan[index].first_packet]; i < packet_start[frame_plan[index].end_packet]; i++) begin
    expected_beats.push_back(beats[i]);
    expected_last.push_back(lasts[i]);
  end
  fb_tb_pkg::note("frames", $sformatf("frame %0d %s: %0d x %0d at %0d bits, destination %h stride %0d container %0d",
                                      index, when, width, height, bits, dst_base, dst_stride, container_bits(dst_fmt)));
  check_destination(1'b1);
endtask

// frames of their own geometry in one stream, each with its destination settings. Before the packets of each
// frame the testbench waits until the writes have settled, reads the counters, checks the frame before and
// programs the destination, as software would between frames. At the end every frame whose destination no
// later frame shares is checked again, against the model's decode of the whole stream
task automatic test_decode_frames();
  string plan_path;
  string input_path;
  logic [127:0] beats[$];
  bit lasts[$];
  int packet_start[$];
  int unsigned outside;
  if (!$value$plusargs("frame_plan=%s", plan_path) || !$value$plusargs("input=%s", input_path)) begin
    fb_tb_pkg::fail("top", "+frame_plan= and +input= are needed by this test");
    return;
  end
  load_frame_plan(plan_path);
  if (fb_tb_pkg::load_beats(input_path, beats, lasts) <= 0) fb_tb_pkg::fail("top", {"no beats in ", input_path});
  if (frame_plan.size() == 0) return;

  // beat index of every packet start, and of the end of the stream
  packet_start.push_back(0);
  foreach (lasts[i]) if (lasts[i]) packet_start.push_back(i + 1);
  foreach (frame_plan[k]) begin
    if (frame_plan[k].first_packet != (k == 0 ? 0 : frame_plan[k-1].end_packet) ||
        frame_plan[k].end_packet < frame_plan[k].first_packet || frame_plan[k].end_packet >= packet_start.size()) begin
      fb_tb_pkg::fail("top", $sformatf("planned frame %0d names packets the stream does not hold in order", k));
      return;
    end
  end
  if (frame_plan[$].end_packet != packet_start.size() - 1) fb_tb_pkg::fail("top", "the plan leaves packets out");

  take_planned_destination(0);
  program_decoder();
  set_enables(1'b0, 1'b1);
  foreach (frame_plan[k]) begin
    if (k != 0) wait_writes_done(3000);
    check_counter(REG_DEC_LINES, frame_plan[k].lines_before, $sformatf("DEC_LINES before frame %0d", k));
    check_counter(REG_LOST_LINES, frame_plan[k].lost_before, $sformatf("LOST_LINES before frame %0d", k));
    check_counter(REG_CONCEALED_LINES, frame_plan[k].concealed_before, $sformatf("CONCEALED_LINES before frame %0d", k));
    check_counter(REG_DEC_FRAMES, frame_plan[k].frames_before, $sformatf("DEC_FRAMES before frame %0d", k));
    if (k != 0) begin
      check_planned_frame(k - 1, beats, lasts, packet_start, $sformatf("before frame %0d", k));
      // a frame over the destination of the one before finds it empty, so its own checks see only its writes
      if (frame_plan[k].dst_base == frame_plan[k-1].dst_base)
        u_mem.clear_region(frame_plan[k-1].dst_base, longint'(frame_plan[k-1].height) * frame_plan[k-1].dst_stride);
      take_planned_destination(k);
      program_decoder();
    end
    for (int i = packet_start[frame_plan[k].first_packet]; i < packet_start[frame_plan[k].end_packet]; i++)
      u_source.push_beat(beats[i], lasts[i]);
  end
  wait_writes_done(20000);
  check_loss_counters(1'b0);

  foreach (frame_plan[k]) begin
    bit shared = 1'b0;
    for (int later = k + 1; later < frame_plan.size(); later++) shared |= frame_plan[later].dst_base == frame_plan[k].dst_base;
    if (!shared) check_planned_frame(k, beats, lasts, packet_start, "at the end");
  end
  outside = writes_outside_plan();
  if (outside != 0) fb_tb_pkg::fail("decode", $sformatf("%0d bytes written outside the lines of every frame", outside));
  report_counters();
endtask

// reset of the block and its bus models in mid-traffic, an access right after, then a clean frame
task automatic test_reset_mid();
  string side;
  bit encoder;
  bit decoder;
  if (!$value$plusargs("side=%s", side)) side = "both";
  encoder = (side != "decoder");
  decoder = (side != "encoder");
  start_encoder_frame();
  program_decoder();
  if (encoder && decoder) enable_loopback();
  set_enables(encoder, decoder);
  fork
    begin
      if (encoder) send_frames();
      else foreach (expected_beats[i]) u_source.push_beat(expected_beats[i], expected_last[i]);
      wait (0);
    end
    begin
      repeat (reset_cycle) @(posedge clk);
      if (!(arvalid || rvalid || tx_tvalid || wvalid || rx_tvalid)) fb_tb_pkg::note("reset", "no traffic at reset");
      reset_block(5);
      check_register(REG_CTRL, 32'h0, "CTRL in the first cycle after reset");
    end
  join_any
  disable fork;
  u_pacer.lines_ready_o = 1'b0;
  u_pacer.frame_start_o = 1'b0;

  // the models restart their bookkeeping with the block
  u_sink.clear();
  u_source.clear();
  u_pacer.clear_log();
  u_mem.write_log.delete();
  if (components == 1) u_mem.clear_region(dst_base, longint'(dst_stride) * height);
  else for (int k = 0; k < components; k++) u_mem.clear_region(plane_dst_base[k], longint'(dst_stride) * height);
  repeat (10) @(posedge clk);
  check_register(REG_STATUS, STATUS_IDLE_VALUE, "STATUS after reset");
  program_encoder();
  program_decoder();
  set_enables(encoder, decoder);
  if (encoder) begin
    send_frames();
    wait_packets(expected_packets, 20000);
    final_packets = 1'b1;
  end else begin
    foreach (expected_beats[i]) u_source.push_beat(expected_beats[i], expected_last[i]);
  end
  if (decoder) begin
    wait_writes_done(20000);
    final_destination = 1'b1;
    final_exact = 1'b1;
  end
  check_clean_counters();
  report_counters();
endtask

// a pulse lost in reset, then a clean frame
task automatic test_pulse_in_reset();
  start_encoder_frame();
  rst_n = 1'b0;
  u_pacer.run_frame(1, 0);
  @(posedge clk);
  #1 rst_n = 1'b1;
  u_pacer.clear_log();
  program_encoder();
  set_enables(1'b1, 1'b0);
  send_frames();
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  check_clean_counters();
endtask

// a frame with a missing pulse or an early frame start, a frame that is skipped, then a clean frame
task automatic test_sync_error();
  string mode;
  int unsigned first_packets = height * LANES;
  if (!$value$plusargs("sync=%s", mode)) mode = "missing";
  start_encoder_frame();
  set_enables(1'b1, 1'b0);
  if (mode == "early") u_pacer.run_frame(height / 2, line_period);
  else u_pacer.run_frame(height, line_period, height / 2);
  u_pacer.run_frame(height, line_period);
  wait_packets(first_packets, 20000);
  repeat (2000) @(posedge clk);
  u_pacer.run_frame(height, line_period);
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  check_counter(REG_SYNC_ERRORS, 1, "SYNC_ERRORS");
  check_irq_bit(IRQ_SYNC_ERR_BIT, "SYNC_ERR");
  report_counters();
endtask

// the enable cleared in mid-frame with the source gone quiet: the frame still completes
task automatic test_stop_quiet_source();
  start_encoder_frame();
  set_enables(1'b1, 1'b0);
  u_pacer.run_frame(height / 2, line_period);
  repeat (100) @(posedge clk);
  set_enables(1'b0, 1'b0);
  u_watchdog.idle_limit = STOP_TIMEOUT_CYCLES + 20000;
  wait_packets(expected_packets, STOP_TIMEOUT_CYCLES + 20000);
  wait_status_bit(STATUS_ENC_IDLE_BIT, 1'b1, 1000, "encoder idle");
  final_packets = 1'b1;
  report_counters();
endtask

// frames with one configuration, the encoder stopped and started again with another, decoded throughout
task automatic test_encoder_restart();
  start_encoder_frame();
  program_decoder();
  enable_loopback();
  set_enables(1'b1, 1'b1);
  send_frames();
  wait_packets(frames * height * LANES * components, 20000);
  set_enables(1'b0, 1'b1);
  wait_status_bit(STATUS_ENC_IDLE_BIT, 1'b1, 1000, "encoder idle");
  near_ceiling = plusarg_int("near_b", near_ceiling);
  lock_mask = plusarg_int("lock_b", lock_mask);
  restart_lines = plusarg_int("restart_b", restart_lines);
  program_encoder();
  set_enables(1'b1, 1'b1);
  u_pacer.run_frame(height, line_period);
  wait_packets(expected_packets, 20000);
  wait_writes_done(20000);
  final_packets = 1'b1;
  final_destination = 1'b1;
  final_exact = 1'b1;
  check_clean_counters();
  report_counters();
endtask

// the enable cleared and set again in mid-frame: the frame goes on, and the next one takes the next frame number
task automatic test_encoder_reenable();
  int period = line_period == 0 ? 1 : line_period;
  start_encoder_frame();
  set_enables(1'b1, 1'b0);
  u_pacer.run_frame(height / 2, period);
  set_enables(1'b0, 1'b0);
  repeat (20) @(posedge clk);
  set_enables(1'b1, 1'b0);
  for (int y = height / 2; y < height; y++) begin
    u_pacer.pulse(1'b0);
    repeat (period) @(posedge clk);
  end
  u_pacer.run_frame(height, period);
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  check_clean_counters();
  check_counter(REG_ENC_FRAMES, 2, "ENC_FRAMES");
  check_counter(REG_ENC_LINES, 2 * height * LANES * components, "ENC_LINES");
  report_counters();
endtask

// rate control moves NEAR; the packets and the decode are checked against the model after the run
task automatic test_rate();
  start_encoder_frame();
  program_decoder();
  reg_write(REG_BUDGET, (restart_lines << BUDGET_RESTART_LSB) | (plusarg_int("budget", stripe_width
            ) << BUDGET_BITS_LSB));
  reg_write(REG_RATE_THRESH, (plusarg_int("upper", 64) << RATE_UPPER_LSB) | (plusarg_int("lower", 16
            ) << RATE_LOWER_LSB));
  reg_write(REG_RATE, (plusarg_int("watermark", 255) << RATE_WATERMARK_LSB) | (1 << RATE_ENABLE_BIT));
  enable_loopback();
  set_enables(1'b1, 1'b1);
  if (frame_list.size() > 1) begin
    // a sequence of frames: each is stored once the previous one has been sent, so none is read half old
    foreach (frame_list[i]) begin
      if (i > 0) begin
        int file_width, file_height, file_bits;
        wait_packets(i * height * LANES * components, 20000);
        void'(fb_tb_pkg::load_pixels(frame_list[i], source_pixels, file_width, file_height, file_bits));
        if (file_width != width || file_height != height || file_bits != bits) begin
          fb_tb_pkg::fail("rate", {"frame size differs in ", frame_list[i]});
        end
        store_source_frame();
      end
      u_pacer.run_frame(height, line_period);
    end
  end else begin
    fork
      send_frames();
      reenable_mid_frame();
    join
  end
  wait_packets(frames * height * LANES * components, 20000);
  wait_writes_done(20000);
  final_destination = 1'b1;
  final_context_stores = 1'b1;
  if (capture_path == "" || destination_path == "") fb_tb_pkg::fail("rate", "+capture= and +destination= are needed");
  report_counters();
endtask

// the monitor end: packets into the receive port, status read back as its software reads it
task automatic test_monitor();
  logic [31:0] lines_done;
  logic [31:0] crc_errors;
  logic [31:0] concealed;
  logic [31:0] near_max;
  int expected[string];
  string names[4] = '{"exp_dec_lines", "exp_crc", "exp_concealed", "exp_near_max"};
  foreach (names[i]) begin
    if (!$value$plusargs({names[i], "=%d"}, expected[names[i]]))
      fb_tb_pkg::fail("status", {"+", names[i], "= is needed"});
  end
  program_decoder();
  set_enables(1'b0, 1'b1);
  foreach (drop_list[i]) u_source.drop_packet(drop_list[i]);
  for (int i = 0; i + 2 < flip_list.size(); i += 3) u_source.flip_bit(flip_list[i], flip_list[i+1], flip_list[i+2]);
  foreach (expected_beats[i]) u_source.push_beat(expected_beats[i], expected_last[i]);
  wait_writes_done(20000);
  final_destination = 1'b1;
  final_exact = 1'b1;
  reg_read(REG_DEC_LINES, lines_done);
  reg_read(REG_CRC_ERRORS, crc_errors);
  reg_read(REG_CONCEALED_LINES, concealed);
  reg_read(REG_NEAR_MAX_SEEN, near_max);
  near_max = near_max & ((32'd1 << NEAR_W) - 1);
  fb_tb_pkg::note("status", $sformatf(
                  "lines done %0d, CRC errors %0d, concealed lines %0d, NEAR_MAX %0d; model %0d, %0d, %0d, %0d",
                  lines_done,
                  crc_errors,
                  concealed,
                  near_max,
                  expected["exp_dec_lines"],
                  expected["exp_crc"],
                  expected["exp_concealed"],
                  expected["exp_near_max"]
                  ));
  if (lines_done != expected["exp_dec_lines"]) fb_tb_pkg::fail("status", "lines done differ from the model");
  if (crc_errors != expected["exp_crc"]) fb_tb_pkg::fail("status", "CRC errors differ from the model");
  if (concealed != expected["exp_concealed"]) fb_tb_pkg::fail("status", "concealed lines differ from the model");
  if (near_max != expected["exp_near_max"]) fb_tb_pkg::fail("status", "NEAR_MAX differs from the model");
  if (expected["exp_crc"] != 0) check_irq_bit(IRQ_CRC_ERR_BIT, "CRC_ERR");
  report_counters();
endtask

// error responses on part of the source and of the destination
task automatic test_axi_errors();
  logic [31:0] value;
  start_encoder_frame();
  program_decoder();
  u_mem.add_error_window(src_base + src_stride, src_base + 2 * src_stride, 2'b10, 1'b1, 1'b0);
  u_mem.add_error_window(dst_base + 2 * dst_stride, dst_base + 3 * dst_stride, 2'b11, 1'b0, 1'b1);
  enable_loopback();
  set_enables(1'b1, 1'b1);
  send_frames();
  wait_packets(expected_packets, 20000);
  wait_writes_done(20000);
  // read data is coded as returned, so the packets still match
  final_packets = 1'b1;
  if (u_mem.read_error_bursts == 0 || u_mem.write_errors_injected == 0) begin
    fb_tb_pkg::fail("axi", "no error response was given");
  end
  check_counter(REG_RD_ERRORS, u_mem.read_error_bursts, "RD_ERRORS");
  check_counter(REG_WR_ERRORS, u_mem.write_errors_injected, "WR_ERRORS");
  check_irq_bit(IRQ_AXI_ERR_BIT, "AXI_ERR");
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_AXI_ERR_BIT);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_AXI_ERR_BIT]) fb_tb_pkg::fail("irq", "AXI_ERR not cleared by writing one");
  report_counters();
endtask

// an invalid width stops the encoder before the frame
task automatic test_config_error();
  logic [31:0] value;
  int unsigned reads_before;
  program_encoder();
  reg_write(REG_FRAME_SIZE, (height << FRAME_HEIGHT_LSB) | ((8 * LANES + 4) << FRAME_WIDTH_LSB));
  reads_before = u_mem.read_bursts;
  set_enables(1'b1, 1'b0);
  u_pacer.run_frame(height, 4);
  repeat (500) @(posedge clk);
  if (u_mem.read_bursts != reads_before) fb_tb_pkg::fail("config", "reads issued with an invalid configuration");
  if (u_sink.packets != 0) fb_tb_pkg::fail("config", "packets sent with an invalid configuration");
  reg_read(REG_CTRL, value);
  if (value[CTRL_ENC_EN_BIT]) fb_tb_pkg::fail("config", "ENC_EN still set");
  reg_read(REG_STATUS, value);
  if (!value[STATUS_ENC_CFG_ERR_BIT]) fb_tb_pkg::fail("config", "STATUS.CFG_ERR not set");
  check_irq_bit(IRQ_CFG_ERR_BIT, "CFG_ERR");
endtask

// a build without color: a color FRAME stops the encoder before the frame, and color packets are discarded
// as bad headers, with nothing written
task automatic test_color_refuses();
  logic [31:0] value;
  int unsigned reads_before;
  int exp_hdr = required_plusarg("exp_hdr");
  if (mode == 0) fb_tb_pkg::fail("top", "+mode= must name a color mode in this test");
  reg_read(REG_BUILD, value);
  if (value[BUILD_COLOR_BIT] !== 1'(COLOR)) fb_tb_pkg::fail("registers", $sformatf("BUILD.COLOR is %0b", value[BUILD_COLOR_BIT]));
  program_encoder();
  program_decoder();
  reads_before = u_mem.read_bursts;
  set_enables(1'b1, 1'b1);
  u_pacer.run_frame(height, 4);
  foreach (expected_beats[i]) u_source.push_beat(expected_beats[i], expected_last[i]);
  wait_writes_done(5000);
  if (u_mem.read_bursts != reads_before) fb_tb_pkg::fail("config", "reads issued for a color frame");
  if (u_sink.packets != 0) fb_tb_pkg::fail("config", "packets sent for a color frame");
  if (u_mem.write_bursts != 0) fb_tb_pkg::fail("decode", "writes issued for color packets");
  reg_read(REG_CTRL, value);
  if (value[CTRL_ENC_EN_BIT]) fb_tb_pkg::fail("config", "ENC_EN still set");
  if (!value[CTRL_DEC_EN_BIT]) fb_tb_pkg::fail("config", "DEC_EN cleared");
  reg_read(REG_STATUS, value);
  if (!value[STATUS_ENC_CFG_ERR_BIT]) fb_tb_pkg::fail("config", "STATUS.CFG_ERR not set");
  check_irq_bit(IRQ_CFG_ERR_BIT, "CFG_ERR");
  check_irq_bit(IRQ_HDR_ERR_BIT, "HDR_ERR");
  check_counter(REG_HDR_ERRORS, exp_hdr, "HDR_ERRORS");
  check_counter(REG_DEC_LINES, 0, "DEC_LINES");
  check_counter(REG_LOST_LINES, 0, "LOST_LINES");
  check_counter(REG_CONCEALED_LINES, 0, "CONCEALED_LINES");
  check_counter(REG_CRC_ERRORS, 0, "CRC_ERRORS");
  report_counters();
endtask

// frames of other modes back to back on both sides, in loopback. Each line of the plan names a frame's MODE,
// its source planes and the model's reconstruction ("-" for the planes a grayscale frame has not). Each frame
// is checked in its destination before the next one is stored and programmed
task automatic test_mode_mix();
  string plan_path;
  int fd;
  int fields;
  int frame_mode;
  string names[6];
  int count = 0;
  int unsigned packets = 0;
  if (!$value$plusargs("mix_plan=%s", plan_path)) begin
    fb_tb_pkg::fail("top", "+mix_plan= is needed by this test");
    return;
  end
  fd = $fopen(plan_path, "r");
  if (fd == 0) begin
    fb_tb_pkg::fail("top", {"cannot read ", plan_path});
    return;
  end
  enable_loopback();
  forever begin
    int file_width, file_height, file_bits;
    fields = $fscanf(fd, "%d %s %s %s %s %s %s", frame_mode, names[0], names[1], names[2], names[3], names[4],
                     names[5]);
    if (fields != 7) break;
    mode = frame_mode;
    components = mode == 0 ? 1 : 3;
    for (int k = 0; k < components; k++) begin
      load_plane(names[k], plane_source[k], file_width, file_height, file_bits);
      load_plane(names[3+k], plane_recon[k], file_width, file_height, file_bits);
      if (file_width != width || file_height != height) fb_tb_pkg::fail("top", {"frame size differs in ", names[k]});
      plane_line_state[k] = new[0];
      u_mem.clear_region(plane_dst_base[k], longint'(dst_stride) * height);
    end
    for (int k = 0; k < components; k++) begin
      select_plane(k);
      store_source_frame();
    end
    select_plane(0);
    program_encoder();
    program_decoder();
    if (count == 0) set_enables(1'b1, 1'b1);
    packets += height * LANES * components;
    u_pacer.run_frame(height, line_period);
    wait_packets(packets, 20000);
    wait_writes_done(20000);
    fb_tb_pkg::note("frames", $sformatf("frame %0d in MODE %0d", count, mode));
    for (int k = 0; k < components; k++) begin
      select_plane(k);
      check_destination(1'b1);
    end
    select_plane(0);
    count++;
  end
  $fclose(fd);
  if (count < 3) fb_tb_pkg::fail("top", $sformatf("%0d frames in the plan, 3 or more expected", count));
  final_packets = 1'b1;
  check_clean_counters();
  check_counter(REG_ENC_FRAMES, count, "ENC_FRAMES");
  check_counter(REG_DEC_FRAMES, count, "DEC_FRAMES");
  report_counters();
endtask

// MODE 3 stops the encoder before the frame in every build
task automatic test_mode_refused();
  logic [31:0] value;
  int unsigned reads_before;
  program_encoder();
  reg_write(REG_FRAME_FMT, (3 << FRAME_MODE_LSB) | (bits << FRAME_BITS_LSB));
  reads_before = u_mem.read_bursts;
  set_enables(1'b1, 1'b0);
  u_pacer.run_frame(height, 4);
  repeat (500) @(posedge clk);
  if (u_mem.read_bursts != reads_before) fb_tb_pkg::fail("config", "reads issued with MODE 3");
  if (u_sink.packets != 0) fb_tb_pkg::fail("config", "packets sent with MODE 3");
  reg_read(REG_CTRL, value);
  if (value[CTRL_ENC_EN_BIT]) fb_tb_pkg::fail("config", "ENC_EN still set");
  reg_read(REG_STATUS, value);
  if (!value[STATUS_ENC_CFG_ERR_BIT]) fb_tb_pkg::fail("config", "STATUS.CFG_ERR not set");
  check_irq_bit(IRQ_CFG_ERR_BIT, "CFG_ERR");
endtask

// a build without color after a refused color FRAME and discarded color packets: a grayscale frame is coded and
// decoded as if neither had come. The color packets come from +color_input=, the refused MODE from +color_mode=
task automatic test_color0_gray_after();
  logic [31:0] value;
  string color_path;
  logic [BEAT_W-1:0] color_beats[$];
  bit color_last[$];
  int unsigned color_packets = 0;
  int exp_hdr = required_plusarg("exp_hdr");
  if (mode != 0) fb_tb_pkg::fail("top", "+mode= must be 0 in this test, the refused MODE is +color_mode=");
  if (!$value$plusargs("color_input=%s", color_path)) begin
    fb_tb_pkg::fail("top", "+color_input= is needed by this test");
    return;
  end
  void'(fb_tb_pkg::load_beats(color_path, color_beats, color_last));
  foreach (color_last[i]) if (color_last[i]) color_packets++;
  if (color_packets == 0) fb_tb_pkg::fail("top", "no color packets to send");

  // refused color frame, its packets into the receive port
  mode = required_plusarg("color_mode");
  program_encoder();
  mode = 0;
  program_decoder();
  set_enables(1'b1, 1'b1);
  u_pacer.run_frame(height, 4);
  foreach (color_beats[i]) u_source.push_beat(color_beats[i], color_last[i]);
  wait_writes_done(5000);
  if (u_sink.packets != 0) fb_tb_pkg::fail("config", "packets sent for a color frame");
  if (u_mem.write_bursts != 0) fb_tb_pkg::fail("decode", "writes issued for color packets");
  reg_read(REG_STATUS, value);
  if (!value[STATUS_ENC_CFG_ERR_BIT]) fb_tb_pkg::fail("config", "STATUS.CFG_ERR not set");
  check_counter(REG_HDR_ERRORS, exp_hdr, "HDR_ERRORS after the color packets");

  // the grayscale frame on both sides
  program_encoder();
  set_enables(1'b1, 1'b1);
  send_frames();
  foreach (expected_beats[i]) u_source.push_beat(expected_beats[i], expected_last[i]);
  wait_packets(expected_packets, 20000);
  wait_writes_done(20000);
  final_packets = 1'b1;
  final_destination = 1'b1;
  final_exact = 1'b1;
  check_counter(REG_HDR_ERRORS, exp_hdr, "HDR_ERRORS");
  check_counter(REG_CRC_ERRORS, 0, "CRC_ERRORS");
  check_counter(REG_LOST_LINES, 0, "LOST_LINES");
  check_counter(REG_CONCEALED_LINES, 0, "CONCEALED_LINES");
  check_counter(REG_ENC_LINES, frames * height * LANES, "ENC_LINES");
  check_counter(REG_DEC_LINES, frames * height * LANES, "DEC_LINES");
  check_counter(REG_ENC_FRAMES, frames, "ENC_FRAMES");
  check_counter(REG_DEC_FRAMES, frames, "DEC_FRAMES");
  report_counters();
endtask

// frames of the MODE list +modes= back to back from one set of source planes, in loopback. The registers of
// each frame are written once the frame before it has begun to send, so they meet that frame in flight. The
// expected packets are the model's of every frame, and the destination is the last frame's
task automatic test_mode_inflight();
  string text;
  int modes[$];
  int unsigned packets = 0;
  int unsigned frame_packets;
  if (!$value$plusargs("modes=%s", text)) begin
    fb_tb_pkg::fail("top", "+modes= is needed by this test");
    return;
  end
  parse_list(text, modes);
  if (modes.size() < 2 || mode == 0 || modes[0] != mode || modes[$] == 0) begin
    fb_tb_pkg::fail("top", "+modes= needs two frames or more, the first as +mode= and the last in color");
    return;
  end
  enable_loopback();
  foreach (modes[i]) begin
    mode = modes[i];
    frame_packets = height * LANES * (mode == 0 ? 1 : 3);
    program_encoder();
    if (i == 0) begin
      program_decoder();
      set_enables(1'b1, 1'b1);
    end
    u_pacer.run_frame(height, line_period);
    wait_packets(packets + 1, 20000);
    fb_tb_pkg::note("frames", $sformatf("frame %0d in MODE %0d sending", i, mode));
    packets += frame_packets;
  end
  wait_packets(packets, 20000);
  wait_writes_done(20000);
  final_packets = 1'b1;
  final_destination = 1'b1;
  final_exact = 1'b1;
  check_clean_counters();
  check_counter(REG_ENC_FRAMES, modes.size(), "ENC_FRAMES");
  check_counter(REG_DEC_FRAMES, modes.size(), "DEC_FRAMES");
  check_counter(REG_ENC_LINES, packets, "ENC_LINES");
  check_counter(REG_DEC_LINES, packets, "DEC_LINES");
  report_counters();
endtask

// settings of one frame, for a test whose frames differ in them
typedef struct {
  int mode;
  int width;
  int height;
  int bits;
  int src_fmt;
  int dst_fmt;
  int src_stride;
  int dst_stride;
  int near;
  int lock;
  int restart;
  logic [2:0][ADDR_W-1:0] src_base;
  logic [2:0][ADDR_W-1:0] dst_base;
} frame_settings_t;

// planes of the frame after the current one
int unsigned next_plane_source[3][];
int unsigned next_plane_recon[3][];

function automatic frame_settings_t current_frame_settings();
  frame_settings_t settings;
  settings.mode = mode;
  settings.width = width;
  settings.height = height;
  settings.bits = bits;
  settings.src_fmt = src_fmt;
  settings.dst_fmt = dst_fmt;
  settings.src_stride = src_stride;
  settings.dst_stride = dst_stride;
  settings.near = near_ceiling;
  settings.lock = lock_mask;
  settings.restart = restart_lines;
  for (int k = 0; k < 3; k++) begin
    settings.src_base[k] = plane_src_base[k];
    settings.dst_base[k] = plane_dst_base[k];
  end
  return settings;
endfunction

function automatic void take_frame_settings(input frame_settings_t settings);
  mode = settings.mode;
  components = mode == 0 ? 1 : 3;
  width = settings.width;
  height = settings.height;
  bits = settings.bits;
  stripe_width = width / LANES;
  src_fmt = settings.src_fmt;
  dst_fmt = settings.dst_fmt;
  src_stride = settings.src_stride;
  dst_stride = settings.dst_stride;
  near_ceiling = settings.near;
  lock_mask = settings.lock;
  restart_lines = settings.restart;
  for (int k = 0; k < 3; k++) begin
    plane_src_base[k] = settings.src_base[k];
    plane_dst_base[k] = settings.dst_base[k];
  end
endfunction

// the frame of the +*_b= plusargs, with source and destination planes of its own
task automatic load_next_frame(output frame_settings_t next);
  int file_width, file_height, file_bits;
  string path;
  next.mode = required_plusarg("mode_b");
  next.near = required_plusarg("near_b");
  next.lock = required_plusarg("lock_b");
  next.restart = required_plusarg("restart_b");
  for (int k = 0; k < 3; k++) begin
    string suffix = k == 0 ? "_b" : $sformatf("_b_c%0d", k);
    next_plane_source[k] = new[0];
    next_plane_recon[k] = new[0];
    if (k > 0 && next.mode == 0) continue;
    if (!$value$plusargs({"frame", suffix, "=%s"}, path)) fb_tb_pkg::fail("top", {"+frame", suffix, "= is needed"});
    load_plane(path, next_plane_source[k], file_width, file_height, file_bits);
    if (k == 0) begin
      next.width = file_width;
      next.height = file_height;
      next.bits = file_bits;
    end else if (file_width != next.width || file_height != next.height || file_bits != next.bits) begin
      fb_tb_pkg::fail("top", $sformatf("component %0d of the next frame differs in size", k));
    end
    if (!$value$plusargs({"recon", suffix, "=%s"}, path)) fb_tb_pkg::fail("top", {"+recon", suffix, "= is needed"});
    load_plane(path, next_plane_recon[k], file_width, file_height, file_bits);
    if (file_width != next.width || file_height != next.height)
      fb_tb_pkg::fail("top", $sformatf("reconstruction of component %0d of the next frame differs in size", k));
  end
  next.src_fmt = plusarg_int("src_fmt_b", default_container(next.bits));
  next.dst_fmt = plusarg_int("dst_fmt_b", default_container(next.bits));
  next.src_stride = ((next.width * container_bits(next.src_fmt) + 7) / 8 + 31) / 32 * 32 + 64;
  next.dst_stride = ((next.width * container_bits(next.dst_fmt) + 7) / 8 + 31) / 32 * 32 + 32;
  for (int k = 0; k < 3; k++) begin
    next.src_base[k] = 32'h8800_0000 + k * 32'h0100_0000;
    next.dst_base[k] = 32'h4800_0000 + k * 32'h0100_0000;
  end
endtask

// the frame of given settings and planes becomes the one that the stores, writes and checks work on
task automatic select_frame(input frame_settings_t settings, input bit next);
  take_frame_settings(settings);
  if (next) begin
    for (int k = 0; k < 3; k++) begin
      plane_source[k] = next_plane_source[k];
      plane_recon[k] = next_plane_recon[k];
      plane_line_state[k] = new[0];
    end
  end
  select_plane(0);
endtask

// the registers of the next frame as software writes them, its source stored first
task automatic program_next_frame(input frame_settings_t next);
  select_frame(next, 1'b1);
  store_source_planes();
  program_encoder();
  program_decoder();
  fb_tb_pkg::note("frames", $sformatf("next frame programmed: MODE %0d, %0d x %0d at %0d bits, NEAR %0d, lock %h, band %0d",
                                      mode, width, height, bits, near_ceiling, lock_mask, restart_lines));
endtask

// the packets [first, first + count) of the expected stream
function automatic void expected_packet_range(input int unsigned first, input int unsigned count,
                                              ref logic [BEAT_W-1:0] beats[$], ref bit last[$]);
  int unsigned packet = 0;
  beats.delete();
  last.delete();
  foreach (expected_beats[i]) begin
    if (packet >= first && packet < first + count) begin
      beats.push_back(expected_beats[i]);
      last.push_back(expected_last[i]);
    end
    if (expected_last[i]) packet++;
  end
endfunction

// the encoder re-enabled in mid-frame, with the registers of the next frame written while the continuing frame
// is still coded, before the re-enable or after it (+config_at=). The continuing frame is coded throughout with
// the settings of its own start, the next frame takes the next number and its new settings, and each is decoded
// to a destination of its own and compared with the model's reconstruction
task automatic test_reenable_config();
  frame_settings_t first;
  frame_settings_t next;
  int unsigned first_source[3][];
  int unsigned first_recon[3][];
  logic [BEAT_W-1:0] frame_beats[$];
  bit frame_last[$];
  int near_of[];
  string config_at;
  int period = line_period == 0 ? 1 : line_period;
  int unsigned first_packets;
  int unsigned next_packets;
  int unsigned lead_packets;
  longint unsigned next_read;
  longint unsigned first_done = 0;
  if (!$value$plusargs("config_at=%s", config_at)) config_at = "after";
  if (config_at != "before" && config_at != "after") fb_tb_pkg::fail("top", "+config_at= is before or after");
  first = current_frame_settings();
  for (int k = 0; k < 3; k++) begin
    first_source[k] = plane_source[k];
    first_recon[k] = plane_recon[k];
  end
  load_next_frame(next);
  first_packets = height * LANES * components;
  next_packets = next.height * LANES * (next.mode == 0 ? 1 : 3);
  lead_packets = (frames - 1) * first_packets;
  if (next_packets != required_plusarg("packets_b") || lead_packets + first_packets + next_packets != expected_packets)
    fb_tb_pkg::fail("top", "the expected packets do not hold the frames of this test");

  // the monitor takes NEAR and the lock mask at the enable, so each packet is compared with the model instead
  u_rate_monitor.near_rule = 1'b0;
  fb_tb_pkg::note("rate", "NEAR rule of the monitor off, every packet is compared with the model");

  program_encoder();
  program_decoder();
  enable_loopback();
  set_enables(1'b1, 1'b1);
  for (int i = 1; i < frames; i++) u_pacer.run_frame(height, period);
  u_pacer.run_frame(height / 2, period);
  // the encoder may lag the source by more than half a frame, and the enable is cleared only once it has sent
  // line 0 of the continuing frame, so that the frame it finishes is that one
  wait_packets(lead_packets + LANES * components, 20000);
  set_enables(1'b0, 1'b1);
  repeat (20) @(posedge clk);
  if (config_at == "before") program_next_frame(next);
  set_enables(1'b1, 1'b1);
  if (config_at == "after") program_next_frame(next);
  fb_tb_pkg::note("frames", $sformatf("next frame programmed %s the re-enable, at line %0d of frame %0d", config_at,
                                      first.height / 2, frames - 1));
  for (int y = first.height / 2; y < first.height; y++) begin
    u_pacer.pulse(1'b0);
    repeat (period) @(posedge clk);
  end
  u_pacer.run_frame(next.height, period);
  wait_packets(expected_packets, 20000);
  wait_writes_done(20000);
  final_packets = 1'b1;

  // the next frame's configuration is applied no later than its first read, which must come before the
  // continuing frame's last packet has left, or the two frames never met in the block
  next_read = 0;
  foreach (u_mem.read_log[i]) begin
    if (u_mem.read_log[i].addr >= next.src_base[0]) begin
      next_read = u_mem.read_log[i].cycle;
      break;
    end
  end
  if (u_sink.packet_end_cycle.size() >= lead_packets + first_packets) begin
    first_done = u_sink.packet_end_cycle[lead_packets+first_packets-1];
  end
  fb_tb_pkg::note("frames", $sformatf("first read of the next frame at cycle %0d, last packet of the continuing frame at %0d",
                                      next_read, first_done));
  if (next_read == 0 || first_done == 0 || next_read >= first_done) begin
    fb_tb_pkg::fail("top", "the case was not reached: the next frame was not read while the continuing frame was sent");
  end

  // the continuing frame, then the next one, each in its own destination with its own packets' NEAR
  for (int f = 0; f < 2; f++) begin
    if (f == 0) begin
      take_frame_settings(first);
      for (int k = 0; k < 3; k++) begin
        plane_source[k] = first_source[k];
        plane_recon[k] = first_recon[k];
      end
      select_plane(0);
      expected_packet_range(lead_packets, first_packets, frame_beats, frame_last);
    end else begin
      select_frame(next, 1'b1);
      expected_packet_range(lead_packets + first_packets, next_packets, frame_beats, frame_last);
    end
    collect_near(frame_beats, frame_last, near_of);
    for (int k = 0; k < components; k++) begin
      select_plane(k);
      fb_tb_pkg::note("decode", $sformatf("%s frame, component %0d at %h", f == 0 ? "continuing" : "next", k,
                                          dst_base));
      check_destination_near(1'b1, near_of);
    end
  end
  select_plane(0);
  check_clean_counters();
  check_counter(REG_ENC_FRAMES, frames + 1, "ENC_FRAMES");
  check_counter(REG_DEC_FRAMES, frames + 1, "DEC_FRAMES");
  check_counter(REG_ENC_LINES, expected_packets, "ENC_LINES");
  check_counter(REG_DEC_LINES, expected_packets, "DEC_LINES");
  report_counters();
endtask

// frames in one stream, each with a destination of its own that software writes once the frame before has its
// first line in memory, while that frame's tail is still in flight. Every byte that reaches memory is checked
// against the frame whose destination holds it, so a line written at another frame's destination fails even
// when a later write covers it
int unsigned dest_recon[][];
int dest_state[][];

// the planned frame, line and byte in the line of an address, -1 outside every frame's lines
function automatic int dest_region(input longint address, output int line, output int line_byte);
  foreach (frame_plan[k]) begin
    longint offset = address - longint'(frame_plan[k].dst_base);
    int used = (frame_plan[k].width * container_bits(frame_plan[k].dst_fmt) + 7) / 8;
    if (offset < 0 || offset >= longint'(frame_plan[k].height) * frame_plan[k].dst_stride) continue;
    line = offset / frame_plan[k].dst_stride;
    line_byte = offset % frame_plan[k].dst_stride;
    if (line_byte >= used) return -1;
    return k;
  end
  return -1;
endfunction

// a byte of planned frame k's line as the model's pixels give it, with the mask of the bits that BITS defines
function automatic logic [7:0] dest_expected_byte(input int k, input int line, input int line_byte,
                                                  output logic [7:0] mask);
  int pixel_bits = container_bits(frame_plan[k].dst_fmt);
  int first_bit = 8 * line_byte;
  logic [7:0] value = '0;
  mask = '0;
  for (int x = first_bit / pixel_bits; x < frame_plan[k].width && x * pixel_bits < first_bit + 8; x++) begin
    longint unsigned pixel = dest_recon[k][line*frame_plan[k].width+x];
    longint unsigned defined = pixel_bits == 16 ? 64'hFFFF : (64'd1 << frame_plan[k].bits) - 1;
    int shift = x * pixel_bits - first_bit;
    if (shift >= 0) begin
      value |= 8'((pixel << shift) & 64'hFF);
      mask |= 8'((defined << shift) & 64'hFF);
    end else begin
      value |= 8'((pixel >> -shift) & 64'hFF);
      mask |= 8'((defined >> -shift) & 64'hFF);
    end
  end
  return value & mask;
endfunction

// every traced byte against the frame whose destination holds it; the cycle at which each stripe-line of each
// frame was last written comes back for the premise
task automatic check_dest_trace(output longint unsigned last_write[][]);
  int unsigned wrong = 0;
  int unsigned unwanted = 0;
  int unsigned checked = 0;
  last_write = new[frame_plan.size()];
  foreach (frame_plan[k]) begin
    last_write[k] = new[frame_plan[k].height * LANES];
    foreach (last_write[k][i]) last_write[k][i] = 0;
  end
  foreach (u_mem.write_trace[t]) begin
    for (int i = 0; i < AXI_W / 8; i++) begin
      longint address;
      int k, line, line_byte, stripe, state;
      logic [7:0] got, expected, mask;
      if (!u_mem.write_trace[t].strb[i]) continue;
      address = longint'(u_mem.write_trace[t].addr) + i;
      k = dest_region(address, line, line_byte);
      if (k < 0) continue;
      stripe = (8 * line_byte / container_bits(frame_plan[k].dst_fmt)) / (frame_plan[k].width / LANES);
      state = dest_state[k][line*LANES+stripe];
      if (u_mem.write_trace[t].cycle > last_write[k][line*LANES+stripe])
        last_write[k][line*LANES+stripe] = u_mem.write_trace[t].cycle;
      checked++;
      if (state == -1) begin
        unwanted++;
        if (unwanted <= 4) begin
          fb_tb_pkg::fail("frames", $sformatf(
                          "cycle %0d: byte %h written in line %0d of stripe %0d of frame %0d, which the model leaves unwritten",
                          u_mem.write_trace[t].cycle, address, line, stripe, k));
        end
        continue;
      end
      got = u_mem.write_trace[t].data[i*8+:8];
      expected = dest_expected_byte(k, line, line_byte, mask);
      if ((got & mask) != expected) begin
        wrong++;
        if (wrong <= 4) begin
          fb_tb_pkg::fail("frames", $sformatf(
                          "cycle %0d: byte %h of line %0d stripe %0d at frame %0d's destination written as %h, the frame's line holds %h",
                          u_mem.write_trace[t].cycle, address, line, stripe, k, got & mask, expected));
        end
      end
    end
  end
  if (checked == 0) fb_tb_pkg::fail("frames", "no byte written at any frame's destination");
  fb_tb_pkg::note("frames", $sformatf("%0d bytes written at the frames' destinations, %0d differ from their frame, %0d in lines the model leaves unwritten",
                                      checked, wrong, unwanted));
endtask

// the arrival of a packet by its index in the stream, 0 when it never arrived
function automatic longint unsigned dest_arrival(input int packet);
  foreach (u_source.packet_end_index[i]) if (u_source.packet_end_index[i] == packet) return u_source.packet_end_cycle[i];
  return 0;
endfunction

// the case needs lines of frame older still to write when the first packet of frame newer arrives
task automatic check_dest_premise(input int older, input int newer, input longint unsigned last_write[][]);
  longint unsigned start = dest_arrival(frame_plan[newer].first_packet);
  int unsigned pending = 0;
  int unsigned lines = 0;
  if (start == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("the first packet of frame %0d never arrived", newer));
    return;
  end
  foreach (dest_state[older][i]) begin
    if (dest_state[older][i] < 0 || dest_state[older][i] == 2) continue;
    lines++;
    if (last_write[older][i] == 0 || last_write[older][i] > start) pending++;
  end
  fb_tb_pkg::note("frames", $sformatf("%0d of %0d stripe-lines of frame %0d not yet in memory when frame %0d started at cycle %0d",
                                      pending, lines, older, newer, start));
  if (pending == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: frame %0d was in memory before frame %0d started", older, newer));
  end
endtask

// the cycle at which each stripe-line of planned frame k was first written, 0 when never
function automatic void dest_first_writes(input int k, output longint unsigned first_write[]);
  first_write = new[frame_plan[k].height * LANES];
  foreach (first_write[i]) first_write[i] = 0;
  foreach (u_mem.write_trace[t]) begin
    for (int i = 0; i < AXI_W / 8; i++) begin
      int line, line_byte, stripe, position;
      if (!u_mem.write_trace[t].strb[i]) continue;
      if (dest_region(longint'(u_mem.write_trace[t].addr) + i, line, line_byte) != k) continue;
      stripe = (8 * line_byte / container_bits(frame_plan[k].dst_fmt)) / (frame_plan[k].width / LANES);
      position = line * LANES + stripe;
      if (first_write[position] == 0 || u_mem.write_trace[t].cycle < first_write[position])
        first_write[position] = u_mem.write_trace[t].cycle;
    end
  end
endfunction

// frame newer's first packet ends frame newer - 4, whose stripe-lines are still to be written when its last beat
// is offered: the receive port must hold that beat until every packet and decoded line of the older frame has
// been taken by the write master. With a memory that takes every write at once, a line first written more than
// REUSE_TAKEN_CYCLES after the offer was not yet taken when the beat was offered
localparam int REUSE_TAKEN_CYCLES = 64;

task automatic check_reuse_wait(input int newer);
  int older = newer - 4;
  int first = frame_plan[newer].first_packet;
  longint unsigned first_write[];
  longint unsigned offered;
  int unsigned held;
  int unsigned late = 0;
  if (older < 0 || !rx_last_offered.exists(first)) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: the last beat of frame %0d's first packet never came", newer));
    return;
  end
  offered = rx_last_offered[first];
  held = rx_last_held.exists(first) ? rx_last_held[first] : 0;
  dest_first_writes(older, first_write);
  foreach (first_write[i]) begin
    if (dest_state[older][i] < 0 || dest_state[older][i] == 2) continue;
    if (first_write[i] == 0 || first_write[i] > offered + REUSE_TAKEN_CYCLES) late++;
  end
  fb_tb_pkg::note("frames", $sformatf("last beat of frame %0d's first packet offered at cycle %0d and held %0d cycles, %0d stripe-lines of frame %0d begun more than %0d cycles after the offer",
                                      newer, offered, held, late, older, REUSE_TAKEN_CYCLES));
  if (plusarg_int("aw_high_max", 0) != 0 || plusarg_int("ready", 70) != 100 || plusarg_int("lat_max", 100) > 8)
    fb_tb_pkg::fail("frames", "the wait check needs a memory that takes every write at once (+ready=100, +lat_max=8 at most)");
  if (late == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: no stripe-line of frame %0d begun more than %0d cycles after frame %0d's last beat was offered",
                                        older, REUSE_TAKEN_CYCLES, newer));
  end else if (held == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("the receive port took the last beat of frame %0d's first packet at once, with %0d stripe-lines of frame %0d still to begin",
                                        newer, late, older));
  end
endtask

// frame newer's first packet ends frame newer - 4 while a lane still owes concealed lines of it: of the owed
// lines not yet begun when the last beat is taken, only the one the write master may already hold is written
task automatic check_reuse_drop(input int newer);
  int older = newer - 4;
  longint unsigned first_write[];
  longint unsigned start = dest_arrival(frame_plan[newer].first_packet);
  int unsigned owed = 0;
  int unsigned begun = 0;
  if (older < 0 || start == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: the first packet of frame %0d never arrived", newer));
    return;
  end
  dest_first_writes(older, first_write);
  foreach (first_write[i]) begin
    if (dest_state[older][i] != 3) continue;
    if (first_write[i] == 0 || first_write[i] > start) owed++;
    if (first_write[i] > start) begun++;
  end
  fb_tb_pkg::note("frames", $sformatf("%0d owed stripe-lines of frame %0d not begun when frame %0d started at cycle %0d, %0d of them begun later",
                                      owed, older, newer, start, begun));
  if (owed < 2) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: %0d owed stripe-lines of frame %0d left at frame %0d's frame start, 2 needed",
                                        owed, older, newer));
  end else if (begun > 1) begin
    fb_tb_pkg::fail("frames", $sformatf("%0d owed stripe-lines of frame %0d begun after frame %0d ended it, at most 1 may be",
                                        begun, older, newer));
  end
endtask

task automatic wait_dest_first_line(input int k);
  int unsigned seen = 0;
  for (int unsigned cycles = 0; cycles < 200000; cycles++) begin
    while (seen < u_mem.write_log.size()) begin
      int line, line_byte;
      if (dest_region(longint'(u_mem.write_log[seen].first_byte), line, line_byte) == k) return;
      seen++;
    end
    @(posedge clk);
  end
  fb_tb_pkg::fail("frames", $sformatf("no line of frame %0d reached memory", k));
endtask

// the plan of a destinations test, per_frame entries a frame, its stream's beats with each packet's first beat,
// and the model's lines of each entry; loaded is false when the test cannot go on
task automatic load_destinations(input int per_frame, ref logic [127:0] beats[$], ref bit lasts[$],
                                 ref int packet_start[$], output bit loaded);
  string plan_path;
  string input_path;
  loaded = 1'b0;
  if (!$value$plusargs("frame_plan=%s", plan_path) || !$value$plusargs("input=%s", input_path)) begin
    fb_tb_pkg::fail("top", "+frame_plan= and +input= are needed by this test");
    return;
  end
  load_frame_plan(plan_path);
  if (fb_tb_pkg::load_beats(input_path, beats, lasts) <= 0) fb_tb_pkg::fail("top", {"no beats in ", input_path});
  if (frame_plan.size() == 0 || frame_plan.size() % per_frame != 0) begin
    fb_tb_pkg::fail("top", $sformatf("the plan does not hold %0d entries for every frame", per_frame));
    return;
  end
  packet_start.push_back(0);
  foreach (lasts[i]) if (lasts[i]) packet_start.push_back(i + 1);
  if (frame_plan[$].end_packet != packet_start.size() - 1) fb_tb_pkg::fail("top", "the plan leaves packets out");
  dest_recon = new[frame_plan.size()];
  dest_state = new[frame_plan.size()];
  foreach (frame_plan[k]) begin
    select_planned_frame(k);
    dest_recon[k] = recon_pixels;
    dest_state[k] = line_state;
  end
  if (plusarg_int("aw_high_max", 0) != 0) begin
    u_mem.set_aw_bursts(plusarg_int("aw_high_min", 1), plusarg_int("aw_high_max", 0), plusarg_int("aw_low_min", 0),
                        plusarg_int("aw_low_max", 0));
  end
  u_mem.trace_writes = 1'b1;
  loaded = 1'b1;
endtask

// every entry's lines in memory against the model, and the write trace; dropped counts the owed lines that a lane
// left unwritten at its new frame
task automatic check_destinations(input int per_frame, ref logic [127:0] beats[$], ref bit lasts[$],
                                  ref int packet_start[$], output longint unsigned last_write[][],
                                  output int unsigned dropped);
  int unsigned outside;
  dropped = 0;
  foreach (frame_plan[k]) begin
    check_planned_frame(k, beats, lasts, packet_start, (per_frame == 1) ? "at the end" :
                        $sformatf("(frame %0d component %0d) at the end", k / per_frame, k % per_frame));
    dropped += owed_lines_dropped();
  end
  check_dest_trace(last_write);
  outside = writes_outside_plan();
  if (outside != 0) fb_tb_pkg::fail("decode", $sformatf("%0d bytes written outside the lines of every frame", outside));
endtask

// the counters at the end of a destinations test, DEC_FRAMES apart, with the owed lines left unwritten at a new
// frame taken off the model's counts
task automatic check_destination_counters(input int unsigned dropped);
  logic [31:0] lines_done, crc_errors, concealed_lines, near_max_seen;
  int exp_lines = required_plusarg("exp_dec_lines");
  int exp_concealed = required_plusarg("exp_concealed");
  fb_tb_pkg::note("counters", $sformatf("%0d owed lines left unwritten at a new frame", dropped));
  monitor_status(lines_done, crc_errors, concealed_lines, near_max_seen);
  if (lines_done != exp_lines - dropped)
    fb_tb_pkg::fail("counters", $sformatf("DEC_LINES is %0d, the model gives %0d", lines_done, exp_lines - dropped));
  if (concealed_lines != exp_concealed - dropped) begin
    fb_tb_pkg::fail("counters", $sformatf("CONCEALED_LINES is %0d, the model gives %0d", concealed_lines,
                                          exp_concealed - dropped));
  end
  check_counter(REG_LOST_LINES, required_plusarg("exp_lost"), "LOST_LINES");
  check_counter(REG_CRC_ERRORS, required_plusarg("exp_crc"), "CRC_ERRORS");
  check_counter(REG_HDR_ERRORS, required_plusarg("exp_hdr"), "HDR_ERRORS");
  check_counter(REG_WR_ERRORS, 0, "WR_ERRORS");
endtask

task automatic test_frame_destinations();
  string text;
  logic [127:0] beats[$];
  bit lasts[$];
  int packet_start[$];
  int premise_pairs[$];
  int settle_before[$];
  longint unsigned last_write[][];
  int pause_at = plusarg_int("pause_at", -1);
  int unsigned dropped;
  bit loaded;
  if ($value$plusargs("premise_pairs=%s", text)) parse_list(text, premise_pairs);
  if ($value$plusargs("settle_before=%s", text)) parse_list(text, settle_before);
  load_destinations(1, beats, lasts, packet_start, loaded);
  if (!loaded) return;

  take_planned_destination(0);
  program_decoder();
  set_enables(1'b0, 1'b1);
  foreach (frame_plan[k]) begin
    if (k != 0) begin
      wait_dest_first_line(k - 1);
      take_planned_destination(k);
      program_decoder();
    end
    foreach (settle_before[i]) begin
      if (settle_before[i] != k) continue;
      // the link quiet and the writes settled, the counters as the model gives them before this frame
      wait_writes_done(1000);
      check_counter(REG_DEC_LINES, frame_plan[k].lines_before, $sformatf("DEC_LINES before frame %0d", k));
      check_counter(REG_LOST_LINES, frame_plan[k].lost_before, $sformatf("LOST_LINES before frame %0d", k));
      check_counter(REG_CONCEALED_LINES, frame_plan[k].concealed_before, $sformatf("CONCEALED_LINES before frame %0d", k));
      check_counter(REG_DEC_FRAMES, frame_plan[k].frames_before, $sformatf("DEC_FRAMES before frame %0d", k));
    end
    for (int p = frame_plan[k].first_packet; p < frame_plan[k].end_packet; p++) begin
      if (p == pause_at) begin
        int unsigned pause = fb_tb_pkg::rand_range(plusarg_int("pause_min", 0), plusarg_int("pause_max", 0));
        while (u_source.pending_beats() != 0 || rx_tvalid) @(posedge clk);
        repeat (pause) @(posedge clk);
        fb_tb_pkg::note("frames", $sformatf("link quiet for %0d cycles before packet %0d", pause, p));
      end
      for (int i = packet_start[p]; i < packet_start[p+1]; i++) u_source.push_beat(beats[i], lasts[i]);
    end
  end
  wait_writes_done(20000);

  check_destinations(1, beats, lasts, packet_start, last_write, dropped);
  for (int i = 0; i + 1 < premise_pairs.size(); i += 2) check_dest_premise(premise_pairs[i], premise_pairs[i+1], last_write);
  if (plusarg_int("wait_at", -1) >= 0) check_reuse_wait(plusarg_int("wait_at", -1));
  if (plusarg_int("drop_at", -1) >= 0) check_reuse_drop(plusarg_int("drop_at", -1));
  check_destination_counters(dropped);
  check_counter(REG_DEC_FRAMES, required_plusarg("exp_dec_frames"), "DEC_FRAMES");
  report_counters();
endtask

// color frames in one stream, sent as test_frame_destinations sends them, each with three destination planes of
// its own that software writes once the frame before has its first line in memory. The plan holds one entry a
// plane, three for each frame in component order, each naming the frame's packets, so every byte that reaches
// memory is checked against the plane whose destination holds it
task automatic check_color_dest_premise(input int older, input int newer, input longint unsigned last_write[][]);
  longint unsigned start = dest_arrival(frame_plan[3*newer].first_packet);
  int unsigned pending = 0;
  int unsigned lines = 0;
  if (start == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("the first packet of color frame %0d never arrived", newer));
    return;
  end
  for (int k = 3 * older; k < 3 * older + 3; k++) begin
    foreach (dest_state[k][i]) begin
      if (dest_state[k][i] < 0 || dest_state[k][i] == 2) continue;
      lines++;
      if (last_write[k][i] == 0 || last_write[k][i] > start) pending++;
    end
  end
  fb_tb_pkg::note("frames", $sformatf("%0d of %0d component-lines of color frame %0d not yet in memory when frame %0d started at cycle %0d",
                                      pending, lines, older, newer, start));
  if (pending == 0) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: color frame %0d was in memory before frame %0d started",
                                        older, newer));
  end
endtask

task automatic test_color_destinations();
  string text;
  logic [127:0] beats[$];
  bit lasts[$];
  int packet_start[$];
  int premise_pairs[$];
  longint unsigned last_write[][];
  int unsigned dropped;
  bit loaded;
  if (components != 3) fb_tb_pkg::fail("top", "a color_destinations test needs +mode= 1 or 2");
  if ($value$plusargs("premise_pairs=%s", text)) parse_list(text, premise_pairs);
  load_destinations(3, beats, lasts, packet_start, loaded);
  if (!loaded) return;

  for (int f = 0; f < frame_plan.size() / 3; f++) begin
    if (f != 0) wait_dest_first_line(3 * (f - 1));
    take_planned_destination(3 * f);
    for (int k = 0; k < 3; k++) plane_dst_base[k] = frame_plan[3*f+k].dst_base;
    program_decoder();
    if (f == 0) set_enables(1'b0, 1'b1);
    for (int i = packet_start[frame_plan[3*f].first_packet]; i < packet_start[frame_plan[3*f].end_packet]; i++)
      u_source.push_beat(beats[i], lasts[i]);
  end
  wait_writes_done(20000);

  check_destinations(3, beats, lasts, packet_start, last_write, dropped);
  for (int i = 0; i + 1 < premise_pairs.size(); i += 2)
    check_color_dest_premise(premise_pairs[i], premise_pairs[i+1], last_write);
  check_destination_counters(dropped);
  check_counter(REG_DEC_FRAMES, required_plusarg("exp_dec_frames"), "DEC_FRAMES");
  report_counters();
endtask

// frames sent while the memory holds every write response back, so that the responses of the first frame's
// lines return only after newer frames have taken over its destination copy. Each frame's destination is
// written once the receive port has taken the frame before, grayscale frames with one plan entry each and color
// frames with three. Before packet release_packet the link is idle with the first frame's bursts unanswered:
// DEC_FRAMES is read, DEC_FRAME is cleared and the responses are let go. Once they have returned, and again
// with the writes settled before packet settle_packet where the test names one, DEC_FRAMES must give the
// model's count for the packets sent so far, and DEC_FRAME must be set only if that count has grown since the
// release
localparam int WRITE_BURSTS_OUTSTANDING = 8;

// the receive port has taken every packet sent, false when it still holds some after limit cycles
task automatic wait_link_idle(input int unsigned limit, output bit idle);
  idle = 1'b0;
  for (int unsigned cycles = 0; cycles < limit; cycles++) begin
    if (u_source.pending_beats() == 0 && !rx_tvalid) begin
      idle = 1'b1;
      break;
    end
    @(posedge clk);
  end
  repeat (4) @(posedge clk);
endtask

task automatic wait_bursts_held(input int unsigned bursts, input int unsigned limit);
  for (int unsigned cycles = 0; cycles < limit; cycles++) begin
    if (u_mem.responses_owed() >= bursts) return;
    @(posedge clk);
  end
  fb_tb_pkg::fail("frames", $sformatf("case not reached: %0d write bursts wait for their responses, %0d needed",
                                      u_mem.responses_owed(), bursts));
endtask

task automatic check_late_frames(input int expected, input int at_release, input string when);
  logic [31:0] value;
  reg_read(REG_DEC_FRAMES, value);
  fb_tb_pkg::note("frames", $sformatf("DEC_FRAMES %0d %s, the model gives %0d", value, when, expected));
  if (value != expected)
    fb_tb_pkg::fail("counters", $sformatf("DEC_FRAMES is %0d %s, the model gives %0d", value, when, expected));
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_DEC_FRAME_BIT] != (expected != at_release)) begin
    fb_tb_pkg::fail("irq", $sformatf("DEC_FRAME is %0b %s, with %0d frames ended since the release in the model",
                                     value[IRQ_DEC_FRAME_BIT], when, expected - at_release));
  end
endtask

// false when the case was not reached
task automatic release_late_responses(input int per_frame, input int expected, output bit reached);
  longint unsigned first_write[];
  logic [31:0] value;
  int unsigned decoded = 0;
  int unsigned unwritten = 0;
  bit idle;
  reached = 1'b0;

  // every packet taken, and time for the lanes to act on the last of them
  wait_link_idle(20000, idle);
  if (!idle) begin
    fb_tb_pkg::fail("frames", "case not reached: the receive port holds packets back with the write responses held");
    return;
  end
  repeat (400) @(posedge clk);
  if (u_mem.write_log.size() != 0 || u_mem.responses_owed() != WRITE_BURSTS_OUTSTANDING) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: %0d write responses returned and %0d held before the release, 0 and %0d needed",
                                        u_mem.write_log.size(), u_mem.responses_owed(), WRITE_BURSTS_OUTSTANDING));
    return;
  end
  // the first frame's decoded last lines are in memory, so their responses are among those held
  dest_first_writes(per_frame - 1, first_write);
  for (int s = 0; s < LANES; s++) begin
    int position = (frame_plan[0].height - 1) * LANES + s;
    if (dest_state[per_frame-1][position] != 0) continue;
    decoded++;
    if (first_write[position] == 0) unwritten++;
  end
  if (decoded == 0 || unwritten != 0) begin
    fb_tb_pkg::fail("frames", $sformatf("case not reached: the first frame's last line decoded on %0d lanes, %0d of them not written before the release",
                                        decoded, unwritten));
    return;
  end
  reached = 1'b1;

  reg_read(REG_DEC_FRAMES, value);
  fb_tb_pkg::note("frames", $sformatf("DEC_FRAMES %0d with %0d write responses held, the model gives %0d", value,
                                      u_mem.responses_owed(), expected));
  if (value != expected) begin
    fb_tb_pkg::fail("counters", $sformatf("DEC_FRAMES is %0d with the write responses held, the model gives %0d",
                                          value, expected));
  end
  reg_write(REG_IRQ_STATUS, 32'd1 << IRQ_DEC_FRAME_BIT);
  u_mem.hold_write_responses(1'b0);
  wait_writes_done(2000);
  if (!u_mem.idle()) fb_tb_pkg::fail("frames", "write transfers still outstanding after the release");
  check_late_frames(expected, expected, $sformatf("once %0d held write responses have returned", u_mem.write_log.size()));
endtask

task automatic test_late_responses();
  logic [127:0] beats[$];
  bit lasts[$];
  int packet_start[$];
  longint unsigned last_write[][];
  int release_packet = required_plusarg("release_packet");
  int release_frames = required_plusarg("release_frames");
  int settle_packet = plusarg_int("settle_packet", -1);
  int per_frame = components;
  int unsigned dropped;
  bit loaded;
  int exp_dec_frames = required_plusarg("exp_dec_frames");
  load_destinations(per_frame, beats, lasts, packet_start, loaded);
  if (!loaded) return;
  if (release_packet <= frame_plan[per_frame].first_packet || release_packet >= packet_start.size() - 1 ||
      (settle_packet >= 0 && (settle_packet <= release_packet || settle_packet >= packet_start.size() - 1))) begin
    fb_tb_pkg::fail("top", "+release_packet= must come after the second frame starts, +settle_packet= after it");
    return;
  end
  u_mem.hold_write_responses(1'b1);

  for (int f = 0; f < frame_plan.size() / per_frame; f++) begin
    int k = per_frame * f;
    for (int p = frame_plan[k].first_packet; p < frame_plan[k].end_packet; p++) begin
      if (f == 1 && p == frame_plan[k].first_packet) wait_bursts_held(WRITE_BURSTS_OUTSTANDING, 20000);
      if (p == release_packet) begin
        bit reached;
        release_late_responses(per_frame, release_frames, reached);
        if (!reached) begin
          u_mem.hold_write_responses(1'b0);
          return;
        end
      end
      if (p == settle_packet) begin
        wait_writes_done(2000);
        check_late_frames(required_plusarg("settle_frames"), release_frames, "with the writes settled");
      end
      if (f != 0 && p == frame_plan[k].first_packet) begin
        bit idle;
        wait_link_idle(20000, idle);
        if (!idle) begin
          fb_tb_pkg::fail("frames", $sformatf("case not reached: the receive port holds frame %0d back with the write responses held",
                                              f - 1));
          u_mem.hold_write_responses(1'b0);
          return;
        end
      end
      if (p == frame_plan[k].first_packet) begin
        take_planned_destination(k);
        for (int plane = 0; plane < per_frame; plane++) plane_dst_base[plane] = frame_plan[k+plane].dst_base;
        program_decoder();
        if (f == 0) set_enables(1'b0, 1'b1);
      end
      for (int i = packet_start[p]; i < packet_start[p+1]; i++) u_source.push_beat(beats[i], lasts[i]);
    end
  end
  wait_writes_done(20000);

  check_destinations(per_frame, beats, lasts, packet_start, last_write, dropped);
  check_destination_counters(dropped);
  check_late_frames(exp_dec_frames, release_frames, "at the end");
  report_counters();
endtask

// encoder frames around a re-enable, and a source ahead of the encoder

// times source line y has been requested whole: the fewest, over the line's beats, of its requests divided by
// the stripes that share the beat, since each stripe reads a shared beat for itself
function automatic int source_line_reads(input int y);
  int requested[longint unsigned];
  longint unsigned line_start = longint'(src_base) + longint'(y) * src_stride;
  longint unsigned first = line_start / 32;
  longint unsigned last = (line_start + line_bytes(src_fmt) - 1) / 32;
  int stripe_bytes = stripe_width * container_bits(src_fmt) / 8;
  int fewest = -1;
  foreach (u_mem.read_log[i]) begin
    longint unsigned start = longint'(u_mem.read_log[i].addr) / 32;
    for (longint unsigned beat = start; beat <= start + u_mem.read_log[i].len; beat++) begin
      if (beat >= first && beat <= last) requested[beat] = requested.exists(beat) ? requested[beat] + 1 : 1;
    end
  end
  for (longint unsigned beat = first; beat <= last; beat++) begin
    int offset = int'((beat - first) * 32);
    int first_stripe = offset / stripe_bytes;
    int last_stripe = (offset + 31) / stripe_bytes;
    int count = requested.exists(beat) ? requested[beat] : 0;
    if (last_stripe > LANES - 1) last_stripe = LANES - 1;
    count = count / (last_stripe - first_stripe + 1);
    if (fewest < 0 || count < fewest) fewest = count;
  end
  return fewest;
endfunction

// every burst requested so far has returned its last beat
function automatic bit source_reads_idle();
  return u_mem.read_queue.size() == 0 && !rvalid;
endfunction

// lines [0, lines) of the source each requested at least times times, and every read answered
task automatic wait_source_reads(input int lines, input int times, input int unsigned limit, input string what);
  for (int unsigned cycle = 0; cycle < limit; cycle++) begin
    bit done = source_reads_idle();
    for (int y = 0; y < lines && done; y++) done = source_line_reads(y) >= times;
    if (done) return;
    @(posedge clk);
  end
  fb_tb_pkg::fail("top", $sformatf("%s not fetched within %0d cycles", what, limit));
endtask

task automatic wait_sent(input int unsigned packets, input int unsigned limit, input string what);
  for (int unsigned cycle = 0; cycle < limit && u_sink.packets < packets; cycle++) @(posedge clk);
  if (u_sink.packets < packets) fb_tb_pkg::fail("top", $sformatf("%0d packets, %0d wanted %s", u_sink.packets,
                                                                 packets, what));
endtask

// frame 0 all but sent with the transmit port stalled and ENC_EN cleared; once every read of it has completed and
// with ENC_BUSY still set, the registers of the next frame written and ENC_EN set again. Frame 0 keeps its own
// settings to its end, and the next frame is number 1 with the new ones
task automatic test_reenable_reads_done();
  int held_lines = plusarg_int("held_lines", 2);
  int unsigned first_packets = height * LANES;
  int unsigned sent_at_enable;
  int file_width, file_height, file_bits;
  int next_thresh[3];
  logic [31:0] status;
  string path;
  if (!$value$plusargs("frame_b=%s", path)) fb_tb_pkg::fail("top", "+frame_b= is needed");
  next_thresh[0] = required_plusarg("t1_b");
  next_thresh[1] = required_plusarg("t2_b");
  next_thresh[2] = required_plusarg("t3_b");
  program_encoder();
  set_enables(1'b1, 1'b0);
  u_pacer.run_frame(height, line_period);
  wait_sent((height - held_lines) * LANES, 20000, "before the stall");
  u_sink.stall_percent = 100;
  set_enables(1'b0, 1'b0);
  wait_source_reads(height, 1, 20000, "frame 0");
  reg_read(REG_STATUS, status);
  sent_at_enable = u_sink.packets;
  fb_tb_pkg::note("frames", $sformatf("reads of frame 0 done with %0d of its %0d packets sent, STATUS %h",
                                      sent_at_enable, first_packets, status));
  if (!status[STATUS_ENC_BUSY_BIT] || sent_at_enable >= first_packets) begin
    fb_tb_pkg::fail("top", "the case was not reached: frame 0 sent or the encoder not busy once its reads were done");
  end

  // the next frame's registers, then the enable, then its source and its pulses
  void'(fb_tb_pkg::load_pixels(path, source_pixels, file_width, file_height, file_bits));
  if (file_width != width) fb_tb_pkg::fail("top", "the next frame differs in width");
  height = file_height;
  bits = file_bits;
  near_ceiling = required_plusarg("near_b");
  lock_mask = required_plusarg("lock_b");
  thresh = next_thresh;
  reg_write(REG_THRESH_A, (thresh[1] << THRESH_T2_LSB) | (thresh[0] << THRESH_T1_LSB));
  reg_write(REG_THRESH_B, thresh[2] << THRESH_T3_LSB);
  reg_write(REG_FRAME_SIZE, (height << FRAME_HEIGHT_LSB) | (width << FRAME_WIDTH_LSB));
  reg_write(REG_FRAME_FMT, bits << FRAME_BITS_LSB);
  reg_write(REG_NEAR, (lock_mask << NEAR_LOCK_LSB) | (near_ceiling << NEAR_CEILING_LSB));
  set_enables(1'b1, 1'b0);
  if (u_sink.packets != sent_at_enable) fb_tb_pkg::fail("top", "a packet left the stalled transmit port");
  store_source_frame();
  u_pacer.run_frame(height, line_period);
  u_sink.stall_percent = tx_stall_percent;
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  check_clean_counters();
  check_counter(REG_ENC_FRAMES, 2, "ENC_FRAMES");
  check_counter(REG_ENC_LINES, expected_packets, "ENC_LINES");
  report_counters();
endtask

// three frames whose pulses come in consecutive cycles (+early_after=0), or a frame whose pulses come at once
// followed, once its first read is out, by the first k pulses of the next frame and a frame start
// (+early_after=k). The sync error of the second case finishes the next frame, and the frame start after its
// last line has been fetched starts the third
task automatic test_source_ahead();
  int early = plusarg_int("early_after", 0);
  int unsigned margin = plusarg_int("fetch_margin", 50);
  bit starts[$];
  logic [31:0] value;
  program_encoder();
  set_enables(1'b1, 1'b0);
  if (early == 0) begin
    for (int f = 0; f < 3; f++) for (int y = 0; y < height; y++) starts.push_back(y == 0);
    u_pacer.run_pulses(starts);
  end else begin
    for (int y = 0; y < height; y++) starts.push_back(y == 0);
    u_pacer.run_pulses(starts);
    for (int cycle = 0; cycle < 20000 && u_mem.read_log.size() == 0; cycle++) @(posedge clk);
    if (u_mem.read_log.size() == 0) fb_tb_pkg::fail("top", "frame 0 issued no read");
    starts.delete();
    for (int y = 0; y < early; y++) starts.push_back(y == 0);
    starts.push_back(1'b1);
    u_pacer.run_pulses(starts);
    wait_source_reads(height, 2, 40000, "the last line of frame 1");
    repeat (margin) @(posedge clk);
    fb_tb_pkg::note("frames", $sformatf("frame 1 fetched, %0d packets sent, frame start of frame 2", u_sink.packets));
    u_pacer.run_frame(height, line_period);
  end
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  check_counter(REG_SYNC_ERRORS, early == 0 ? 0 : 1, "SYNC_ERRORS");
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_SYNC_ERR_BIT] != (early != 0)) begin
    fb_tb_pkg::fail("irq", $sformatf("SYNC_ERR is %0b in IRQ_STATUS %h", value[IRQ_SYNC_ERR_BIT], value));
  end
  check_counter(REG_ENC_FRAMES, 3, "ENC_FRAMES");
  check_counter(REG_ENC_LINES, expected_packets, "ENC_LINES");
  report_counters();
endtask

// frame 0 (+height_a= lines) fetched behind a stalled transmit port and frame 1's pulses credited behind it, then
// FRAME_SIZE.HEIGHT written (+height_b=) before frame 2's frame start. Frame 1 has not begun, so that frame start
// judges it by the new HEIGHT, and frame 1 takes the new HEIGHT at its own frame start. With more lines than
// frame 1 had pulses the frame start is a sync error: frame 1 is finished with the rest of its lines taken as
// ready, frame 2's pulses are discarded, and frame 2 starts at the frame start after frame 1 has been fetched
task automatic test_source_ahead_height();
  int first_height = required_plusarg("height_a");
  int next_height = required_plusarg("height_b");
  bit sync_error = next_height > first_height;
  bit starts[$];
  logic [31:0] value;
  if (first_height > height || next_height > height) fb_tb_pkg::fail("top", "the stored frame is shorter than a HEIGHT");
  height = first_height;
  program_encoder();
  u_sink.stall_percent = 100;
  set_enables(1'b1, 1'b0);
  for (int f = 0; f < 2; f++) for (int y = 0; y < first_height; y++) starts.push_back(y == 0);
  u_pacer.run_pulses(starts);
  repeat (200) @(posedge clk);
  reg_write(REG_FRAME_SIZE, (next_height << FRAME_HEIGHT_LSB) | (width << FRAME_WIDTH_LSB));
  starts.delete();
  for (int y = 0; y < next_height; y++) starts.push_back(y == 0);
  u_pacer.run_pulses(starts);
  repeat (20) @(posedge clk);
  // frame 1 begins only once the last read burst of frame 0 has been issued
  if (source_line_reads(first_height - 1) != 0) begin
    fb_tb_pkg::fail("top", "case not reached: frame 0's last line was requested before frame 2's frame start");
  end
  fb_tb_pkg::note("frames", $sformatf("HEIGHT %0d written with frame 1 credited and %0d packets sent, then frame 2's frame start",
                                      next_height, u_sink.packets));
  u_sink.stall_percent = tx_stall_percent;
  if (sync_error) begin
    wait_source_reads(first_height, 2, 40000, "frame 1 over frame 0's lines");
    wait_source_reads(next_height, 1, 40000, "the last line of frame 1");
    repeat (50) @(posedge clk);
    fb_tb_pkg::note("frames", $sformatf("frame 1 fetched, %0d packets sent, frame start of frame 2", u_sink.packets));
    u_pacer.run_frame(next_height, line_period);
  end
  height = next_height;
  wait_packets(expected_packets, 20000);
  final_packets = 1'b1;
  check_counter(REG_SYNC_ERRORS, sync_error, "SYNC_ERRORS");
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_SYNC_ERR_BIT] != sync_error) begin
    fb_tb_pkg::fail("irq", $sformatf("SYNC_ERR is %0b in IRQ_STATUS %h", value[IRQ_SYNC_ERR_BIT], value));
  end
  check_counter(REG_ENC_FRAMES, 3, "ENC_FRAMES");
  check_counter(REG_ENC_LINES, expected_packets, "ENC_LINES");
  report_counters();
endtask

// with +reenable_line=n, ENC_EN cleared once every stripe has sent line n - 1 and set again +reenable_gap=
// cycles later, while the frame goes on
task automatic reenable_mid_frame();
  int line = plusarg_int("reenable_line", -1);
  int gap = plusarg_int("reenable_gap", 1);
  if (line < 0) return;
  wait_sent(line * LANES * components, 40000, "before the re-enable");
  reg_write(REG_CTRL, 32'd1 << CTRL_DEC_EN_BIT);
  repeat (gap) @(posedge clk);
  reg_write(REG_CTRL, (32'd1 << CTRL_DEC_EN_BIT) | (32'd1 << CTRL_ENC_EN_BIT));
  fb_tb_pkg::note("rate", $sformatf("ENC_EN cleared and set again %0d cycles apart with %0d packets sent", gap,
                                    u_sink.packets));
  if (u_sink.packets >= frames * height * LANES * components) begin
    fb_tb_pkg::fail("top", "the case was not reached: every packet was sent before the re-enable");
  end
endtask

task automatic run_test(input string name);
  case (name)
    "reg_reset": test_reg_reset();
    "reg_after_reset": test_reg_after_reset();
    "encode": test_encode();
    "decode": test_decode();
    "decode_toggle": test_decode_toggle();
    "decode_loss": test_decode_loss();
    "decode_frames": test_decode_frames();
    "frame_destinations": test_frame_destinations();
    "loopback": test_loopback();
    "reset_mid": test_reset_mid();
    "pulse_in_reset": test_pulse_in_reset();
    "sync_error": test_sync_error();
    "stop_quiet_source": test_stop_quiet_source();
    "encoder_restart": test_encoder_restart();
    "encoder_reenable": test_encoder_reenable();
    "reenable_config": test_reenable_config();
    "reenable_reads_done": test_reenable_reads_done();
    "source_ahead": test_source_ahead();
    "rate": test_rate();
    "monitor": test_monitor();
    "axi_errors": test_axi_errors();
    "config_error": test_config_error();
    "color_refuses": test_color_refuses();
    "mode_mix": test_mode_mix();
    "mode_refused": test_mode_refused();
    "color0_gray_after": test_color0_gray_after();
    "mode_inflight": test_mode_inflight();
    "source_ahead_height": test_source_ahead_height();
    "color_destinations": test_color_destinations();
    "late_responses": test_late_responses();
    default: fb_tb_pkg::fail("top", {"unknown test ", name});
  endcase
endtask
