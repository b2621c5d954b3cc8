module fb_stream_coverage #(
    parameter int LANES = 8,
    parameter int MAX_BITS = 16,
    parameter int COLOR = 0,
    parameter string NAME = "stream_coverage"
) (
    input logic         clk_i,
    input logic         rst_ni,
    // apb, for the decoder enable
    input logic [ 11:0] paddr_i,
    input logic         psel_i,
    input logic         penable_i,
    input logic         pwrite_i,
    input logic [ 31:0] pwdata_i,
    input logic         pready_i,
    // transmit port
    input logic [127:0] tx_tdata_i,
    input logic         tx_tlast_i,
    input logic         tx_tvalid_i,
    input logic         tx_tready_i,
    // receive port
    input logic [127:0] rx_tdata_i,
    input logic         rx_tlast_i,
    input logic         rx_tvalid_i,
    input logic         rx_tready_i
);

  // header fields and register offsets of the interface specification
  localparam logic [11:0] CTRL_OFFSET = 12'h008;
  localparam int CTRL_DEC_EN = 1;
  localparam logic [15:0] SYNC_WORD = 16'hFB5A;
  localparam int MAX_PACKET_BEATS = 80;

  typedef enum int {
    RX_INTACT = 0,
    RX_CRC = 1,
    RX_HEADER = 2,
    RX_LENGTH = 3,
    RX_EARLY_TLAST = 4,
    RX_LATE_TLAST = 5,
    RX_FRAME_ORDER = 6,
    RX_LINE_ORDER = 7
  } rx_class_e;

  typedef enum int {
    CORNER_RUN_TO_EDGE = 0,
    CORNER_RUN_INTERRUPTED_AT_LAST = 1,
    CORNER_WHOLE_LINE_RUN = 2,
    CORNER_ESCAPE_16_BITS = 3,
    CORNER_NEAR_CHANGE_ABOVE = 4,
    CORNER_ALL_RAW_FRAME = 5
  } corner_e;

  int rx_class;
  int corner;
  // component, MODE and RAW of a color packet on either port
  int color_comp;
  int color_mode;
  bit color_raw;
  bit color_band;

  covergroup cg_receive_errors;
    cp_class: coverpoint rx_class {
      bins crc = {RX_CRC};
      bins header = {RX_HEADER};
      bins length = {RX_LENGTH};
      bins early_tlast = {RX_EARLY_TLAST};
      bins late_tlast = {RX_LATE_TLAST};
      bins frame_order = {RX_FRAME_ORDER};
      bins line_order = {RX_LINE_ORDER};
    }
  endgroup

  covergroup cg_corner_cases;
    cp_corner: coverpoint corner {
      bins run_to_edge = {CORNER_RUN_TO_EDGE};
      bins run_interrupted_at_last = {CORNER_RUN_INTERRUPTED_AT_LAST};
      bins whole_line_run = {CORNER_WHOLE_LINE_RUN};
      bins escape_16_bits = {CORNER_ESCAPE_16_BITS};
      bins near_change_above = {CORNER_NEAR_CHANGE_ABOVE};
      bins all_raw_frame = {CORNER_ALL_RAW_FRAME};
    }
  endgroup

  covergroup cg_color;
    cp_color_comp: coverpoint color_comp {bins comp[] = {[0 : 2]};}
    cp_color_mode: coverpoint color_mode {bins mode[] = {[1 : 2]};}
    cp_color_raw: coverpoint color_raw;
    cp_color_band: coverpoint color_band;
    cp_color_comp_mode_raw: cross cp_color_comp, cp_color_mode, cp_color_raw;
    cp_color_comp_band: cross cp_color_comp, cp_color_band;
  endgroup

  typedef enum int {
    COLOR_CLAMP_TO_ZERO = 0,
    COLOR_CLAMP_TO_MAXVAL = 1,
    COLOR_RUN_TO_EDGE_C1 = 2,
    COLOR_RUN_TO_EDGE_C2 = 3
  } color_coding_e;

  int color_coding;
  int color_lost;

  covergroup cg_color_coding;
    cp_color_coding: coverpoint color_coding {
      bins clamp_to_zero = {COLOR_CLAMP_TO_ZERO};
      bins clamp_to_maxval = {COLOR_CLAMP_TO_MAXVAL};
      bins run_to_edge_c1 = {COLOR_RUN_TO_EDGE_C1};
      bins run_to_edge_c2 = {COLOR_RUN_TO_EDGE_C2};
    }
  endgroup

  covergroup cg_color_losses;
    cp_color_lost: coverpoint color_lost {bins comp[] = {[0 : 2]};}
  endgroup

  cg_receive_errors receive_errors = new();
  cg_corner_cases corner_cases = new();
  cg_color color_packets = new();
  cg_color_coding color_corners = new();
  cg_color_losses color_losses = new();
  int unsigned color_count = 0;
  int unsigned color_raw_count = 0;
  int unsigned color_coding_count[4];
  int unsigned color_lost_count[3];

  function automatic void hit_color_coding(input int value);
    color_coding = value;
    color_corners.sample();
    color_coding_count[value]++;
  endfunction

  function automatic void hit_color_lost(input int component);
    color_lost = component;
    color_losses.sample();
    color_lost_count[component]++;
  endfunction

  function automatic void hit_color(input logic [127:0] beat0);
    color_comp = beat0[59:58];
    color_mode = beat0[61:60];
    color_raw = beat0[55];
    color_band = beat0[56];
    color_packets.sample();
    color_count++;
    color_raw_count += color_raw;
  endfunction

  // packets of each receive class, and of each corner, for the log and the counter check
  int unsigned class_count[8];
  int unsigned corner_count[6];

  function automatic void hit_class(input int value);
    rx_class = value;
    receive_errors.sample();
    class_count[value]++;
  endfunction

  function automatic void hit_corner(input int value);
    corner = value;
    corner_cases.sample();
    corner_count[value]++;
  endfunction

  // the decoder enable as software last wrote it
  bit decoder_enabled = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) decoder_enabled <= 1'b0;
    else if (psel_i && penable_i && pready_i && pwrite_i && paddr_i == CTRL_OFFSET)
      decoder_enabled <= pwdata_i[CTRL_DEC_EN];
  end

  function automatic logic [31:0] crc_beat(input logic [31:0] value, input logic [127:0] data);
    for (int i = 0; i < 128; i++) value = (value[0] ^ data[i]) ? ((value >> 1) ^ 32'hEDB88320) : (value >> 1);
    return value;
  endfunction

  // NEAR of the line above and raw count of the frame, per stream side and stripe, from the headers
  typedef struct {
    bit valid;
    int frame;
    int line;
    int near;
  } line_seen_t;

  line_seen_t tx_above[LANES];
  line_seen_t rx_above[LANES];
  int tx_frame = -1;
  int unsigned tx_frame_packets = 0;
  int unsigned tx_frame_raw = 0;

  // a line coded at another NEAR than the line above it in the same band
  function automatic void take_header(input logic [127:0] beat0, input bit receive);
    int stripe = beat0[54:52];
    line_seen_t seen;
    line_seen_t above;
    if (stripe >= LANES) return;
    seen.valid = 1'b1;
    seen.frame = beat0[39:24];
    seen.line = beat0[51:40];
    seen.near = beat0[23:20];
    above = receive ? rx_above[stripe] : tx_above[stripe];
    if (above.valid && above.frame == seen.frame && above.line + 1 == seen.line && !beat0[56] &&
        above.near != seen.near) begin
      hit_corner(CORNER_NEAR_CHANGE_ABOVE);
    end
    if (receive) rx_above[stripe] = seen;
    else tx_above[stripe] = seen;
  endfunction

  // transmit side: every packet in the fixed order, a frame ending with its last line of the last stripe
  int tx_beat = 0;
  logic [127:0] tx_beat0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_beat = 0;
      foreach (tx_above[i]) tx_above[i].valid = 1'b0;
      tx_frame = -1;
    end else if (tx_tvalid_i && tx_tready_i) begin
      if (tx_beat == 0) tx_beat0 = tx_tdata_i;
      if (tx_beat == 1) begin
        if (int'(tx_beat0[39:24]) != tx_frame) begin
          tx_frame = tx_beat0[39:24];
          tx_frame_packets = 0;
          tx_frame_raw = 0;
        end
        take_header(tx_beat0, 1'b0);
        tx_frame_packets++;
        if (tx_beat0[55]) tx_frame_raw++;
        if (tx_beat0[19:16] == 4'd2) hit_color(tx_beat0);
        // a color frame ends with component 2 of its last line
        if (tx_beat0[51:40] == tx_tdata_i[27:16] - 1 && tx_beat0[54:52] == LANES - 1 &&
            (tx_beat0[19:16] != 4'd2 || tx_beat0[59:58] == 2'd2) &&
            tx_frame_packets == tx_tdata_i[27:16] * LANES * (tx_beat0[19:16] == 4'd2 ? 3 : 1) &&
            tx_frame_raw == tx_frame_packets) begin
          hit_corner(CORNER_ALL_RAW_FRAME);
        end
      end
      tx_beat = tx_tlast_i ? 0 : tx_beat + 1;
    end
  end

  // receive side: each packet taken whole, then classified as the receive checks see it
  logic [127:0] rx_beats[MAX_PACKET_BEATS];
  int rx_count = 0;
  logic [31:0] rx_crc = 32'hFFFFFFFF;
  logic [31:0] rx_crc_after[MAX_PACKET_BEATS];

  // frame, mode and expected position of each lane, as the decoder tracks them; the position is the line, or
  // three a line in a color frame, counted in coding order
  bit lane_has_frame[LANES];
  int lane_frame[LANES];
  int lane_mode[LANES];
  int lane_expected[LANES];
  int lane_height[LANES];

  function automatic int classify(input int beats);
    logic [127:0] beat0 = rx_beats[0];
    logic [127:0] beat1 = rx_beats[1];
    int width;
    int height;
    int bits;
    int stripe_width;
    int length;
    int implied;
    if (beat0[15:0] != SYNC_WORD || int'(beat0[54:52]) >= LANES) return RX_HEADER;
    if (beat0[19:16] != 4'd1 && !(COLOR != 0 && beat0[19:16] == 4'd2)) return RX_HEADER;
    if (beat0[19:16] == 4'd2 && (beat0[59:58] == 2'd3 || beat0[61:60] == 2'd0 || beat0[61:60] == 2'd3)) return RX_HEADER;
    if (beats < 2) return RX_EARLY_TLAST;
    width = beat1[12:0];
    height = beat1[27:16];
    bits = beat1[36:32];
    if (int'(beat1[43:40]) != LANES || bits < 8 || bits > MAX_BITS || width % (8 * LANES) != 0) return RX_HEADER;
    stripe_width = width / LANES;
    if (stripe_width < 8 || stripe_width > 480 || int'(beat0[51:40]) >= height) return RX_HEADER;
    length = beat0[76:64];
    if (length > stripe_width * bits || (beat0[55] && length != stripe_width * bits)) return RX_LENGTH;
    implied = 3 + (length + 127) / 128;
    if (beats < implied) return RX_EARLY_TLAST;
    if (beats > implied) return RX_LATE_TLAST;
    if (rx_beats[implied-1][31:0] != ~rx_crc_after[implied-2]) return RX_CRC;
    return RX_INTACT;
  endfunction

  function automatic void take_packet(input int beats);
    int result = classify(beats);
    int stripe;
    int frame;
    int line;
    int mode;
    int per_line;
    if (!decoder_enabled) return;
    if (result != RX_INTACT) begin
      hit_class(result);
      return;
    end
    stripe = rx_beats[0][54:52];
    frame = rx_beats[0][39:24];
    mode = rx_beats[0][19:16] == 4'd2 ? int'(rx_beats[0][61:60]) : 0;
    per_line = mode == 0 ? 1 : 3;
    line = per_line * int'(rx_beats[0][51:40]) + (mode == 0 ? 0 : int'(rx_beats[0][59:58]));
    take_header(rx_beats[0], 1'b1);
    if (mode != 0) hit_color(rx_beats[0]);
    // component-lines skipped inside the lane's color frame were lost or failed the checks
    if (mode != 0 && lane_has_frame[stripe] && frame == lane_frame[stripe] && mode == lane_mode[stripe]) begin
      for (int position = lane_expected[stripe]; position < line; position++) hit_color_lost(position % 3);
    end
    if (lane_has_frame[stripe] && (frame != lane_frame[stripe] || mode != lane_mode[stripe])) begin
      if (lane_expected[stripe] < lane_height[stripe] || line != 0) hit_class(RX_FRAME_ORDER);
    end else if (lane_has_frame[stripe] && line != lane_expected[stripe]) begin
      if (!(line == 0 && lane_expected[stripe] == lane_height[stripe])) hit_class(RX_LINE_ORDER);
    end
    lane_has_frame[stripe] = 1'b1;
    lane_frame[stripe] = frame;
    lane_mode[stripe] = mode;
    lane_expected[stripe] = line + 1;
    lane_height[stripe] = per_line * int'(rx_beats[1][27:16]);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || !decoder_enabled) begin
      // a stopped decoder forgets the frames of its lanes
      foreach (lane_has_frame[i]) lane_has_frame[i] = 1'b0;
      foreach (rx_above[i]) rx_above[i].valid = 1'b0;
    end
    if (!rst_ni) begin
      rx_count = 0;
      rx_crc = 32'hFFFFFFFF;
    end else if (rx_tvalid_i && rx_tready_i) begin
      if (rx_count < MAX_PACKET_BEATS) begin
        rx_beats[rx_count] = rx_tdata_i;
        rx_crc = crc_beat(rx_crc, rx_tdata_i);
        rx_crc_after[rx_count] = rx_crc;
      end
      rx_count++;
      if (rx_tlast_i) begin
        take_packet(rx_count);
        rx_count = 0;
        rx_crc = 32'hFFFFFFFF;
      end
    end
  end

  // coding events of every packet from the reference model: index, frame, line, stripe, bits, raw, runs that end
  // at the stripe edge, whole-line runs, runs interrupted on the last pixel, escapes
  function automatic void take_coding_events(input string path);
    int fd;
    int fields[10];
    int lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fb_tb_pkg::fail(NAME, {"cannot read ", path});
      return;
    end
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", fields[0], fields[1], fields[2], fields[3], fields[4],
                   fields[5], fields[6], fields[7], fields[8], fields[9]) == 10) begin
      lines++;
      if (fields[6] != 0) hit_corner(CORNER_RUN_TO_EDGE);
      if (fields[8] != 0) hit_corner(CORNER_RUN_INTERRUPTED_AT_LAST);
      if (fields[7] != 0) hit_corner(CORNER_WHOLE_LINE_RUN);
      if (fields[9] != 0 && fields[4] == 16) hit_corner(CORNER_ESCAPE_16_BITS);
    end
    $fclose(fd);
    if (lines == 0) fb_tb_pkg::fail(NAME, {"no coding events in ", path});
  endfunction

  // color coding events of every packet from the reference model's trace: index, component, MODE, RAW,
  // predictions clamped to 0 and to MAXVAL, and runs that start after the first sample and reach the stripe edge
  function automatic void take_color_events(input string path);
    int fd;
    int fields[7];
    int lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fb_tb_pkg::fail(NAME, {"cannot read ", path});
      return;
    end
    while ($fscanf(fd, "%d %d %d %d %d %d %d", fields[0], fields[1], fields[2], fields[3], fields[4], fields[5],
                   fields[6]) == 7) begin
      lines++;
      if (fields[3] != 0 || fields[2] != 2 || fields[1] == 0) continue;
      if (fields[4] != 0) hit_color_coding(COLOR_CLAMP_TO_ZERO);
      if (fields[5] != 0) hit_color_coding(COLOR_CLAMP_TO_MAXVAL);
      if (fields[6] != 0) hit_color_coding(fields[1] == 1 ? COLOR_RUN_TO_EDGE_C1 : COLOR_RUN_TO_EDGE_C2);
    end
    $fclose(fd);
    if (lines == 0) fb_tb_pkg::fail(NAME, {"no color coding events in ", path});
  endfunction

  function automatic void report();
    fb_tb_pkg::note(NAME, $sformatf(
                    "receive errors: crc %0d header %0d length %0d early tlast %0d late tlast %0d frame order %0d line order %0d; corners: run to edge %0d interrupted at last %0d whole line %0d escape at 16 bits %0d NEAR change %0d raw frame %0d%s",
                    class_count[RX_CRC],
                    class_count[RX_HEADER],
                    class_count[RX_LENGTH],
                    class_count[RX_EARLY_TLAST],
                    class_count[RX_LATE_TLAST],
                    class_count[RX_FRAME_ORDER],
                    class_count[RX_LINE_ORDER],
                    corner_count[CORNER_RUN_TO_EDGE],
                    corner_count[CORNER_RUN_INTERRUPTED_AT_LAST],
                    corner_count[CORNER_WHOLE_LINE_RUN],
                    corner_count[CORNER_ESCAPE_16_BITS],
                    corner_count[CORNER_NEAR_CHANGE_ABOVE],
                    corner_count[CORNER_ALL_RAW_FRAME],
                    color_count == 0 ? "" : $sformatf(
                        "; color packets %0d, raw %0d, lost by component %0d %0d %0d; transform clamps at 0 %0d at MAXVAL %0d, runs to the edge component 1 %0d component 2 %0d",
                        color_count,
                        color_raw_count,
                        color_lost_count[0],
                        color_lost_count[1],
                        color_lost_count[2],
                        color_coding_count[COLOR_CLAMP_TO_ZERO],
                        color_coding_count[COLOR_CLAMP_TO_MAXVAL],
                        color_coding_count[COLOR_RUN_TO_EDGE_C1],
                        color_coding_count[COLOR_RUN_TO_EDGE_C2]
                    )
                    ));
  endfunction

  // packets that the receive checks must count, HDR_ERRORS for every failure but the CRC's
  function automatic int unsigned header_errors();
    return class_count[RX_HEADER] + class_count[RX_LENGTH] + class_count[RX_EARLY_TLAST] +
        class_count[RX_LATE_TLAST];
  endfunction

  function automatic int unsigned crc_errors();
    return class_count[RX_CRC];
  endfunction

endmodule
