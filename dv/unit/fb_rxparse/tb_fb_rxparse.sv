module tb_fb_rxparse #(
    parameter int LANES = 8,
    parameter int MAX_BITS = 16,
    parameter int COLOR = 1,
    parameter int PACKETS = 600
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_pkt.vh"

  logic clk;
  logic rst_n;
  logic dec_en;

  logic [127:0] tdata;
  logic tlast;
  logic tvalid;
  logic tready;

  logic [LANES-1:0] pkt_valid;
  logic [LANES*PKT_DESC_W-1:0] pkt_desc;
  logic [LANES-1:0] pkt_release;
  logic [LANES-1:0] rd_en;
  logic [LANES*6-1:0] rd_addr;
  logic [LANES*128-1:0] rd_data;

  logic frame_start;
  logic [1:0] frame_tag;
  logic [3:0] tag_hold;
  logic [LANES-1:0] stop;
  logic crc_err;
  logic hdr_err;
  logic near_valid;
  logic [3:0] near;
  logic busy;

  fb_rxparse #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .COLOR(COLOR)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .dec_en_i(dec_en),
      .rx_tdata_i(tdata),
      .rx_tlast_i(tlast),
      .rx_tvalid_i(tvalid),
      .rx_tready_o(tready),
      .rxp_pkt_valid_o(pkt_valid),
      .rxp_pkt_desc_o(pkt_desc),
      .dln_pkt_release_i(pkt_release),
      .dln_rd_en_i(rd_en),
      .dln_rd_addr_i(rd_addr),
      .rxp_rd_data_o(rd_data),
      .dec_frame_start_o(frame_start),
      .dec_frame_tag_o(frame_tag),
      .dln_tag_hold_i(tag_hold),
      .dln_stop_i(stop),
      .evt_crc_err_o(crc_err),
      .evt_hdr_err_o(hdr_err),
      .rx_near_valid_o(near_valid),
      .rx_near_o(near),
      .rxp_busy_o(busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // packets as the specification defines them
  typedef logic [127:0] beat_t;
  typedef struct {
    beat_t beats[$];
    int last_at;
    logic [PKT_DESC_W-1:0] desc;
    int stripe;
    int outcome;
    bit refused;
    logic [3:0] near;
  } packet_t;

  localparam int COMMIT = 0;
  localparam int CRC_ERROR = 1;
  localparam int HEADER_ERROR = 2;
  localparam int DROPPED = 3;

  function automatic logic [31:0] crc_update(input logic [31:0] value, input beat_t data);
    for (int byte_index = 0; byte_index < 16; byte_index++) begin
      for (int b = 0; b < 8; b++) begin
        if (value[0] ^ data[8*byte_index+b]) value = (value >> 1) ^ 32'hEDB88320;
        else value = value >> 1;
      end
    end
    return value;
  endfunction

  // the faults a packet can carry
  typedef enum int {
    F_NONE,
    F_PAYLOAD_BIT,
    F_CRC_BIT,
    F_SYNC,
    F_VERSION,
    F_STRIPE,
    F_LANES,
    F_BITS_LOW,
    F_BITS_HIGH,
    F_WIDTH_ALIGN,
    F_WIDTH_WIDE,
    F_WIDTH_ZERO,
    F_LINE,
    F_LENGTH,
    F_RAW_LENGTH,
    F_EARLY_LAST,
    F_LATE_LAST,
    F_HEADER_LAST,
    F_FIRST_LAST,
    F_BAD_AND_CRC,
    F_COMP,
    F_MODE,
    F_COUNT
  } fault_t;

  int frame_number = 0;
  int line_number[LANES];
  int geometry_stripe = 0;
  int geometry_bits = 0;
  int geometry_height = 0;
  int geometry_mode = 0;
  int color_refused = 0;
  int color_commits = 0;

  function automatic packet_t make_packet(input fault_t fault, input bit enabled);
    packet_t p;
    int sw;
    int w;
    int h;
    int b;
    int length;
    int payload_beats;
    int stripe;
    int line;
    bit raw;
    beat_t h0;
    beat_t h1;
    beat_t beat;
    logic [31:0] crc;
    logic [3:0] near_value;
    int comp;
    int mode;

    // the geometry holds for a while, and now and then changes under the same frame number
    if (geometry_bits == 0 || $urandom_range(63, 0) == 0) begin
      geometry_stripe = 8 * $urandom_range(60, 1);
      if ($urandom_range(3, 0) == 0) geometry_stripe = 8 * $urandom_range(4, 1);
      geometry_bits   = $urandom_range(MAX_BITS, 8);
      geometry_height = $urandom_range(4095, 8);
      // a grayscale build sees fewer color packets, so that its other checks keep their share
      geometry_mode   = ($urandom_range(COLOR ? 1 : 3, 0) != 0) ? 0 : $urandom_range(2, 1);
    end
    // the mode alone changes now and then
    if ($urandom_range(63, 0) == 0) geometry_mode = (geometry_mode + $urandom_range(2, 1)) % 3;
    if (COLOR == 0 && geometry_mode != 0 && $urandom_range(15, 0) == 0) geometry_mode = 0;
    mode = geometry_mode;
    sw = geometry_stripe;
    w = sw * LANES;
    b = geometry_bits;
    h = geometry_height;
    stripe = $urandom_range(LANES - 1, 0);
    // now and then a lane repeats its last line, or in color its last component-line, as a
    // restarted encoder can; in color the count runs over component-lines in coding order
    if ($urandom_range(31, 0) == 0 && line_number[stripe] > 0) line_number[stripe] -= 1;
    if (mode != 0) begin
      line = (line_number[stripe] / 3) % h;
      comp = line_number[stripe] % 3;
    end else begin
      line = line_number[stripe] % h;
      comp = 0;
    end
    line_number[stripe] += 1;
    raw = ($urandom_range(3, 0) == 0);
    length = raw ? sw * b : $urandom_range(sw * b, 0);
    if ($urandom_range(7, 0) == 0 && !raw) length = 0;
    near_value = raw ? 4'd0 : 4'($urandom);
    if ($urandom_range(63, 0) == 0) frame_number++;

    h0 = '0;
    h0[15:0] = 16'hFB5A;
    h0[19:16] = 4'd1;
    h0[23:20] = near_value;
    h0[39:24] = 16'(frame_number);
    h0[51:40] = 12'(line);
    h0[54:52] = 3'(stripe);
    h0[55] = raw;
    h0[56] = $urandom;
    h0[57] = $urandom;
    if (mode != 0) begin
      h0[19:16] = 4'd2;
      h0[59:58] = 2'(comp);
      h0[61:60] = 2'(mode);
    end else if ($urandom_range(3, 0) == 0) begin
      // reserved in a grayscale packet and ignored
      h0[61:58] = 4'($urandom);
    end
    h1 = '0;
    h1[12:0] = 13'(w);
    h1[27:16] = 12'(h);
    h1[36:32] = 5'(b);
    h1[43:40] = 4'(LANES);
    h1[63:48] = $urandom;
    h1[79:64] = $urandom;
    h1[95:80] = $urandom;
    h1[111:96] = $urandom;

    p.outcome = COMMIT;
    case (fault)
      F_SYNC: begin
        int bit_index = $urandom_range(15, 0);
        h0[bit_index] = !h0[bit_index];
        p.outcome = HEADER_ERROR;
      end
      F_VERSION: begin
        h0[19:16] = 4'($urandom_range(15, 3));
        p.outcome = HEADER_ERROR;
      end
      F_COMP: begin
        h0[19:16] = 4'd2;
        h0[59:58] = 2'd3;
        h0[61:60] = 2'($urandom_range(2, 1));
        p.outcome = HEADER_ERROR;
      end
      F_MODE: begin
        h0[19:16] = 4'd2;
        h0[59:58] = 2'($urandom_range(2, 0));
        h0[61:60] = $urandom_range(1, 0) ? 2'd3 : 2'd0;
        p.outcome = HEADER_ERROR;
      end
      F_STRIPE: begin
        if (LANES < 8) begin
          h0[54:52] = 3'($urandom_range(7, LANES));
          p.outcome = HEADER_ERROR;
        end
      end
      F_LANES: begin
        h1[43:40] = 4'(LANES ^ (1 << $urandom_range(3, 0)));
        p.outcome = HEADER_ERROR;
      end
      F_BITS_LOW: begin
        h1[36:32] = 5'($urandom_range(7, 0));
        p.outcome = HEADER_ERROR;
      end
      F_BITS_HIGH: begin
        if (MAX_BITS < 31) begin
          h1[36:32] = 5'($urandom_range(31, MAX_BITS + 1));
          p.outcome = HEADER_ERROR;
        end
      end
      F_WIDTH_ALIGN: begin
        h1[12:0]  = 13'(w + $urandom_range(8 * LANES - 1, 1));
        p.outcome = HEADER_ERROR;
      end
      F_WIDTH_WIDE: begin
        if (488 * LANES < 8192) begin
          h1[12:0]  = 13'(8 * LANES * $urandom_range(8191 / (8 * LANES), 61));
          p.outcome = HEADER_ERROR;
        end
      end
      F_WIDTH_ZERO: begin
        h1[12:0]  = 13'd0;
        p.outcome = HEADER_ERROR;
      end
      F_LINE: begin
        h0[51:40] = ($urandom_range(1, 0) == 1) ? 12'(h) : 12'($urandom_range(4095, h));
        p.outcome = (h0[51:40] >= h) ? HEADER_ERROR : COMMIT;
      end
      F_LENGTH: begin
        if (sw * b + 1 < 8192) begin
          length = $urandom_range(8191 < sw * b + 200 ? 8191 : sw * b + 200, sw * b + 1);
          p.outcome = HEADER_ERROR;
        end
      end
      F_RAW_LENGTH: begin
        if (sw * b > 1) begin
          h0[55] = 1'b1;
          length = $urandom_range(sw * b - 1, 0);
          p.outcome = HEADER_ERROR;
        end
      end
      default: ;
    endcase
    h0[76:64] = 13'(length);

    p.beats   = {};
    p.beats.push_back(h0);
    p.beats.push_back(h1);
    payload_beats = (length + 127) / 128;
    for (int i = 0; i < payload_beats; i++) begin
      beat = {$urandom, $urandom, $urandom, $urandom};
      if (i == payload_beats - 1 && length % 128 != 0) begin
        // zero padding after the last payload bit, which is bit 7 of byte 0 first
        for (int bit_index = length % 128; bit_index < 128; bit_index++) begin
          beat[8*(bit_index/8)+7-(bit_index%8)] = 1'b0;
        end
      end
      p.beats.push_back(beat);
    end
    crc = 32'hFFFFFFFF;
    foreach (p.beats[i]) crc = crc_update(crc, p.beats[i]);
    p.beats.push_back({96'd0, ~crc});
    p.last_at = p.beats.size() - 1;

    case (fault)
      F_PAYLOAD_BIT: begin
        int at = $urandom_range(p.beats.size() - 2, 0);
        int bit_index = $urandom_range(127, 0);
        beat = p.beats[at];
        beat[bit_index] = !beat[bit_index];
        p.beats[at] = beat;
        if (p.outcome == COMMIT) p.outcome = CRC_ERROR;
        if (at == 0 || at == 1) p.outcome = -1;
      end
      F_CRC_BIT: begin
        int bit_index = $urandom_range(31, 0);
        beat = p.beats[p.last_at];
        beat[bit_index] = !beat[bit_index];
        p.beats[p.last_at] = beat;
        if (p.outcome == COMMIT) p.outcome = CRC_ERROR;
      end
      F_EARLY_LAST: begin
        if (p.last_at > 2) begin
          p.last_at = $urandom_range(p.last_at - 1, 2);
          p.outcome = HEADER_ERROR;
        end
      end
      F_LATE_LAST: begin
        int extra = $urandom_range(3, 1);
        repeat (extra) p.beats.push_back({$urandom, $urandom, $urandom, $urandom});
        p.last_at = p.beats.size() - 1;
        p.outcome = HEADER_ERROR;
      end
      F_HEADER_LAST: begin
        p.last_at = 1;
        p.outcome = HEADER_ERROR;
      end
      F_FIRST_LAST: begin
        p.last_at = 0;
        p.outcome = HEADER_ERROR;
      end
      F_BAD_AND_CRC: begin
        h0 = p.beats[0];
        h0[19:16] = 4'd3;
        p.beats[0] = h0;
        p.outcome = HEADER_ERROR;
      end
      default: ;
    endcase
    while (p.beats.size() > p.last_at + 1) void'(p.beats.pop_back());

    // a color packet is a bad header in a grayscale build
    p.refused = 1'b0;
    if (p.beats[0][19:16] == 4'd2 && COLOR == 0 && p.outcome != -1) begin
      p.refused = (p.outcome != HEADER_ERROR);
      p.outcome = HEADER_ERROR;
    end

    p.stripe = p.beats[0][54:52];
    p.near = p.beats[0][23:20];
    p.desc = '0;
    p.desc[PD_FRAME_LSB+:16] = p.beats[0][39:24];
    p.desc[PD_LINE_LSB+:12] = p.beats[0][51:40];
    p.desc[PD_NEAR_LSB+:4] = p.beats[0][23:20];
    p.desc[PD_RAW_BIT] = p.beats[0][55];
    p.desc[PD_BAND_BIT] = p.beats[0][56];
    p.desc[PD_CTXRST_BIT] = p.beats[0][57];
    p.desc[PD_LEN_LSB+:13] = p.beats[0][76:64];
    p.desc[PD_WIDTH_LSB+:13] = h1[12:0];
    p.desc[PD_HEIGHT_LSB+:12] = h1[27:16];
    p.desc[PD_BITS_LSB+:5] = h1[36:32];
    p.desc[PD_T1_LSB+:16] = h1[63:48];
    p.desc[PD_T2_LSB+:16] = h1[79:64];
    p.desc[PD_T3_LSB+:16] = h1[95:80];
    p.desc[PD_P0_LSB+:16] = h1[111:96];
    if (p.beats[0][19:16] == 4'd2) begin
      p.desc[PD_COMP_LSB+:2] = p.beats[0][59:58];
      p.desc[PD_MODE_LSB+:2] = p.beats[0][61:60];
    end
    if (!enabled) p.outcome = DROPPED;
    return p;
  endfunction

  // expected results
  packet_t expected_lane[LANES][$];
  int expected_crc_errors = 0;
  int expected_header_errors = 0;
  int seen_crc_errors = 0;
  int seen_header_errors = 0;
  int commits = 0;
  int expected_starts[$];
  int seen_starts = 0;
  // decoder frame tags: the first frame start after reset takes tag 1, every later one the next
  int tag = 0;
  int near_pulses = 0;
  logic [3:0] expected_near[$];

  // the decoder frame start rule: a new frame number, geometry or mode, a component-line at or before its
  // lane's last one in coding order (a grayscale packet is component 0 of mode 0), or a lane that has no frame,
  // as after reset or after it has acted on a stop
  bit no_frame[LANES] = '{default: 1};
  bit stopped[LANES] = '{default: 0};
  int stop_starts = 0;
  int last_frame;
  logic [38:0] last_geometry;
  bit line_seen[LANES];
  int last_line[LANES];
  int last_comp[LANES];

  task automatic expect_commit(input packet_t p);
    bit new_frame;
    int frame;
    int line;
    int comp;
    logic [1:0] mode;
    logic [38:0] geometry;
    frame = p.beats[0][39:24];
    line  = p.beats[0][51:40];
    comp  = 0;
    mode  = 2'd0;
    if (p.beats[0][19:16] == 4'd2) begin
      comp = p.beats[0][59:58];
      mode = p.beats[0][61:60];
      color_commits++;
    end
    geometry = {mode, p.beats[1][36:32], p.beats[1][27:16], 7'd0, p.beats[1][12:0]};
    new_frame = frame != last_frame || geometry != last_geometry ||
        (line_seen[p.stripe] && (line < last_line[p.stripe] ||
        (line == last_line[p.stripe] && comp <= last_comp[p.stripe])));
    if (stopped[p.stripe] && !new_frame) stop_starts++;
    new_frame = new_frame || no_frame[p.stripe];
    if (new_frame) begin
      for (int l = 0; l < LANES; l++) begin
        line_seen[l] = 0;
        no_frame[l]  = 0;
        stopped[l]   = 0;
      end
      tag = (tag + 1) % 4;
      expected_starts.push_back(tag);
    end
    p.desc[PD_TAG_LSB+:2] = 2'(tag);
    last_frame = frame;
    last_geometry = geometry;
    line_seen[p.stripe] = 1;
    last_line[p.stripe] = line;
    last_comp[p.stripe] = comp;
    expected_lane[p.stripe].push_back(p);
    expected_near.push_back(p.near);
    commits++;
  endtask

  // stream source
  task automatic send(input packet_t p, input int gap_percent, input bit first_now = 0);
    for (int i = 0; i < p.beats.size(); i++) begin
      if (!(first_now && i == 0)) begin
        while ($urandom_range(
            99, 0
        ) < gap_percent) begin
          @(negedge clk);
          tvalid = 1'b0;
          tdata  = {$urandom, $urandom, $urandom, $urandom};
          tlast  = $urandom;
        end
        @(negedge clk);
      end
      tvalid = 1'b1;
      tdata  = p.beats[i];
      tlast  = (i == p.beats.size() - 1);
      do @(posedge clk); while (!tready);
    end
    @(negedge clk);
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

  // lane consumers: read every payload beat in a random order, then release after a while
  int slow_lanes = 0;
  int resets = 0;

  // each consumer drives signals of its own, so no two processes write one vector
  for (genvar lane = 0; lane < LANES; lane++) begin : g_consumer
    logic release_one;
    logic read_one;
    logic [5:0] address_one;

    assign pkt_release[lane] = release_one;
    assign rd_en[lane] = read_one;
    assign rd_addr[lane*6+:6] = address_one;

    initial begin
      release_one = 1'b0;
      read_one = 1'b0;
      address_one = '0;
      forever begin
        @(negedge clk);
        if (rst_n && pkt_valid[lane]) begin
          packet_t p;
          int beats;
          int epoch;
          int order[$];
          if (expected_lane[lane].size() == 0) begin
            fail($sformatf("lane %0d: packet committed that was not expected", lane));
            release_one = 1'b1;
            @(negedge clk);
            release_one = 1'b0;
            continue;
          end
          p = expected_lane[lane].pop_front();
          epoch = resets;
          if (pkt_desc[lane*PKT_DESC_W+:PKT_DESC_W] !== p.desc) begin
            fail($sformatf(
                 "lane %0d: descriptor %h, expected %h",
                 lane,
                 pkt_desc[lane*PKT_DESC_W+:PKT_DESC_W],
                 p.desc
                 ));
          end
          beats = p.beats.size() - 3;
          order.delete();
          for (int i = 0; i < beats; i++) order.push_back(i);
          order.shuffle();
          foreach (order[k]) begin
            read_one = 1'b1;
            address_one = 6'(order[k]);
            @(negedge clk);
            read_one = 1'b0;
            address_one = $urandom;
            if (resets != epoch) break;
            if (rd_data[lane*128+:128] !== p.beats[2+order[k]]) begin
              fail($sformatf(
                   "lane %0d: payload beat %0d reads %h, expected %h",
                   lane,
                   order[k],
                   rd_data[lane*128+:128],
                   p.beats[2+order[k]]
                   ));
            end
            if ($urandom_range(3, 0) == 0) @(negedge clk);
          end
          repeat ($urandom_range(slow_lanes ? 120 : 4, 0)) @(negedge clk);
          if (resets != epoch) continue;
          release_one = 1'b1;
          @(negedge clk);
          release_one = 1'b0;
        end
      end
    end
  end

  // the lanes' tag holds: each tag is held now and then for a while, and a frame start that retakes a
  // held tag must wait at its last beat until two cycles after the hold has ended
  bit hold_tags = 0;
  int hold_left[4];
  logic [3:0] hold_history[2];
  int reuse_stall_cycles = 0;
  int beat_index = 0;

  // monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (crc_err) seen_crc_errors++;
      if (hdr_err) seen_header_errors++;
      if (frame_start) begin
        if (seen_starts >= expected_starts.size()) fail("frame start not expected");
        else if (frame_tag !== 2'(expected_starts[seen_starts])) fail("frame start tag");
        else if (hold_history[1][frame_tag]) fail("frame start took a tag held two cycles before");
        seen_starts++;
      end
      if (near_valid) begin
        if (near_pulses >= expected_near.size()) fail("NEAR pulse not expected");
        else if (near !== expected_near[near_pulses]) fail("NEAR of a committed packet");
        near_pulses++;
      end
    end
  end

  int stall_cycles = 0;
  always @(posedge clk) if (rst_n && tvalid && !tready) stall_cycles++;

  initial begin
    tag_hold = '0;
    foreach (hold_left[t]) hold_left[t] = 0;
    forever begin
      @(negedge clk);
      for (int t = 0; t < 4; t++) begin
        if (hold_left[t] > 0) hold_left[t]--;
        else if (hold_tags && $urandom_range(49, 0) == 0) hold_left[t] = $urandom_range(300, 1);
        tag_hold[t] = hold_left[t] > 0;
      end
    end
  end

  always @(posedge clk) begin
    hold_history[1] <= hold_history[0];
    hold_history[0] <= tag_hold;
    if (rst_n && tvalid) begin
      if (!tready && beat_index >= 2) reuse_stall_cycles++;
      if (tready) beat_index <= tlast ? 0 : beat_index + 1;
    end
    if (!rst_n) beat_index <= 0;
  end

  task automatic run_packets(input int count, input int gap_percent);
    for (int n = 0; n < count; n++) begin
      packet_t p;
      fault_t  fault;
      fault = F_NONE;
      if ($urandom_range(2, 0) == 0) begin
        if ($urandom_range(3, 0) == 0) fault = $urandom_range(1, 0) ? F_PAYLOAD_BIT : F_CRC_BIT;
        else fault = fault_t'($urandom_range(F_COUNT - 1, 1));
      end
      p = make_packet(fault, dec_en);
      case (p.outcome)
        COMMIT: expect_commit(p);
        CRC_ERROR: expected_crc_errors++;
        HEADER_ERROR: begin
          expected_header_errors++;
          if (p.refused) color_refused++;
        end
        DROPPED: ;
        default: begin
          // a flipped header bit: the outcome depends on which field it hit, so it is not counted
          continue;
        end
      endcase
      send(p, gap_percent);
    end
  endtask

  task automatic drain();
    int wait_cycles = 0;
    while (wait_cycles < 20000) begin
      bit empty = 1;
      for (int l = 0; l < LANES; l++) if (expected_lane[l].size() != 0 || pkt_valid[l]) empty = 0;
      if (empty) break;
      @(negedge clk);
      wait_cycles++;
    end
    repeat (4) @(negedge clk);
  endtask

  // reset in the middle of a packet, with packets waiting in the lanes, then a beat in the first cycle
  task automatic reset_in_traffic();
    packet_t p;
    do p = make_packet(F_NONE, 1'b1); while (p.beats.size() < 7);
    fork
      send(p, 0);
      repeat (4) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n  = 1'b0;
    tvalid = 1'b0;
    resets++;
    for (int l = 0; l < LANES; l++) expected_lane[l].delete();
    for (int l = 0; l < LANES; l++) begin
      no_frame[l] = 1;
      stopped[l]  = 0;
    end
    tag = 0;
    @(negedge clk);
    if (tready !== 1'b0 || pkt_valid !== '0 || busy !== 1'b0) fail("receive side idle in reset");
    @(negedge clk);
    do p = make_packet(F_NONE, 1'b1); while (p.outcome != COMMIT);
    expect_commit(p);
    rst_n = 1'b1;
    send(p, 0, 1'b1);
  endtask

  task automatic toggle_enable(input bit value);
    @(negedge clk);
    dec_en = value;
    @(negedge clk);
  endtask

  // the lanes in the mask act on a stop, which they do only while the receive side is quiet
  task automatic stop_lanes(input logic [LANES-1:0] mask);
    while (busy) @(negedge clk);
    stop = mask;
    @(negedge clk);
    stop = '0;
    for (int l = 0; l < LANES; l++) begin
      if (mask[l]) begin
        no_frame[l] = 1;
        stopped[l]  = 1;
      end
    end
  endtask

  initial begin
    for (int l = 0; l < LANES; l++) line_number[l] = $urandom_range(100, 0);
    // a falling edge, so asynchronous resets act before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    dec_en = 1'b0;
    stop = '0;
    tvalid = 1'b0;
    tlast  = 1'b0;
    tdata  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (tready !== 1'b0) fail("tready low until the first edge after reset");
    @(negedge clk);
    if (tready !== 1'b1) fail("tready high after reset");

    // disabled: taken and dropped, not counted
    run_packets(20, 20);
    toggle_enable(1'b1);
    run_packets(PACKETS / 3, 30);
    // slow lanes fill both halves, so the stream must wait
    slow_lanes = 1;
    run_packets(PACKETS / 3, 0);
    slow_lanes = 0;
    drain();
    slow_lanes = 1;
    for (int r = 0; r < 5; r++) begin
      run_packets(3 * LANES, 0);
      reset_in_traffic();
    end
    slow_lanes = 0;
    drain();
    toggle_enable(1'b0);
    run_packets(20, 0);
    toggle_enable(1'b1);
    run_packets(PACKETS / 3, 10);
    drain();
    // stops that no lane, one lane, some lanes or every lane acted on
    for (int r = 0; r < 8; r++) begin
      logic [LANES-1:0] mask;
      case (r % 4)
        0: mask = '0;
        1: mask = LANES'(1) << $urandom_range(LANES - 1, 0);
        2: mask = LANES'($urandom);
        default: mask = '1;
      endcase
      toggle_enable(1'b0);
      run_packets(4, 0);
      stop_lanes(mask);
      toggle_enable(1'b1);
      run_packets(2 * LANES, 10);
      drain();
    end
    // tags held by the lanes make frame starts wait
    hold_tags = 1;
    run_packets(PACKETS / 3, 0);
    hold_tags = 0;
    drain();

    if (seen_crc_errors != expected_crc_errors)
      fail($sformatf("%0d CRC errors, expected %0d", seen_crc_errors, expected_crc_errors));
    if (seen_header_errors != expected_header_errors)
      fail($sformatf("%0d header errors, expected %0d", seen_header_errors, expected_header_errors
           ));
    if (seen_starts != expected_starts.size())
      fail($sformatf("%0d frame starts, expected %0d", seen_starts, expected_starts.size()));
    if (near_pulses != commits) fail("one NEAR pulse per commit");
    for (int l = 0; l < LANES; l++) begin
      if (expected_lane[l].size() != 0)
        fail($sformatf("lane %0d: %0d packets never committed", l, expected_lane[l].size()));
    end
    if (commits < PACKETS / 4 || expected_crc_errors < 20 || expected_header_errors < 30 || stall_cycles == 0 ||
        reuse_stall_cycles == 0)
      fail($sformatf(
           "too little coverage: %0d commits, %0d CRC, %0d header errors, %0d stall cycles, %0d reuse stall cycles",
           commits,
           expected_crc_errors,
           expected_header_errors,
           stall_cycles,
           reuse_stall_cycles
           ));
    if (stop_starts == 0) fail("no frame start made by a stop alone");
    if ((COLOR != 0 && color_commits < 50) || (COLOR == 0 && (color_commits != 0 || color_refused < 50)))
      fail($sformatf(
           "too little color coverage: %0d color commits, %0d refused", color_commits, color_refused
           ));
    if (errors == 0)
      $display(
          "PASS tb_fb_rxparse COLOR=%0d: %0d commits (%0d color), %0d CRC errors, %0d header errors (%0d color refused), %0d frame starts (%0d after a stop alone), %0d stall cycles, %0d of them at a frame start",
          COLOR,
          commits,
          color_commits,
          expected_crc_errors,
          expected_header_errors,
          color_refused,
          seen_starts,
          stop_starts,
          stall_cycles,
          reuse_stall_cycles
      );
    else $display("FAIL tb_fb_rxparse: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL tb_fb_rxparse: time-out");
    $finish;
  end

endmodule
