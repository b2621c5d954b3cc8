module tb_fb_pack;

  import fb_tb_pkg::*;

  parameter int LANES = 4;
  parameter int MAX_BITS = 16;
  parameter int ADDR_W = 32;
  parameter int LINES = 90;
  parameter int HEIGHT = 9;

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"
  `include "fb_pkt.vh"

  typedef logic [BEAT_W-1:0] beat_t;
  typedef struct {
    beat_t data;
    bit last;
  } expected_beat_t;

  logic clk = 1'b0;
  // starts high so that the reset at time 0 is an edge
  logic rst_n = 1'b1;
  bit reset_released = 1'b0;
  logic [2*ENC_CFG_W-1:0] enc_cfg = '0;

  always #5 clk = ~clk;

  // lane side of every packer
  logic [LANES-1:0] tok_valid = '0;
  logic [LANES-1:0] tok_ready;
  logic [SYM_TYPE_W-1:0] tok_type[LANES];
  logic [TOKEN_W-1:0] tok_bits[LANES];
  logic [TOKEN_LEN_W-1:0] tok_len[LANES];
  logic [SYM_PAYLOAD_W-1:0] tok_line[LANES];
  logic [LANES-1:0] px_valid = '0;
  logic [LANES-1:0] px_ready;
  logic [3:0] px_count[LANES];
  logic [WORD_W-1:0] px_data[LANES];
  logic [LANES-1:0] half_free;
  logic [LANES-1:0] half_claim = '0;
  logic [LANES-1:0] line_done;
  logic [LANES-1:0] line_raw;
  logic [PKT_LEN_W-1:0] line_bits[LANES];
  logic [LANES-1:0] line_parity;
  logic [LANES*8-1:0] store_beats;
  logic [LANES-1:0] evt_raw;
  logic [LANES-1:0] pack_busy;
  logic [LANES-1:0] lane_tvalid;
  logic [LANES-1:0] lane_tready;
  logic [LANES*BEAT_W-1:0] lane_tdata;
  logic [LANES-1:0] lane_tlast;
  logic [LANES-1:0] lane_frame_end;

  logic [BEAT_W-1:0] tx_tdata;
  logic tx_tlast;
  logic tx_tvalid;
  logic tx_tready = 1'b0;
  logic evt_line;
  logic evt_frame;
  logic txm_busy;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fb_pack #(
        .LANES(LANES),
        .MAX_BITS(MAX_BITS),
        .ADDR_W(ADDR_W),
        .LANE(lane)
    ) u_pack (
        .clk_i(clk),
        .rst_ni(rst_n),
        .enc_cfg_i(enc_cfg),
        .genc_tok_valid_i(tok_valid[lane]),
        .pack_tok_ready_o(tok_ready[lane]),
        .genc_tok_type_i(tok_type[lane]),
        .genc_tok_bits_i(tok_bits[lane]),
        .genc_tok_len_i(tok_len[lane]),
        .genc_tok_line_i(tok_line[lane]),
        .ctx_px_valid_i(px_valid[lane]),
        .pack_px_ready_o(px_ready[lane]),
        .ctx_px_count_i(px_count[lane]),
        .ctx_px_data_i(px_data[lane]),
        .pack_half_free_o(half_free[lane]),
        .ctx_half_claim_i(half_claim[lane]),
        .pack_line_done_o(line_done[lane]),
        .pack_line_raw_o(line_raw[lane]),
        .pack_line_bits_o(line_bits[lane]),
        .pack_line_parity_o(line_parity[lane]),
        .pack_store_beats_o(store_beats[lane*8+:8]),
        .pack_tx_tvalid_o(lane_tvalid[lane]),
        .txm_tx_tready_i(lane_tready[lane]),
        .pack_tx_tdata_o(lane_tdata[lane*BEAT_W+:BEAT_W]),
        .pack_tx_tlast_o(lane_tlast[lane]),
        .pack_tx_frame_end_o(lane_frame_end[lane]),
        .evt_raw_o(evt_raw[lane]),
        .pack_busy_o(pack_busy[lane])
    );
  end

  fb_txmux #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS)
  ) u_txmux (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pack_tx_tvalid_i(lane_tvalid),
      .txm_tx_tready_o(lane_tready),
      .pack_tx_tdata_i(lane_tdata),
      .pack_tx_tlast_i(lane_tlast),
      .pack_tx_frame_end_i(lane_frame_end),
      .tx_tdata_o(tx_tdata),
      .tx_tlast_o(tx_tlast),
      .tx_tvalid_o(tx_tvalid),
      .tx_tready_i(tx_tready),
      .evt_enc_line_o(evt_line),
      .evt_enc_frame_o(evt_frame),
      .txm_busy_o(txm_busy)
  );



  // independent packet builder: bit strings, header fields, bit-serial crc
  function automatic void field_put(ref beat_t beat, input int lsb, input int width,
                                    input longint value);
    for (int i = 0; i < width; i++) beat[lsb+i] = (value >> i) & 1;
  endfunction

  function automatic logic [31:0] crc_bytes(input beat_t beats[$]);
    logic [31:0] crc = 32'hFFFFFFFF;
    foreach (beats[b]) begin
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        crc ^= {24'd0, beats[b][byte_index*8+:8]};
        for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (32'hEDB88320 & {32{crc[0]}});
      end
    end
    return ~crc;
  endfunction

  function automatic int default_factor(input int bits);
    int maxval = (1 << bits) - 1;
    return (((maxval < 4095) ? maxval : 4095) + 128) >> 8;
  endfunction

  // expected beats per lane, in the order each lane produces them
  expected_beat_t expected_beats[LANES][$];
  int packets_expected = 0;
  int raw_expected = 0;
  int exact_fit_lines = 0;
  int empty_lines = 0;
  int frames_expected = 0;
  int color_expected = 0;

  // component-lines in coding order: frames cycle through modes 0, 1 and 2, and a color frame codes
  // components 0, 1 and 2 of each line
  int sched_frame[LINES];
  int sched_line[LINES];
  int sched_comp[LINES];
  int sched_mode[LINES];

  initial begin
    automatic int frame = 0;
    automatic int line = 0;
    automatic int comp = 0;
    for (int index = 0; index < LINES; index++) begin
      sched_frame[index] = frame;
      sched_line[index]  = line;
      sched_comp[index]  = comp;
      sched_mode[index]  = frame % 3;
      if (frame % 3 != 0 && comp < 2) begin
        comp++;
      end else begin
        comp = 0;
        line++;
        if (line == HEIGHT) begin
          line = 0;
          frame++;
        end
      end
    end
  end

  task automatic build_packet(input int lane, input int frame, input int line, input int near,
                              input bit band, input bit ctxrst, input int p0,
                              input bit coded_bits[$], input int pixels[$], input int bits,
                              input int width, input int height, input int t1, input int t2,
                              input int t3, input int comp, input int mode);
    bit payload[$];
    beat_t beats[$];
    beat_t header0 = '0;
    beat_t header1 = '0;
    beat_t trailer = '0;
    int sw = width / LANES;
    bit raw = coded_bits.size() > sw * bits;
    int length;
    int payload_beats;
    if (raw) begin
      foreach (pixels[x])
      for (int i = bits - 1; i >= 0; i--) payload.push_back((pixels[x] >> i) & 1);
      raw_expected++;
    end else begin
      payload = coded_bits;
    end
    length = payload.size();
    payload_beats = (length + 127) / 128;
    field_put(header0, 0, 16, 16'hFB5A);
    // a color packet is version 2 with its component and mode, a grayscale one keeps version 1
    field_put(header0, 16, 4, (mode != 0) ? 2 : 1);
    field_put(header0, 20, 4, near);
    field_put(header0, 24, 16, frame);
    field_put(header0, 40, 12, line);
    field_put(header0, 52, 3, lane);
    field_put(header0, 55, 1, raw);
    field_put(header0, 56, 1, band);
    field_put(header0, 57, 1, ctxrst);
    if (mode != 0) begin
      field_put(header0, 58, 2, comp);
      field_put(header0, 60, 2, mode);
      color_expected++;
    end
    field_put(header0, 64, 13, length);
    field_put(header1, 0, 16, width);
    field_put(header1, 16, 16, height);
    field_put(header1, 32, 8, bits);
    field_put(header1, 40, 4, LANES);
    field_put(header1, 48, 16, t1 ? t1 : default_factor(bits) + 2);
    field_put(header1, 64, 16, t2 ? t2 : 4 * default_factor(bits) + 3);
    field_put(header1, 80, 16, t3 ? t3 : 17 * default_factor(bits) + 4);
    field_put(header1, 96, 16, band ? p0 : 0);
    beats.push_back(header0);
    beats.push_back(header1);
    for (int b = 0; b < payload_beats; b++) begin
      beat_t beat = '0;
      for (int i = 0; i < 128; i++) begin
        automatic int position = b * 128 + i;
        if (position < length) beat[(i/8)*8+7-(i%8)] = payload[position];
      end
      beats.push_back(beat);
    end
    field_put(trailer, 0, 32, crc_bytes(beats));
    beats.push_back(trailer);
    foreach (beats[b]) begin
      expected_beat_t e;
      e.data = beats[b];
      e.last = (b == beats.size() - 1);
      expected_beats[lane].push_back(e);
    end
    packets_expected++;
  endtask

  // configuration copies: copy 0 full width at MAX_BITS with default thresholds, copy 1 narrow
  int cfg_bits[2];
  int cfg_width[2];
  int cfg_t[2][3];
  int stall_percent = 30;
  bit burst_phase = 1'b0;

  task automatic set_cfg(input int copy, input int bits, input int width, input int t1,
                         input int t2, input int t3);
    cfg_bits[copy] = bits;
    cfg_width[copy] = width;
    cfg_t[copy][0] = t1;
    cfg_t[copy][1] = t2;
    cfg_t[copy][2] = t3;
    enc_cfg[copy*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W] = WIDTH_W'(width);
    enc_cfg[copy*ENC_CFG_W+EC_HEIGHT_LSB+:HEIGHT_W] = HEIGHT_W'(HEIGHT);
    enc_cfg[copy*ENC_CFG_W+EC_BITS_LSB+:BITS_W] = BITS_W'(bits);
    enc_cfg[copy*ENC_CFG_W+EC_T1_LSB+:THRESH_W] = THRESH_W'(t1);
    enc_cfg[copy*ENC_CFG_W+EC_T2_LSB+:THRESH_W] = THRESH_W'(t2);
    enc_cfg[copy*ENC_CFG_W+EC_T3_LSB+:THRESH_W] = THRESH_W'(t3);
  endtask

  // lane drivers in the manner of the loop unit: a planner per lane fills the token and pixel plans
  typedef struct {
    logic [SYM_TYPE_W-1:0] kind;
    logic [TOKEN_W-1:0] bits;
    int length;
    logic [SYM_PAYLOAD_W-1:0] line;
  } token_plan_t;

  typedef struct {
    int count;
    logic [WORD_W-1:0] word;
  } pixel_plan_t;

  token_plan_t token_plan[LANES][$];
  pixel_plan_t pixel_plan[LANES][$];
  int lanes_finished = 0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_stream
    always @(posedge clk) begin
      if (rst_n === 1'b1) begin
        if (tok_valid[lane] && tok_ready[lane]) tok_valid[lane] <= 1'b0;
        if ((!tok_valid[lane] || tok_ready[lane]) && token_plan[lane].size() != 0 &&
            (burst_phase || !chance(
                20
            ))) begin
          automatic token_plan_t token = token_plan[lane].pop_front();
          tok_type[lane]  <= token.kind;
          tok_bits[lane]  <= token.bits;
          tok_len[lane]   <= TOKEN_LEN_W'(token.length);
          tok_line[lane]  <= token.line;
          tok_valid[lane] <= 1'b1;
        end
        if (px_valid[lane] && px_ready[lane]) px_valid[lane] <= 1'b0;
        if ((!px_valid[lane] || px_ready[lane]) && pixel_plan[lane].size() != 0 &&
            (burst_phase || !chance(
                20
            ))) begin
          automatic pixel_plan_t transfer = pixel_plan[lane].pop_front();
          px_count[lane] <= 4'(transfer.count);
          px_data[lane]  <= transfer.word;
          px_valid[lane] <= 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_drive
    initial begin
      tok_type[lane] = '0;
      tok_bits[lane] = '0;
      tok_len[lane]  = '0;
      tok_line[lane] = '0;
      px_count[lane] = '0;
      px_data[lane]  = '0;
      wait (reset_released);
      for (int index = 0; index < LINES; index++) begin
        automatic int epoch;
        automatic int frame = sched_frame[index];
        automatic int line = sched_line[index];
        automatic int comp = sched_comp[index];
        automatic int mode = sched_mode[index];
        automatic int parity = frame & 1;
        automatic int bits = cfg_bits[parity];
        automatic int sw = cfg_width[parity] / LANES;
        automatic int budget = sw * bits;
        automatic int near = $urandom % 16;
        automatic bit band = (line % 4) == 0;
        automatic bit ctxrst;
        automatic int pixels[$];
        automatic bit coded_bits[$];
        automatic logic [TOKEN_W-1:0] token_values[$];
        automatic int token_lengths[$];
        automatic int shape = $urandom % 10;
        automatic int target;
        automatic logic [SYM_PAYLOAD_W-1:0] descriptor;

        wait (rst_n === 1'b1);
        if (lane_epoch[lane] != reset_epoch) begin
          // after a reset every lane starts again at the same line
          lane_epoch[lane] = reset_epoch;
          index = restart_index;
        end
        epoch = reset_epoch;
        lane_index[lane] = index;
        // a reset with a band, or after a raw component-line of this lane in coding order
        ctxrst = band || lane_previous_raw[lane];

        // coded length: short, empty, exactly the raw size, or over it
        case (shape)
          0: target = 0;
          1: target = budget;
          2, 3: target = budget + 1 + ($urandom % 200);
          default: target = $urandom % budget;
        endcase
        if (target == 0) empty_lines++;
        if (target == budget) exact_fit_lines++;
        while (coded_bits.size() < target) begin
          automatic int length = rand_range(1, 64);
          automatic logic [TOKEN_W-1:0] value = {$urandom, $urandom};
          if (coded_bits.size() + length > target && shape != 2)
            length = target - coded_bits.size();
          if (length < 64) value &= (64'd1 << length) - 1;
          for (int i = length - 1; i >= 0; i--) coded_bits.push_back(value[i]);
          token_values.push_back(value);
          token_lengths.push_back(length);
        end
        for (int x = 0; x < sw; x++) begin
          pixels.push_back((x % 16 < 3) ? ((1 << bits) - 1) : int'($urandom % (1 << bits)));
        end

        descriptor = '0;
        descriptor[SYM_FRAME_LSB+:FRAME_W] = FRAME_W'(frame);
        descriptor[SYM_LINE_LSB+:LINE_W] = LINE_W'(line);
        descriptor[SYM_NEAR_LSB+:NEAR_W] = NEAR_W'(near);
        descriptor[SYM_BAND_BIT] = band;
        descriptor[SYM_CTXRST_BIT] = ctxrst;
        descriptor[SYM_P0_LSB+:16] = 16'(pixels[0]);
        descriptor[SYM_LAST_BIT] = (line == HEIGHT - 1) && (mode == 0 || comp == 2);
        descriptor[SYM_COMP_LSB+:COMP_W] = COMP_W'(comp);
        descriptor[SYM_MODE_LSB+:MODE_W] = MODE_W'(mode);
        build_packet(lane, frame, line, near, band, ctxrst, pixels[0], coded_bits, pixels, bits,
                     cfg_width[parity], HEIGHT, cfg_t[parity][0], cfg_t[parity][1],
                     cfg_t[parity][2], comp, mode);

        // claim a half, then send the line
        @(posedge clk);
        while (!half_free[lane] && epoch == reset_epoch) @(posedge clk);
        if (epoch != reset_epoch) begin
          index--;
          continue;
        end
        half_claim[lane] <= 1'b1;
        @(posedge clk);
        half_claim[lane] <= 1'b0;
        begin
          automatic token_plan_t token;
          automatic int x = 0;
          token.kind   = SYM_LINE;
          token.bits   = '0;
          token.length = 0;
          token.line   = descriptor;
          token_plan[lane].push_back(token);
          foreach (token_values[t]) begin
            token.kind = (t % 3 == 0) ? SYM_REGULAR : ((t % 3 == 1) ? SYM_RUN_ONES : SYM_INTERRUPT);
            token.bits = token_values[t];
            token.length = token_lengths[t];
            token.line = {$urandom, $urandom};
            token_plan[lane].push_back(token);
          end
          token.kind   = SYM_EOL;
          token.bits   = '0;
          token.length = 0;
          token.line   = '0;
          token_plan[lane].push_back(token);
          while (x < sw) begin
            automatic pixel_plan_t transfer;
            automatic int count = burst_phase ? 8 : rand_range(1, 8);
            if (x + count > sw) count = sw - x;
            transfer.count = count;
            transfer.word  = '0;
            for (int i = 0; i < count; i++) begin
              transfer.word[i*MAX_BITS+:MAX_BITS] = MAX_BITS'(pixels[x+i]);
            end
            if (count < 8) transfer.word[count*MAX_BITS+:MAX_BITS] = '1;
            pixel_plan[lane].push_back(transfer);
            x += count;
          end
        end
        while (!line_done[lane] && epoch == reset_epoch) @(posedge clk);
        if (epoch != reset_epoch) begin
          index--;
          continue;
        end
        if (line_bits[lane] !== ((coded_bits.size() > budget) ? budget : coded_bits.size())) begin
          fail("pack", $sformatf("lane %0d line %0d length %0d", lane, index, line_bits[lane]));
        end
        lane_previous_raw[lane] = (coded_bits.size() > budget);
        if (line_raw[lane] !== (coded_bits.size() > budget)) begin
          fail("pack", $sformatf("lane %0d line %0d raw flag %0d", lane, index, line_raw[lane]));
        end
      end
      lanes_finished++;
    end
  end

  // transmit sink: order lane 0 .. LANES-1 per line, every beat against the expected packet
  int sink_lane = 0;
  int packets_seen = 0;
  int beats_seen = 0;
  int frame_events = 0;
  int line_events = 0;
  int crc_checked = 0;
  beat_t received[$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      received.delete();
      sink_lane = 0;
    end else begin
      tx_tready <= !chance(stall_percent);
      if (evt_frame) frame_events++;
      if (evt_line) line_events++;
      if (tx_tvalid && tx_tready) begin
        expected_beat_t e;
        beats_seen++;
        received.push_back(tx_tdata);
        if (expected_beats[sink_lane].size() == 0) begin
          fail("sink", $sformatf("beat from lane %0d with no packet expected", sink_lane));
        end else begin
          e = expected_beats[sink_lane].pop_front();
          if (tx_tdata !== e.data || tx_tlast !== e.last) begin
            fail("sink", $sformatf(
                 "packet %0d lane %0d beat %0d: got %h last %0d expected %h last %0d",
                 packets_seen,
                 sink_lane,
                 received.size() - 1,
                 tx_tdata,
                 tx_tlast,
                 e.data,
                 e.last
                 ));
          end
        end
        if (tx_tlast) begin
          beat_t covered[$];
          // trailer against a crc of what was received
          covered = received[0:received.size()-2];
          crc_checked++;
          if (received[received.size()-1] !== {96'd0, crc_bytes(covered)}) begin
            fail("sink", $sformatf("packet %0d crc does not match its bytes", packets_seen));
          end
          // the frame ends with its last line, in a color frame with component 2 of it
          if (sink_lane == LANES - 1 && received[0][51:40] == HEIGHT - 1 &&
              (received[0][19:16] == 4'd1 || received[0][59:58] == 2'd2))
            frames_expected++;
          received.delete();
          packets_sent_count[sink_lane]++;
          packets_seen++;
          sink_lane = (sink_lane + 1) % LANES;
        end
      end
    end
  end

  // complete packets each lane holds, the one on the port included
  int lines_done_count  [LANES];
  int packets_sent_count[LANES];

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (line_done[lane] && rst_n === 1'b1) lines_done_count[lane]++;
    end
  end

  // reset in mid-traffic: every lane drops its line, every packet not fully sent is lost
  int reset_epoch = 0;
  int restart_index = 0;
  int lane_index[LANES];
  int lane_epoch[LANES];
  bit lane_previous_raw[LANES];
  int packets_dropped = 0;
  bit last_handshake = 1'b0;

  always @(posedge clk) last_handshake <= tx_tvalid && tx_tready && tx_tlast;

  task automatic reset_in_traffic();
    @(posedge clk);
    while (last_handshake || (tx_tvalid && tx_tready && tx_tlast)) @(posedge clk);
    #1;
    rst_n = 1'b0;
    restart_index = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_index[lane] + 1 > restart_index) restart_index = lane_index[lane] + 1;
    end
    reset_epoch++;
    repeat (4) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      foreach (expected_beats[lane][b]) begin
        if (expected_beats[lane][b].last) packets_dropped++;
      end
      expected_beats[lane].delete();
      token_plan[lane].delete();
      pixel_plan[lane].delete();
      lines_done_count[lane]   = 0;
      packets_sent_count[lane] = 0;
    end
    tok_valid  = '0;
    px_valid   = '0;
    half_claim = '0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  function automatic bit lanes_holding_two();
    for (int lane = 0; lane < LANES; lane++) begin
      if (lines_done_count[lane] - packets_sent_count[lane] < 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a stuck run fails
  initial begin
    #(64'd2000 * LINES * 700);
    fail("tb", $sformatf("time-out with %0d of %0d packets", packets_seen, LINES * LANES));
    report_result("");
    $finish;
  end

  // gaps between packets while every lane holds two packets and the sink never stalls
  int burst_gaps = 0;
  bit burst_armed = 1'b0;
  int burst_beats = 0;

  initial begin
    int frames_total;
    rst_n = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      lines_done_count[lane] = 0;
      packets_sent_count[lane] = 0;
      lane_index[lane] = 0;
      lane_epoch[lane] = 0;
    end
    test_name = $sformatf("fb_pack LANES=%0d MAX_BITS=%0d", LANES, MAX_BITS);
    set_cfg(0, MAX_BITS, 480 * LANES, 0, 0, 0);
    set_cfg(1, (MAX_BITS > 11) ? MAX_BITS - 3 : 8, 64 * LANES, 5, 40, 300);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_released <= 1'b1;

    // random traffic with backpressure, a reset in the middle of it
    wait (packets_seen >= LINES * LANES / 3);
    repeat ($urandom % 50) @(posedge clk);
    reset_in_traffic();
    wait (packets_seen >= (LINES - 6) * LANES - packets_dropped);

    // stall until every lane holds two packets, then drain at full rate
    stall_percent = 100;
    burst_phase   = 1'b1;
    fork
      begin
        while (!lanes_holding_two()) @(posedge clk);
        burst_armed = 1'b1;
      end
      repeat (20000) @(posedge clk);
    join_any
    disable fork;
    stall_percent = 0;
    fork
      begin
        automatic int start_packets = packets_seen;
        @(posedge clk);
        while (!tx_tvalid) @(posedge clk);
        // sampled after the edge, so the packet count and valid agree
        while (1) begin
          @(posedge clk);
          #1;
          if (packets_seen >= start_packets + 2 * LANES) break;
          if (!tx_tvalid) burst_gaps++;
          else burst_beats++;
        end
      end
      repeat (20000) @(posedge clk);
    join_any
    disable fork;

    fork
      wait (lanes_finished == LANES && packets_seen == packets_expected - packets_dropped);
      repeat (200000) @(posedge clk);
    join_any
    disable fork;
    repeat (20) @(posedge clk);

    frames_total = frames_expected;
    if (packets_seen != packets_expected - packets_dropped || packets_seen < LINES * LANES / 2) begin
      fail("tb", $sformatf(
           "%0d packets, %0d built, %0d dropped in the reset",
           packets_seen,
           packets_expected,
           packets_dropped
           ));
    end
    if (line_events != packets_seen)
      fail("tb", $sformatf("%0d line events for %0d packets", line_events, packets_seen));
    if (frame_events != frames_total)
      fail("tb", $sformatf("%0d frame events, expected %0d", frame_events, frames_total));
    if (!burst_armed) fail("tb", "the lanes never held two packets each");
    if (burst_gaps != 0) fail("tb", $sformatf("%0d idle cycles between ready packets", burst_gaps));
    for (int lane = 0; lane < LANES; lane++) begin
      if (expected_beats[lane].size() != 0)
        fail("tb", $sformatf("lane %0d: %0d beats never sent", lane, expected_beats[lane].size()));
    end
    if (|pack_busy || txm_busy) fail("tb", "busy after the last packet");
    if (raw_expected == 0 || exact_fit_lines == 0 || empty_lines == 0 || color_expected == 0)
      fail("tb", "a line shape was not exercised");
    if (frames_total < 2) fail("tb", $sformatf("only %0d frames ended", frames_total));
    report_result($sformatf(
                  "%0d dropped in reset, %0d packets (%0d color), %0d frames, %0d beats, %0d raw, %0d exact fit, %0d empty, %0d crc, burst %0d beats %0d gaps",
                  packets_dropped,
                  packets_seen,
                  color_expected,
                  frames_total,
                  beats_seen,
                  raw_expected,
                  exact_fit_lines,
                  empty_lines,
                  crc_checked,
                  burst_beats,
                  burst_gaps
                  ));
    $finish;
  end

endmodule
