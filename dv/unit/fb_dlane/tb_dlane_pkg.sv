package tb_dlane_pkg;

  localparam int LANES_MAX = 8;
  localparam int LINES_MAX = 4096;
  localparam int FRAMES_MAX = 8;

  // packets queued for each lane, bit 128 marks the last beat
  logic [128:0] lane_beats[LANES_MAX][$];

  // behaviour of the stand-ins
  int unsigned rx_gap_percent = 0;
  int unsigned word_gap_percent = 0;
  int unsigned slot_delay_max = 0;

  // mode of the frames of the running test: 0 grayscale, 1 and 2 color
  int color_mode = 0;

  // results of the running test
  int frame_index = 0;
  bit line_done[FRAMES_MAX][LINES_MAX][LANES_MAX];
  // component-lines decoded in color tests
  localparam int COLOR_LINES_MAX = 64;
  bit comp_line_done[FRAMES_MAX][COLOR_LINES_MAX][3][LANES_MAX];
  // lines whose packet was made malformed on purpose
  bit line_malformed[FRAMES_MAX][LINES_MAX][LANES_MAX];
  // counters kept per lane, so every lane writes only its own
  int unsigned lost_events[LANES_MAX];
  int unsigned lines_checked[LANES_MAX];
  int unsigned pixels_checked[LANES_MAX];
  longint unsigned perf_cycles[LANES_MAX];
  longint unsigned perf_pixels[LANES_MAX];

  function automatic void clear_results();
    foreach (line_done[f, l, s]) line_done[f][l][s] = 1'b0;
    foreach (line_malformed[f, l, s]) line_malformed[f][l][s] = 1'b0;
    foreach (comp_line_done[f, l, c, s]) comp_line_done[f][l][c][s] = 1'b0;
    frame_index = 0;
    for (int l = 0; l < LANES_MAX; l++) begin
      lost_events[l] = 0;
      lines_checked[l] = 0;
      pixels_checked[l] = 0;
      perf_cycles[l] = 0;
      perf_pixels[l] = 0;
    end
  endfunction

  function automatic longint unsigned total(input int which);
    longint unsigned sum = 0;
    for (int l = 0; l < LANES_MAX; l++) begin
      case (which)
        0: sum += lost_events[l];
        1: sum += lines_checked[l];
        2: sum += pixels_checked[l];
        3: sum += perf_cycles[l];
        default: sum += perf_pixels[l];
      endcase
    end
    return sum;
  endfunction

  function automatic int queued_beats();
    int total = 0;
    for (int l = 0; l < LANES_MAX; l++) total += lane_beats[l].size();
    return total;
  endfunction

endpackage
