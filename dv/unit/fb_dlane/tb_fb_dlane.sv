`timescale 1ns / 100ps

`ifndef TB_LANES
`define TB_LANES 2
`endif
`ifndef TB_MAX_BITS
`define TB_MAX_BITS 16
`endif

module tb_fb_dlane;

  import fb_tb_pkg::*;
  import tb_dlane_pkg::*;
  `include "tb_dlane_dpi.svh"

  localparam int LANES = `TB_LANES;
  localparam int MAX_BITS = `TB_MAX_BITS;
  localparam int TIMEOUT_CYCLES = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [LANES-1:0] lane_busy;

  genvar l;
  generate
    for (l = 0; l < LANES; l++) begin : g_lane
      tb_dlane_lane #(
          .LANES(LANES),
          .MAX_BITS(MAX_BITS),
          .LANE(l)
      ) u_lane (
          .clk_i (clk),
          .rst_ni(rst_n),
          .busy_o(lane_busy[l])
      );
    end
  endgenerate

  // frame classes
  typedef enum int {
    FLAT,
    RAMP_H,
    RAMP_V,
    NOISE_FULL,
    NOISE_LOW,
    CHECKER,
    OVERLAY,
    PHANTOM,
    RUN_EDGE,
    ESCAPE,
    RAMP_SLOW,
    OVERLAY_RAMP
  } pattern_t;

  localparam int SOURCE_LINES = 64;
  int source_value[SOURCE_LINES][3840];
  int width;
  int height;
  int bits;
  int maxval;

  function automatic int clip(input int value);
    if (value < 0) return 0;
    if (value > maxval) return maxval;
    return value;
  endfunction

  task automatic fill_frame(input pattern_t pattern, input int seed);
    int sw;
    int rects[16][5];
    void'($urandom(seed));
    sw = width / LANES;
    for (int r = 0; r < 16; r++) begin
      rects[r][0] = $urandom % width;
      rects[r][1] = $urandom % height;
      rects[r][2] = 1 + $urandom % 40;
      rects[r][3] = 1 + $urandom % 6;
      rects[r][4] = (r % 3 == 0) ? maxval / 2 : maxval;
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int value;
        case (pattern)
          FLAT: value = maxval / 3;
          RAMP_H: value = (x * 7 + y) % (maxval + 1);
          RAMP_V: value = (y * 5) % (maxval + 1);
          NOISE_FULL: value = $urandom % (maxval + 1);
          NOISE_LOW: value = clip(maxval / 2 + int'($urandom % 9) - 4);
          CHECKER: value = ((x + y) % 2 != 0) ? maxval : 0;
          OVERLAY: begin
            value = 0;
            for (int r = 0; r < 16; r++) begin
              if (x >= rects[r][0] && x < rects[r][0] + rects[r][2] && y >= rects[r][1] &&
                  y < rects[r][1] + rects[r][3]) begin
                value = rects[r][4];
              end
            end
            if ((x % 37 == 3) && (y % 5 != 0)) value = maxval;
          end
          PHANTOM: begin
            int dx;
            int dy;
            dx = x - width / 2;
            dy = 2 * (y - height / 2);
            value = ((dx * dx + dy * dy) < (width * width / 9)) ? (maxval * 3) / 4 : maxval / 8;
            value = clip(value + ((x * 3 + y * 11) % 17) - 8 + int'($urandom % 5));
          end
          // slope of 1024 over 3840 pixels, runs of 3 to 4
          RAMP_SLOW: value = clip((x * 1024) / 3840);
          OVERLAY_RAMP: begin
            value = maxval / 8 + (x * (maxval / 3 - maxval / 8)) / 3840;
            for (int r = 0; r < 16; r++) begin
              if (x >= rects[r][0] && x < rects[r][0] + rects[r][2] && y >= rects[r][1] &&
                  y < rects[r][1] + rects[r][3]) begin
                value = rects[r][4];
              end
            end
            if ((x % 37 == 3) && (y % 5 != 0)) value = maxval;
          end
          RUN_EDGE: begin
            int xs;
            xs = x % sw;
            if (y % 3 == 0) value = (xs < sw / 2) ? int'($urandom % (maxval + 1)) : maxval / 4;
            else if (y % 3 == 1) value = (xs == sw - 1) ? maxval : 100 % (maxval + 1);
            else value = (xs == sw - 2) ? 0 : maxval / 4;
          end
          default: begin
            value = 1000 % (maxval + 1);
            if ($urandom % 23 == 0) value = ($urandom % 2) ? maxval : 0;
          end
        endcase
        fbref_dpi_set_pixel(x, y, value);
        if (y < SOURCE_LINES) source_value[y][x] = value;
      end
    end
  endtask

  // one frame coded by the model and queued for the lanes; drop_every drops packets of lane 0 (0: none)
  task automatic push_frame(input pattern_t pattern, input int seed, input int frame_number,
                            input int near_ceiling, input int lock_mask, input int restart_lines,
                            input int near_per_line, input int drop_every, input int drop_phase);
    int packets;
    int status;
    status = fbref_dpi_config(width, height, bits, LANES, 0, 0, 0, restart_lines, near_ceiling,
                              lock_mask, frame_number);
    if (status != 0) begin
      fail("config", $sformatf("model refused W %0d H %0d B %0d", width, height, bits));
      return;
    end
    fill_frame(pattern, seed);
    if (near_per_line != 0) begin
      for (int y = 0; y < height; y++) begin
        for (int s = 0; s < LANES; s++) begin
          fbref_dpi_set_near(y, s,
                             ((lock_mask >> s) & 1) ? 0 : int'($urandom % (near_ceiling + 1)));
        end
      end
    end
    packets = fbref_dpi_encode_frame();
    if (packets != height * LANES) begin
      fail("encode", $sformatf("model made %0d packets", packets));
      return;
    end
    for (int p = 0; p < packets; p++) begin
      int beats;
      int stripe;
      int line;
      bit drop;
      logic [127:0] beat;
      beats  = fbref_dpi_packet_beats(p);
      stripe = (fbref_dpi_beat_word(p, 0, 1) >> 20) & 7;
      line   = (fbref_dpi_beat_word(p, 0, 1) >> 8) & 12'hfff;
      drop   = (drop_every != 0) && (stripe == 0) && (line % drop_every == drop_phase);
      for (int b = 0; b < beats; b++) begin
        for (int w = 0; w < 4; w++) beat[w*32+:32] = fbref_dpi_beat_word(p, b, w);
        if (!drop) begin
          lane_beats[stripe].push_back({(b == beats - 1), beat});
          fbref_dpi_rx_beat(beat[31:0], beat[63:32], beat[95:64], beat[127:96], b == beats - 1);
        end
      end
    end
  endtask

  // a malformed line is lost: the lane does not deliver it and counts it; unless strict, the
  // malformed line itself is left out of the comparison
  int malformed_packets = 0;
  bit malformed_strict = 1'b0;

  // header fields and the trailer check, as the receive side reads them
  localparam int HEADER_LEN_LSB = 64;
  localparam int HEADER_LEN_W = 13;
  localparam int HEADER_RAW_BIT = 55;
  localparam int HEADER_BEATS = 2;
  localparam logic [31:0] CRC_POLYNOMIAL = 32'hEDB88320;

  function automatic logic [31:0] packet_crc(input logic [127:0] beats[$]);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int b = 0; b < beats.size() - 1; b++) begin
      for (int k = 0; k < 16; k++) begin
        crc = crc ^ {24'd0, beats[b][8*k+:8]};
        for (int i = 0; i < 8; i++) crc = crc[0] ? ((crc >> 1) ^ CRC_POLYNOMIAL) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // payload bits go most significant first within each byte
  function automatic int payload_bit(input int position);
    return 8 * ((position % 128) / 8) + 7 - (position % 8);
  endfunction

  // one frame coded by the model whose lane 0 packets on lines with line % band == 1 are made
  // malformed behind a valid trailer: mode 0 appends ones after the payload, mode 1 cuts LENGTH;
  // the lanes and the model decoder take the same packets
  task automatic push_malformed_frame(input pattern_t pattern, input int seed,
                                      input int frame_number, input int restart_lines,
                                      input int mode);
    int packets;
    int status;
    status =
        fbref_dpi_config(width, height, bits, LANES, 0, 0, 0, restart_lines, 0, 0, frame_number);
    if (status != 0) begin
      fail("config", $sformatf("model refused W %0d H %0d B %0d", width, height, bits));
      return;
    end
    fill_frame(pattern, seed);
    packets = fbref_dpi_encode_frame();
    if (packets != height * LANES) begin
      fail("encode", $sformatf("model made %0d packets", packets));
      return;
    end
    for (int p = 0; p < packets; p++) begin
      logic [127:0] beats[$];
      int stripe;
      int line;
      int length;
      int change;
      beats.delete();
      for (int b = 0; b < fbref_dpi_packet_beats(p); b++) begin
        logic [127:0] beat;
        for (int w = 0; w < 4; w++) beat[w*32+:32] = fbref_dpi_beat_word(p, b, w);
        beats.push_back(beat);
      end
      if (packet_crc(beats) != beats[beats.size()-1][31:0]) begin
        fail("malformed", $sformatf("trailer of packet %0d unlike its own check", p));
      end
      stripe = (beats[0] >> 52) & 7;
      line   = (beats[0] >> 40) & 12'hfff;
      length = int'(beats[0][HEADER_LEN_LSB+:HEADER_LEN_W]);
      change = 1 + (line / restart_lines + frame_number) % 12;
      if ((stripe == 0) && (line % restart_lines == 1) && (line != height - 1) &&
          !beats[0][HEADER_RAW_BIT]) begin
        if ((mode == 0) && (length % 128 != 0) && (length % 128 + change <= 128) &&
            (length + change <= width / LANES * bits)) begin
          for (int i = length; i < length + change; i++) begin
            beats[HEADER_BEATS+i/128][payload_bit(i)] = 1'b1;
          end
          beats[0][HEADER_LEN_LSB+:HEADER_LEN_W] = HEADER_LEN_W'(length + change);
          malformed_packets++;
          line_malformed[frame_index][line][stripe] = 1'b1;
        end else if ((mode == 1) && (length > 0) && ((length - 1) % 128 >= change)) begin
          beats[0][HEADER_LEN_LSB+:HEADER_LEN_W] = HEADER_LEN_W'(length - change);
          malformed_packets++;
          line_malformed[frame_index][line][stripe] = 1'b1;
        end
        beats[beats.size()-1][31:0] = packet_crc(beats);
      end
      for (int b = 0; b < beats.size(); b++) begin
        lane_beats[stripe].push_back({(b == beats.size() - 1), beats[b]});
        fbref_dpi_rx_beat(beats[b][31:0], beats[b][63:32], beats[b][95:64], beats[b][127:96],
                          b == beats.size() - 1);
      end
    end
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((lane_busy != '0) && (waited < TIMEOUT_CYCLES));
    if (waited >= TIMEOUT_CYCLES) fail("timeout", $sformatf("lanes still busy: %b", lane_busy));
    repeat (4) @(posedge clk);
  endtask

  task automatic run_frame(input pattern_t pattern, input int seed, input int frame_number,
                           input int near_ceiling, input int lock_mask, input int restart_lines,
                           input int near_per_line, input int drop_every, input int drop_phase);
    push_frame(pattern, seed, frame_number, near_ceiling, lock_mask, restart_lines, near_per_line,
               drop_every, drop_phase);
    wait_idle();
    frame_index++;
  endtask

  // lines decoded by the lanes against the model decoder, and the lost-line count
  task automatic check_stream(input string name, input int frames);
    int decoded_frames;
    int mismatches;
    decoded_frames = fbref_dpi_rx_decode(LANES, MAX_BITS, "");
    mismatches = 0;
    if (decoded_frames != frames) begin
      fail(name, $sformatf("model decoded %0d frames of %0d", decoded_frames, frames));
    end
    for (int f = 0; f < frames && f < decoded_frames; f++) begin
      for (int y = 0; y < height; y++) begin
        for (int s = 0; s < LANES; s++) begin
          int model_status;
          model_status = fbref_dpi_dec_line_status(f, y, s);
          if (line_malformed[f][y][s] && !malformed_strict) continue;
          if ((model_status == 0) != line_done[f][y][s]) begin
            mismatches++;
            if (mismatches < 10) begin
              fail(name, $sformatf(
                   "frame %0d line %0d stripe %0d: model status %0d, lane decoded %0d",
                   f,
                   y,
                   s,
                   model_status,
                   line_done[f][y][s]
                   ));
            end
          end
        end
      end
    end
    if (total(0) + (malformed_strict ? 0 : malformed_packets) != fbref_dpi_counter(5)) begin
      fail(name, $sformatf("lost line events %0d, model %0d", total(0), fbref_dpi_counter(5)));
    end
  endtask

  int tests_run = 0;
  int verbose;

`ifdef TB_COLOR
  // a color frame: component 0 is one class, components 1 and 2 follow it with an offset, the
  // clamp cases of the transform (component 0 at 0 under MAXVAL and the reverse) and noise
  task automatic color_test(input string name, input pattern_t pattern, input int mode,
                            input int sw, input int h, input int b, input int near,
                            input int restart_lines, input int near_per_line);
    color_loss_test(name, pattern, mode, sw, h, b, near, restart_lines, near_per_line, -1, 0, 0);
  endtask

  // drop_line >= 0 drops the packets of lane 0 with that line and a component in drop_comps (a mask),
  // then compares the component-lines decoded and the lost count with the model decoder
  task automatic color_loss_test(input string name, input pattern_t pattern, input int mode,
                                 input int sw, input int h, input int b, input int near,
                                 input int restart_lines, input int near_per_line,
                                 input int drop_line, input int drop_comps, input int drop_every);
    int packets;
    int status;
    int decoded;
    int lost;
    if (b > MAX_BITS) begin
      note(name, $sformatf("skipped: B %0d above MAX_BITS %0d", b, MAX_BITS));
      return;
    end
    width  = sw * LANES;
    height = h;
    bits   = b;
    maxval = (1 << b) - 1;
    start_test();
    color_mode = mode;
    status = fbref_dpi_config(width, height, bits, LANES, 0, 0, 0, restart_lines, near, 0,
                              tests_run);
    if (status != 0) begin
      fail(name, $sformatf("model refused W %0d H %0d B %0d", width, height, bits));
      return;
    end
    // component 0 is drawn as a grayscale frame first, which the mode setter clears
    fill_frame(pattern, 40 + tests_run);
    if (fbref_dpi_config_mode(mode) != 0) begin
      fail(name, $sformatf("model refused mode %0d", mode));
      return;
    end
    fill_color_from(pattern, 40 + tests_run);
    if (near_per_line != 0) begin
      for (int y = 0; y < height; y++) begin
        for (int s = 0; s < LANES; s++) fbref_dpi_set_near(y, s, int'($urandom % (near + 1)));
      end
    end
    packets = fbref_dpi_encode_frame();
    if (packets != 3 * height * LANES) begin
      fail(name, $sformatf("model made %0d packets", packets));
      return;
    end
    for (int p = 0; p < packets; p++) begin
      int beats;
      int stripe;
      int line;
      int comp;
      bit drop;
      logic [127:0] beat;
      beats  = fbref_dpi_packet_beats(p);
      stripe = (fbref_dpi_beat_word(p, 0, 1) >> 20) & 7;
      line   = (fbref_dpi_beat_word(p, 0, 1) >> 8) & 12'hfff;
      comp   = (fbref_dpi_beat_word(p, 0, 1) >> 26) & 3;
      drop   = (stripe == 0) && ((drop_comps >> comp) & 1) &&
          ((line == drop_line) || ((drop_every != 0) && (line % drop_every == drop_line)));
      for (int b = 0; b < beats; b++) begin
        for (int w = 0; w < 4; w++) beat[w*32+:32] = fbref_dpi_beat_word(p, b, w);
        if (!drop) begin
          lane_beats[stripe].push_back({(b == beats - 1), beat});
          fbref_dpi_rx_beat(beat[31:0], beat[63:32], beat[95:64], beat[127:96], b == beats - 1);
        end
      end
    end
    wait_idle();
    frame_index++;
    decoded = fbref_dpi_rx_decode_color(LANES, MAX_BITS, 1, "");
    if (decoded != 1) fail(name, $sformatf("model decoded %0d frames", decoded));
    lost = 0;
    for (int y = 0; y < height && y < COLOR_LINES_MAX; y++) begin
      for (int c = 0; c < 3; c++) begin
        for (int s = 0; s < LANES; s++) begin
          int model_status;
          model_status = fbref_dpi_dec_comp_line_status(0, y, c, s);
          if ((model_status == 0) != comp_line_done[0][y][c][s]) begin
            lost++;
            if (lost < 10) begin
              fail(name, $sformatf("line %0d component %0d stripe %0d: model status %0d, lane %0d",
                                   y, c, s, model_status, comp_line_done[0][y][c][s]));
            end
          end
        end
      end
    end
    if (drop_line < 0 && total(1) != 3 * height * LANES) begin
      fail(name, $sformatf("%0d component-lines checked of %0d", total(1), 3 * height * LANES));
    end
    if (total(0) != fbref_dpi_counter(5)) begin
      fail(name, $sformatf("lost events %0d, model %0d", total(0), fbref_dpi_counter(5)));
    end
    note(name, $sformatf(
         "mode %0d W %0d H %0d B %0d NEAR %0d: %0d component-lines, %0d samples, %0.3f cycles a sample",
         mode, width, height, bits, near, total(1), total(2),
         (total(4) == 0) ? 0.0 : real'(total(3)) / real'(total(4))));
    color_mode = 0;
    tests_run++;
  endtask

  task automatic fill_color_from(input pattern_t pattern, input int seed);
    void'($urandom(seed));
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int g;
        int v1;
        int v2;
        g = source_value[y][x];
        case ((pattern == RAMP_SLOW) ? 0 : (x / 24 + y / 3 + seed) % 4)
          0: begin
            v1 = clip(g + maxval / 5);
            v2 = clip(g - maxval / 7 + ((x * 3) % 11));
          end
          1: begin
            v1 = (g < maxval / 2) ? maxval : 0;
            v2 = (g < maxval / 2) ? maxval - (x % 3) : (y % 2);
          end
          2: begin
            v1 = clip(maxval / 2 + int'($urandom % 33) - 16);
            v2 = g;
          end
          default: begin
            v1 = clip(g + ((x + y) % 5) - 2);
            v2 = maxval - g;
          end
        endcase
        fbref_dpi_set_sample(0, x, y, g);
        fbref_dpi_set_sample(1, x, y, v1);
        fbref_dpi_set_sample(2, x, y, v2);
      end
    end
  endtask
`endif

  task automatic start_test();
    clear_results();
    fbref_dpi_rx_clear();
  endtask

  task automatic end_test(input string name, input int frames);
    int errors_before;
    errors_before = error_count;
    check_stream(name, frames);
    note(name, $sformatf(
         "W %0d H %0d B %0d: %0d lines, %0d pixels checked, %0d lost events, %0.3f cycles a pixel",
         width,
         height,
         bits,
         total(
             1
         ),
         total(
             2
         ),
         total(
             0
         ),
         (total(
             4
         ) == 0) ? 0.0 : real'(total(
             3
         )) / real'(total(
             4
         ))
         ));
    if (total(1) == 0) fail(name, "no line was checked");
    if (verbose) note(name, g_lane[0].u_lane.profile());
    tests_run++;
  endtask

  task automatic coding_test(input string name, input pattern_t pattern, input int sw, input int h,
                             input int b, input int near, input int lock_mask,
                             input int restart_lines, input int near_per_line);
    if (b > MAX_BITS) begin
      note(name, $sformatf("skipped: B %0d above MAX_BITS %0d", b, MAX_BITS));
      return;
    end
    width  = sw * LANES;
    height = h;
    bits   = b;
    maxval = (1 << b) - 1;
    start_test();
    run_frame(pattern, 17 + tests_run, tests_run, near, lock_mask, restart_lines, near_per_line, 0,
              0);
    end_test(name, 1);
  endtask

  task automatic malformed_test(input string name, input pattern_t pattern, input int mode,
                                input bit strict);
    width = 64 * LANES;
    height = 24;
    bits = 8;
    maxval = 255;
    malformed_packets = 0;
    malformed_strict = strict;
    start_test();
    for (int frame = 0; frame < 3; frame++) begin
      push_malformed_frame(pattern, 30 + frame, frame, 3, mode);
      wait_idle();
      frame_index++;
    end
    end_test(name, 3);
    if (fbref_dpi_counter(3) != 0) begin
      fail(name, $sformatf("model found %0d check errors", fbref_dpi_counter(3)));
    end
    if (malformed_packets == 0 || fbref_dpi_counter(8) == 0) begin
      fail(name, $sformatf(
           "%0d packets altered, model found %0d decode errors",
           malformed_packets,
           fbref_dpi_counter(
               8
           )
           ));
    end
    note(name, $sformatf(
         "%0d packets altered, %0d model decode errors", malformed_packets, fbref_dpi_counter(8)));
    malformed_packets = 0;
    malformed_strict  = 1'b0;
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  string only;
  int stall;

  initial begin
    test_name = "fb_dlane";
    if (!$value$plusargs("only=%s", only)) only = "";
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    rx_gap_percent   = stall;
    word_gap_percent = stall;
    slot_delay_max   = stall;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // every frame class, B 8 to 16, NEAR 0 to 15, against the model
    if (only == "" || only == "classes") begin
      coding_test("flat_b8", FLAT, 64, 8, 8, 0, 0, 16, 0);
      coding_test("ramp_h_b12", RAMP_H, 64, 8, 12, 0, 0, 16, 0);
      coding_test("ramp_v_b8", RAMP_V, 64, 8, 8, 0, 0, 4, 0);
      coding_test("noise_full_b8", NOISE_FULL, 64, 8, 8, 0, 0, 16, 0);
      coding_test("noise_low_b12", NOISE_LOW, 64, 8, 12, 0, 0, 16, 0);
      coding_test("checker_b16", CHECKER, 32, 8, 16, 0, 0, 16, 0);
      coding_test("checker_b8", CHECKER, 64, 8, 8, 0, 0, 2, 0);
      coding_test("overlay_b8", OVERLAY, 64, 12, 8, 0, 0, 16, 0);
      coding_test("phantom_b12", PHANTOM, 64, 10, 12, 0, 0, 16, 0);
      coding_test("run_edge_b8", RUN_EDGE, 64, 9, 8, 0, 0, 16, 0);
      coding_test("run_edge_b16", RUN_EDGE, 32, 9, 16, 0, 0, 0, 0);
      coding_test("escape_b16", ESCAPE, 64, 8, 16, 0, 0, 16, 0);
      coding_test("escape_b8", ESCAPE, 64, 8, 8, 0, 0, 16, 0);
    end
    if (only == "" || only == "near") begin
      coding_test("overlay_b8_near1", OVERLAY, 64, 8, 8, 1, 0, 4, 0);
      coding_test("phantom_b12_near3", PHANTOM, 64, 8, 12, 3, 1, 4, 0);
      coding_test("noise_low_b16_near15", NOISE_LOW, 64, 8, 16, 15, 0, 16, 0);
      coding_test("noise_full_b8_near15", NOISE_FULL, 64, 8, 8, 15, 0, 16, 0);
      coding_test("ramp_h_b12_near_per_line", RAMP_H, 64, 12, 12, 3, 0, 5, 1);
      coding_test("phantom_b16_near_per_line", PHANTOM, 64, 12, 16, 7, 0, 0, 1);
      coding_test("escape_b16_near1", ESCAPE, 64, 8, 16, 1, 0, 16, 0);
    end

    // loss of packets, lines dropped until the next band start
    if (only == "" || only == "loss") begin
      width  = 64 * LANES;
      height = 20;
      bits   = 8;
      maxval = 255;
      start_test();
      run_frame(OVERLAY, 5, 3, 0, 0, 4, 0, 7, 2);
      run_frame(PHANTOM, 6, 4, 0, 0, 4, 0, 9, 5);
      end_test("loss_restart4", 2);

      // encoder restart: frame numbers 7, 8, then 0
      start_test();
      reset_pulse();
      run_frame(NOISE_LOW, 7, 7, 0, 0, 16, 0, 0, 0);
      run_frame(OVERLAY, 8, 8, 0, 0, 16, 0, 0, 0);
      run_frame(RAMP_H, 9, 0, 0, 0, 16, 0, 0, 0);
      end_test("frame_restart", 3);
    end

    // malformed payloads behind a valid trailer are lines lost until the next band start
    if (only == "" || only == "malformed") begin
      malformed_test("malformed_tail_overlay", OVERLAY, 0, 1'b1);
      malformed_test("malformed_tail_run_edge", RUN_EDGE, 0, 1'b1);
      malformed_test("malformed_cut_phantom", PHANTOM, 1, 1'b1);
    end
    // the same packets in the strict group of the unit test list
    if (only == "malformed_strict") begin
      malformed_test("malformed_strict_tail_overlay", OVERLAY, 0, 1'b1);
      malformed_test("malformed_strict_cut_phantom", PHANTOM, 1, 1'b1);
    end

    // reset in mid-frame, then a frame whose first packet waits in the first cycle after reset
    if (only == "" || only == "reset") begin
      width  = 64 * LANES;
      height = 16;
      bits   = (MAX_BITS >= 12) ? 12 : MAX_BITS;
      maxval = (1 << bits) - 1;
      start_test();
      push_frame(PHANTOM, 11, 5, 0, 0, 4, 0, 0, 0);
      repeat (400) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      for (int lane = 0; lane < LANES_MAX; lane++) lane_beats[lane].delete();
      repeat (3) @(negedge clk);
      clear_results();
      fbref_dpi_rx_clear();
      push_frame(OVERLAY, 12, 6, 1, 0, 4, 0, 0, 0);
      rst_n = 1'b1;
      wait_idle();
      frame_index++;
      end_test("reset_mid_frame", 1);
    end

    // full stripe width of every class, cycles a pixel measured with no stalls
    if (only == "" || only == "perf") begin
      coding_test("perf_overlay_b8", OVERLAY, 480, 8, 8, 0, 0, 16, 0);
      coding_test("perf_phantom_b12", PHANTOM, 480, 8, 12, 0, 0, 16, 0);
      coding_test("perf_noise_b8", NOISE_FULL, 480, 8, 8, 0, 0, 16, 0);
      coding_test("perf_ramp_b8", RAMP_H, 480, 8, 8, 0, 0, 16, 0);
      coding_test("perf_flat_b16", FLAT, 480, 8, 16, 0, 0, 16, 0);
      coding_test("perf_checker_b12", CHECKER, 480, 8, 12, 0, 0, 16, 0);
      coding_test("perf_run_edge_b8", RUN_EDGE, 480, 9, 8, 0, 0, 16, 0);
      coding_test("perf_ramp_slow_b10", RAMP_SLOW, 480, 8, 10, 0, 0, 16, 0);
      coding_test("perf_overlay_ramp_b12", OVERLAY_RAMP, 480, 8, 12, 0, 0, 16, 0);
    end

`ifdef TB_COLOR
    // color frames of both modes against the model, transform clamps and edges included
    if (only == "" || only == "color") begin
      color_test("color1_overlay_b8", OVERLAY, 1, 64, 8, 8, 0, 16, 0);
      color_test("color2_overlay_b8", OVERLAY, 2, 64, 8, 8, 0, 16, 0);
      color_test("color2_phantom_b12", PHANTOM, 2, 64, 10, 12, 0, 4, 0);
      color_test("color2_flat_b16", FLAT, 2, 32, 8, 16, 0, 16, 0);
      color_test("color2_run_edge_b8", RUN_EDGE, 2, 64, 9, 8, 0, 3, 0);
      color_test("color2_noise_b8_near3", NOISE_FULL, 2, 64, 8, 8, 3, 16, 0);
      color_test("color2_phantom_b16_near_per_line", PHANTOM, 2, 64, 12, 16, 7, 0, 1);
      color_test("color2_checker_b8", CHECKER, 2, 64, 8, 8, 0, 2, 0);
      color_test("color2_escape_b16", ESCAPE, 2, 64, 8, 16, 0, 16, 0);
    end
    if (only == "" || only == "color_full") begin
      color_test("color2_full_overlay_b8", OVERLAY, 2, 480, 8, 8, 0, 16, 0);
      color_test("color2_full_run_edge_b12", RUN_EDGE, 2, 480, 9, 12, 0, 3, 0);
      color_test("color2_full_flat_b8", FLAT, 2, 480, 8, 8, 0, 2, 0);
      color_test("color2_full_ramp_offset_b8", RAMP_SLOW, 2, 480, 8, 8, 0, 2, 0);
    end
    if (only == "" || only == "color_loss") begin
      // a component-1 packet, the last component-line of a band, component 0 of a band's last line
      color_loss_test("color2_loss_c1", OVERLAY, 2, 64, 12, 8, 0, 4, 0, 5, 3'b010, 0);
      color_loss_test("color2_loss_c2_band_end", PHANTOM, 2, 64, 12, 8, 0, 4, 0, 3, 3'b100, 0);
      color_loss_test("color2_loss_c0_band_end", OVERLAY, 2, 64, 12, 8, 0, 4, 0, 7, 3'b001, 0);
      color_loss_test("color1_loss_every", OVERLAY, 1, 64, 16, 8, 0, 4, 0, 2, 3'b110, 5);
    end
`endif

    report_result($sformatf("%0d tests", tests_run));
    if (error_count != 0) $error("fb_dlane: %0d errors", error_count);
    $finish;
  end

endmodule
