`timescale 1ns / 100ps

module tb_fb_ctx;

  import fb_tb_pkg::*;
  import fb_ctx_model_pkg::*;

  localparam integer LANES = 1;
`ifdef TB_MAX_BITS
  localparam integer MAX_BITS = `TB_MAX_BITS;
`else
  localparam integer MAX_BITS = 16;
`endif
  localparam integer ADDR_W = 32;
  // the build without three-component storage
`ifdef TB_COLOR0
  localparam integer COLOR = 0;
`else
  localparam integer COLOR = 1;
`endif
  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // cycle watchdog: a design that hangs fails the test
  initial begin
    repeat (5000000) @(posedge clk);
    fail("watchdog", "no result within the cycle limit");
    report_result("");
    $finish;
  end

  // device under test
  logic [2*ENC_CFG_W-1:0] enc_cfg;
  logic lb_line_valid;
  logic [FRAME_W-1:0] lb_line_frame;
  logic [LINE_W-1:0] lb_line_num;
  logic lb_line_last;
  logic [1:0] lb_line_comp;
  logic lb_line_start;
  logic [WORD_ADDR_W:0] lb_line_words;
  logic lb_word_valid;
  logic lb_word_ready;
  logic [WORD_W-1:0] lb_word_src;
  logic [WORD_W-1:0] lb_word_above;
  logic [WORD_W-1:0] lb_word_cur0;
  logic [WORD_W-1:0] lb_word_above0;
  logic lb_word_last;
  logic lb_wr_en;
  logic [WORD_ADDR_W-1:0] lb_wr_word;
  logic [7:0] lb_wr_mask;
  logic [WORD_W-1:0] lb_wr_data;
  logic lb_line_done;
  logic sym_valid;
  logic sym_ready;
  logic [59:0] sym;
  logic px_valid;
  logic px_ready;
  logic [3:0] px_count;
  logic [WORD_W-1:0] px_data;
  logic half_free;
  logic half_claim;
  logic line_done;
  logic line_raw;
  logic near_req;
  logic near_parity;
  logic near_ack;
  logic [NEAR_W-1:0] near_value;
  logic busy;

  fb_ctx #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enc_cfg_i(enc_cfg),
      .lb_line_valid_i(lb_line_valid),
      .lb_line_frame_i(lb_line_frame),
      .lb_line_num_i(lb_line_num),
      .lb_line_last_i(lb_line_last),
      .lb_line_comp_i(lb_line_comp),
      .lb_line_xform_o(),
      .lb_line_start_comp_o(),
      .lb_line_start_o(lb_line_start),
      .lb_line_words_o(lb_line_words),
      .lb_word_valid_i(lb_word_valid),
      .lb_word_ready_o(lb_word_ready),
      .lb_word_src_i(lb_word_src),
      .lb_word_above_i(lb_word_above),
      .lb_word_cur0_i(lb_word_cur0),
      .lb_word_above0_i(lb_word_above0),
      .lb_word_last_i(lb_word_last),
      .lb_wr_en_o(lb_wr_en),
      .lb_wr_word_o(lb_wr_word),
      .lb_wr_mask_o(lb_wr_mask),
      .lb_wr_data_o(lb_wr_data),
      .lb_line_done_o(lb_line_done),
      .ctx_sym_valid_o(sym_valid),
      .genc_sym_ready_i(sym_ready),
      .ctx_sym_o(sym),
      .ctx_px_valid_o(px_valid),
      .pack_px_ready_i(px_ready),
      .ctx_px_count_o(px_count),
      .ctx_px_data_o(px_data),
      .pack_half_free_i(half_free),
      .ctx_half_claim_o(half_claim),
      .pack_line_done_i(line_done),
      .pack_line_raw_i(line_raw),
      .rate_near_req_o(near_req),
      .rate_near_parity_o(near_parity),
      .rate_near_ack_i(near_ack),
      .rate_near_i(near_value),
      .ctx_busy_o(busy)
  );

  // test plan of one frame
  typedef struct {
    int width;
    int height;
    int bits;
    int t1, t2, t3;
    int restart;
    string kind;
    int stall_percent;
    int land_percent;
  } frame_plan_t;

  frame_plan_t plan;
  int frame_number;
  int source[][];
  // three-component frames: the frame's MODE, and each component's plane
  int color_mode;
  int components;
  int planes[3][][];
  int near_of_line[];
  bit raw_of_line[];
  int cfg_t1, cfg_t2, cfg_t3;
  int forced_near;
  int rate_height;

  // model state, kept apart from the design
  state_t model;
  int model_above[3][];
  int model_above0[];
  int model_run_index[3];
  int model_comp;
  bit model_previous_raw;
  int model_band_lines;
  logic [59:0] expected_symbols[$];
  int expected_pixels[$];
  int expected_line_recon[];
  int checks;
  int lines_checked;
  longint cycles_total;
  longint pixels_total;
  int line_start_cycle;
  int cycle_count;

  // throughput: fixed stand-in latencies while measuring, the line period from one line start
  // to the next, and the last line up to its packer result
  bit measuring;
  int result_delay;
  int frame_start_cycle;
  int frame_end_cycle;
  int previous_start_cycle;
  int worst_period;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  function automatic int default_factor(input int bits);
    int maxval = (1 << bits) - 1;
    return (((maxval < 4095) ? maxval : 4095) + 128) >> 8;
  endfunction

  function automatic line_cfg_t line_cfg(input int line);
    line_cfg_t cfg;
    int f = default_factor(plan.bits);
    cfg.bits = plan.bits;
    cfg.near = near_of_line[line];
    cfg.t1   = (cfg_t1 != 0) ? cfg_t1 : f + 2;
    cfg.t2   = (cfg_t2 != 0) ? cfg_t2 : 4 * f + 3;
    cfg.t3   = (cfg_t3 != 0) ? cfg_t3 : 17 * f + 4;
    cfg.sw   = plan.width / LANES;
    return cfg;
  endfunction

  // ellipses of soft tissue and bone over a noisy field, as in a fluoroscopy frame
  function automatic real phantom_level(input int x, input int y, input int w, input int h);
    real ellipse[8][6] = '{
        '{0.0, 0.0, 0.92, 0.897, 0.0, 0.45},
        '{0.0, -0.02, 0.87, 0.858, 0.0, -0.15},
        '{0.22, 0.0, 0.31, 0.33, -18.0, -0.05},
        '{-0.22, 0.0, 0.41, 0.48, 18.0, -0.05},
        '{0.0, 0.35, 0.25, 0.42, 0.0, 0.08},
        '{0.0, 0.1, 0.046, 0.184, 0.0, 0.10},
        '{-0.08, -0.6, 0.046, 0.092, 0.0, 0.10},
        '{0.06, -0.6, 0.023, 0.184, 0.0, 0.10}
    };
    int period = (w < 2 * h) ? w : 2 * h;
    real ys = (real'(y) - h / 2.0) / (h / 2.0);
    real xs = (real'(x % period) - period / 2.0) / (period / 2.0);
    real level = 0.0;
    foreach (ellipse[e]) begin
      real theta = ellipse[e][4] * 3.14159265358979 / 180.0;
      real u = (xs - ellipse[e][0]) * $cos(theta) + (ys - ellipse[e][1]) * $sin(theta);
      real v = -(xs - ellipse[e][0]) * $sin(theta) + (ys - ellipse[e][1]) * $cos(theta);
      if ((u / ellipse[e][2]) ** 2 + (v / ellipse[e][3]) ** 2 <= 1.0) level += ellipse[e][5];
    end
    return level;
  endfunction

  // sum of twelve uniforms, about normal with unit deviation
  function automatic real about_normal();
    real sum = 0.0;
    repeat (12) sum += real'($urandom % 65536) / 65536.0;
    return sum - 6.0;
  endfunction

  // frames of each class
  task automatic make_frame();
    int maxval = (1 << plan.bits) - 1;
    int w = plan.width;
    real phantom_peak = 1e-9;
    if (plan.kind == "phantom") begin
      for (int y = 0; y < plan.height; y++) begin
        for (int x = 0; x < w; x++) begin
          real level = phantom_level(x, y, w, plan.height);
          if (level > phantom_peak) phantom_peak = level;
        end
      end
    end
    source = new[plan.height];
    for (int y = 0; y < plan.height; y++) begin
      source[y] = new[w];
      for (int x = 0; x < w; x++) begin
        int v;
        case (plan.kind)
          "noise": v = $urandom & maxval;
          "ramp": v = (x * 3 + y * 5 + ((($urandom % 8) == 0) ? 1 : 0)) & maxval;
          "flat": v = (y < plan.height / 2) ? maxval / 3 : 0;
          "text": begin
            // white strokes on black: errors of +MAXVAL wrap to small ones
            v = (((x / 3) % 5 == 1) && ((y / 2) % 3 != 0) && (x % 17 > 4)) ? maxval : 0;
          end
          "sparse": v = (($urandom % 40) == 0) ? ($urandom & maxval) : 100;
          "checker": v = ((x + y) % 2 == 0) ? maxval : 0;
          // one pixel cells at half scale: every pixel regular, all on one merged context
          "pixcheck": v = ((x + y) % 2 == 0) ? (1 << (plan.bits - 1)) : 0;
          "edge": v = (x == w - 1 || x == w - 2) ? maxval / 2 : 7;
          "phantom": begin
            real level = phantom_level(x, y, w, plan.height) / phantom_peak * 0.8 * maxval +
                maxval * 0.05 + about_normal() * maxval / 400.0;
            v = (level < 0.0) ? 0 : ((level > maxval) ? maxval : int'(level));
          end
          default: v = (($urandom % 3) == 0) ? ($urandom & maxval) : ((x + y) & maxval);
        endcase
        source[y][x] = v;
      end
    end
    // components 1 and 2: component 0 shifted, mirrored or with noise, so that the differences
    // are small, large, or reach past the sample range
    planes[0] = source;
    for (int c = 1; c < components; c++) begin
      int variant = rand_range(0, 3);
      int offset = int'(rand_range(0, maxval)) - maxval / 2;
      planes[c] = new[plan.height];
      for (int y = 0; y < plan.height; y++) begin
        planes[c][y] = new[w];
        for (int x = 0; x < w; x++) begin
          int v;
          case (variant)
            0: v = source[y][x] + offset + int'($urandom % 5) - 2;
            1: v = maxval - source[y][x];
            2: v = source[y][x] + ((chance(80)) ? 0 : int'($urandom % 64) - 32);
            default: v = $urandom & maxval;
          endcase
          planes[c][y][x] = (v < 0) ? 0 : ((v > maxval) ? maxval : v);
        end
      end
    end
    near_of_line = new[plan.height];
    raw_of_line  = new[plan.height * components];
    for (int y = 0; y < plan.height; y++) begin
      near_of_line[y] = chance(25) ? 0 : rand_range(0, 15);
      if (plan.kind == "text" && chance(50)) near_of_line[y] = 0;
      for (int c = 0; c < components; c++) raw_of_line[y*components+c] = chance(15);
      if ($value$plusargs("near=%d", forced_near)) begin
        near_of_line[y] = forced_near;
        for (int c = 0; c < components; c++) raw_of_line[y*components+c] = 0;
      end
    end
  endtask

  task automatic set_config();
    enc_cfg = '0;
    for (int p = 0; p < 2; p++) begin
      enc_cfg[p*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W] = plan.width;
      enc_cfg[p*ENC_CFG_W+EC_HEIGHT_LSB+:HEIGHT_W] = plan.height;
      enc_cfg[p*ENC_CFG_W+EC_BITS_LSB+:BITS_W] = plan.bits;
      enc_cfg[p*ENC_CFG_W+EC_T1_LSB+:THRESH_W] = cfg_t1;
      enc_cfg[p*ENC_CFG_W+EC_T2_LSB+:THRESH_W] = cfg_t2;
      enc_cfg[p*ENC_CFG_W+EC_T3_LSB+:THRESH_W] = cfg_t3;
      enc_cfg[p*ENC_CFG_W+EC_RESTART_LSB+:RESTART_W] = plan.restart;
`ifdef TB_COLOR
      enc_cfg[p*ENC_CFG_W+EC_MODE_LSB+:MODE_W] = MODE_W'(color_mode);
`endif
    end
    // the other copy carries garbage geometry to prove the parity select
    enc_cfg[(1-(frame_number%2))*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W] = 13'h1fff;
    enc_cfg[(1-(frame_number%2))*ENC_CFG_W+EC_BITS_LSB+:BITS_W]   = 5'd3;
  endtask

  // line buffer stand-in: two rows of each component; under the transform component 0's row of
  // the line and of the line above come beside each word of components 1 and 2
  int recon_rows[3][2][];
  int current_row[3];
  int stream_line;
  int stream_comp;
  int stream_word;
  bit streaming;
  bit row_above_known[3];

  task automatic drive_word();
    int sw = plan.width / LANES;
    int c = stream_comp;
    bit shift = (color_mode == 2) && (c != 0);
    for (int i = 0; i < 8; i++) begin
      int x = stream_word * 8 + i;
      lb_word_src[i*MAX_BITS+:MAX_BITS] <= planes[c][stream_line][x];
      lb_word_above[i*MAX_BITS+:MAX_BITS] <= row_above_known[c] ? recon_rows[c][1-current_row[c]][x] :
          ($urandom & 16'hffff);
      lb_word_cur0[i*MAX_BITS+:MAX_BITS] <= shift ? recon_rows[0][1-current_row[0]][x] : 0;
      lb_word_above0[i*MAX_BITS+:MAX_BITS] <= !shift ? 0 :
          (row_above_known[0] ? recon_rows[0][current_row[0]][x] : ($urandom & 16'hffff));
    end
    lb_word_last <= (stream_word == sw / 8 - 1);
  endtask

  // sinks with random stalls
  logic [59:0] got_symbol;
  int lines_left;
  int eol_seen_line;
  int eol_seen_comp;
  int done_delay;
  bit done_pending;
  int ack_delay;
  bit in_reset;

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      streaming <= 1'b0;
      lb_word_valid <= 1'b0;
    end else begin
      if (lb_line_start) begin
        if (lb_line_words !== plan.width / LANES / 8) fail("line start", "wrong word count");
        streaming <= 1'b1;
        stream_word = 0;
        lb_word_valid <= 1'b0;
      end else if (streaming) begin
        if (lb_word_valid && lb_word_ready) begin
          stream_word = stream_word + 1;
          lb_word_valid <= 1'b0;
          if (stream_word == plan.width / LANES / 8) streaming <= 1'b0;
        end
        if (streaming && stream_word < plan.width / LANES / 8 &&
            (!lb_word_valid || lb_word_ready) && chance(
                plan.land_percent
            )) begin
          drive_word();
          lb_word_valid <= 1'b1;
        end
      end
      if (lb_wr_en) begin
        for (int i = 0; i < 8; i++) begin
          if (lb_wr_mask[i])
            recon_rows[stream_comp][current_row[stream_comp]][lb_wr_word*8+i] =
                lb_wr_data[i*MAX_BITS+:MAX_BITS];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      sym_ready <= 1'b0;
      px_ready  <= 1'b0;
    end else begin
      sym_ready <= !chance(plan.stall_percent);
      px_ready  <= !chance(plan.stall_percent);
    end
  end

  // rate stand-in
  always @(posedge clk) begin
    near_ack <= 1'b0;
    if (rst_n && !in_reset && near_req && !near_ack) begin
      if (ack_delay == 0) begin
        near_ack   <= 1'b1;
        near_value <= near_of_line[stream_line];
        if (near_parity !== 1'(frame_number % 2)) fail("near request", "wrong parity");
        ack_delay = measuring ? 0 : rand_range(0, 6);
      end else begin
        ack_delay--;
      end
    end
  end

  // packer line results
  always @(posedge clk) begin
    line_done <= 1'b0;
    line_raw  <= 1'b0;
    if (rst_n && !in_reset && done_pending) begin
      if (done_delay == 0) begin
        line_done <= 1'b1;
        line_raw  <= raw_of_line[eol_seen_line*components+eol_seen_comp];
        done_pending = 0;
        frame_end_cycle = cycle_count + 1;
      end else begin
        done_delay--;
      end
    end
  end

  // symbol and pixel checks against the model
  task automatic expect_line(input int line, input int comp);
    line_cfg_t cfg = line_cfg(line);
    bit band;
    bit ctx_reset;
    int above[];
    int above0[];
    logic [59:0] head;
    logic [59:0] symbols[$];
    int recon[];
    // the band and NEAR of a stripe-line are those of its component 0
    if (comp == 0) begin
      band = (line == 0) || (plan.restart != 0 && model_band_lines >= plan.restart);
      if (band) model_band_lines = 1;
      else model_band_lines++;
    end else begin
      band = (model_band_lines == 1);
    end
    ctx_reset = band || model_previous_raw;
    above = new[cfg.sw];
    above0 = new[cfg.sw];
    for (int x = 0; x < cfg.sw; x++) begin
      above[x] = band ? planes[comp][line][0] : model_above[comp][x];
      above0[x] = band ? planes[0][line][0] : model_above0[x];
    end
    // RUNindex of each component; a reset clears all three
    model_run_index[model_comp] = model.run_index;
    if (ctx_reset) begin
      reset_state(model, cfg.bits, cfg.near);
      model_run_index = '{0, 0, 0};
    end
    model.run_index = model_run_index[comp];
    model_comp = comp;
    head = '0;
    head[59:57] = 3'(SYM_LINE);
    head[15:0] = 16'(frame_number);
    head[27:16] = 12'(line);
    head[31:28] = 4'(cfg.near);
    head[32] = band;
    head[33] = ctx_reset;
    head[49:34] = 16'(planes[comp][line][0]);
    head[50] = (line == plan.height - 1) && (comp == components - 1);
    head[52:51] = 2'(comp);
    head[54:53] = 2'(color_mode);
    expected_symbols.push_back(head);
    if (color_mode == 2 && comp != 0) begin
      code_line_xform(cfg, planes[comp][line], above, above0, model_above[0], model, symbols, recon);
    end else begin
      code_line(cfg, planes[comp][line], above, model, symbols, recon);
    end
    foreach (symbols[i]) expected_symbols.push_back(symbols[i]);
    expected_symbols.push_back({3'(SYM_EOL), 57'd0});
    foreach (recon[i]) expected_pixels.push_back(recon[i]);
    expected_line_recon = recon;
    if (comp == 0) model_above0 = model_above[0];
    model_above[comp] = recon;
    model_previous_raw = raw_of_line[line*components+comp];
  endtask

  function automatic string sym_text(input logic [59:0] s);
    return $sformatf("type %0d payload %h", s[59:57], s[56:0]);
  endfunction

  int symbol_index;
  int pixels_seen;
  int seen_merged;
  localparam logic [2:0] END_INTERRUPT_TYPE = 3'd6;
  int symbol_line;
  int symbol_comp;
  always @(posedge clk) begin
    if (rst_n && !in_reset && sym_valid && sym_ready) begin
      logic [59:0] want;
      logic [59:0] got;
      got = sym;
      // a merged symbol stands for the model's run end of remainder zero and its interruption
      if (sym[59:57] == END_INTERRUPT_TYPE) begin
        logic [59:0] end_want;
        end_want = pack_run_end(int'(sym[56:53]), 0);
        if (expected_symbols.size() == 0 || expected_symbols[0] !== end_want) begin
          fail("symbol", $sformatf(
               "frame %0d line %0d symbol %0d merged %s without a run end %s",
               frame_number,
               symbol_line,
               symbol_index,
               sym_text(
                   sym
               ),
               (expected_symbols.size() == 0) ? "" : sym_text(
                   expected_symbols[0]
               )
               ));
        end else begin
          void'(expected_symbols.pop_front());
          seen_merged++;
        end
        got[59:57] = 3'(SYM_INTERRUPT);
      end
      if (sym[59:57] == 3'(SYM_LINE)) begin
        symbol_line = sym[27:16];
        symbol_comp = sym[52:51];
        expect_line(symbol_line, symbol_comp);
      end
      if (expected_symbols.size() == 0) begin
        fail("symbol", $sformatf("unexpected %s", sym_text(sym)));
      end else begin
        want = expected_symbols.pop_front();
        if (got !== want) begin
          fail("symbol", $sformatf(
               "frame %0d line %0d symbol %0d got %s expected %s",
               frame_number,
               symbol_line,
               symbol_index,
               sym_text(
                   sym
               ),
               sym_text(
                   want
               )
               ));
        end
        checks++;
      end
      symbol_index++;
      if (sym[59:57] == 3'(SYM_LINE)) symbol_index = 0;
      if (sym[59:57] == 3'(SYM_EOL)) begin
        eol_seen_line = symbol_line;
        eol_seen_comp = symbol_comp;
        done_pending = 1;
        done_delay = measuring ? result_delay : rand_range(0, 12);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset && px_valid && px_ready) begin
      if (px_count < 1 || px_count > 8) fail("pixels", "count out of range");
      for (int i = 0; i < px_count; i++) begin
        int want;
        if (expected_pixels.size() == 0) begin
          fail("pixels", "more pixels than the model");
        end else begin
          want = expected_pixels.pop_front();
          if (px_data[i*MAX_BITS+:MAX_BITS] !== MAX_BITS'(want)) begin
            fail("pixels", $sformatf(
                 "line %0d x %0d got %0d expected %0d",
                 stream_line,
                 pixels_seen % (plan.width / LANES),
                 px_data[i*MAX_BITS+:MAX_BITS],
                 want
                 ));
          end
          checks++;
        end
        pixels_seen++;
      end
    end
  end

  // at the end of each line: the written row and the context store
  // probe of the store: bank b, row r sits in g_bank[b].u_ram at address r
  function automatic logic [43:0] stored_word(input int bank, input int row);
    case (bank)
      0: return u_dut.u_ctxmem.g_bank[0].u_ram.g_flops.u_flops.mem_q[row];
      1: return u_dut.u_ctxmem.g_bank[1].u_ram.g_flops.u_flops.mem_q[row];
      2: return u_dut.u_ctxmem.g_bank[2].u_ram.g_flops.u_flops.mem_q[row];
      3: return u_dut.u_ctxmem.g_bank[3].u_ram.g_flops.u_flops.mem_q[row];
      4: return u_dut.u_ctxmem.g_bank[4].u_ram.g_flops.u_flops.mem_q[row];
      5: return u_dut.u_ctxmem.g_bank[5].u_ram.g_flops.u_flops.mem_q[row];
      6: return u_dut.u_ctxmem.g_bank[6].u_ram.g_flops.u_flops.mem_q[row];
      7: return u_dut.u_ctxmem.g_bank[7].u_ram.g_flops.u_flops.mem_q[row];
      8: return u_dut.u_ctxmem.g_bank[8].u_ram.g_flops.u_flops.mem_q[row];
      default: return '0;
    endcase
  endfunction

  task automatic check_store();
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [43:0] word;
        int a, b, c, n;
        if (bank == 4 && row == 0) continue;
        if (u_dut.u_ctxmem.valid_q[row*BANKS+bank]) begin
          word = stored_word(bank, row);
        end else begin
          word = {7'd1, 8'd0, 8'd0, 21'(u_dut.u_ctxmem.init_a_q)};
        end
        a = word[20:0];
        b = $signed(word[28:21]);
        c = $signed(word[36:29]);
        n = word[43:37];
        if (a != model.regular[bank][row].a || b != model.regular[bank][row].b ||
            c != model.regular[bank][row].c || n != model.regular[bank][row].n) begin
          fail("context store", $sformatf(
               "bank %0d row %0d got %0d %0d %0d %0d expected %0d %0d %0d %0d",
               bank,
               row,
               a,
               b,
               c,
               n,
               model.regular[bank][row].a,
               model.regular[bank][row].b,
               model.regular[bank][row].c,
               model.regular[bank][row].n
               ));
        end
        checks++;
      end
    end
    for (int t = 0; t < 2; t++) begin
      if (u_dut.u_ctxmem.ri_a_q[t] != model.interrupt[t].a ||
          u_dut.u_ctxmem.ri_n_q[t] != model.interrupt[t].n ||
          u_dut.u_ctxmem.ri_nn_q[t] != model.interrupt[t].nn) begin
        fail("run interruption context", $sformatf("type %0d differs", t));
      end
    end
    if (u_dut.u_ctxmem.run_index_q != model.run_index) begin
      fail("run index", $sformatf(
           "got %0d expected %0d", u_dut.u_ctxmem.run_index_q, model.run_index));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !in_reset && lb_line_done) begin
      int sw;
      sw = plan.width / LANES;
      for (int x = 0; x < sw; x++) begin
        if (recon_rows[stream_comp][current_row[stream_comp]][x] != expected_line_recon[x]) begin
          fail("line buffer", $sformatf(
               "line %0d comp %0d x %0d got %0d expected %0d",
               stream_line,
               stream_comp,
               x,
               recon_rows[stream_comp][current_row[stream_comp]][x],
               expected_line_recon[x]
               ));
          break;
        end
      end
      check_store();
      cycles_total += cycle_count - line_start_cycle;
      pixels_total += sw;
      lines_checked++;
      current_row[stream_comp] = 1 - current_row[stream_comp];
      row_above_known[stream_comp] = 1;
      lines_left--;
    end
  end

  // presents the frame's lines one after another
  task automatic run_frame(input int stop_after);
    int sw = plan.width / LANES;
    cfg_t1 = (measuring || chance(50)) ? 0 : rand_range(1, 10);
    cfg_t2 = (cfg_t1 == 0) ? 0 : rand_range(cfg_t1, 40);
    cfg_t3 = (cfg_t1 == 0) ? 0 : rand_range(cfg_t2, 200);
    make_frame();
    set_config();
    if ($test$plusargs("verbose")) begin
      $display("NOTE frame %0d %s W=%0d H=%0d B=%0d restart=%0d stall=%0d land=%0d t=%0d,%0d,%0d",
               frame_number, plan.kind, plan.width, plan.height, plan.bits, plan.restart,
               plan.stall_percent, plan.land_percent, cfg_t1, cfg_t2, cfg_t3);
      foreach (near_of_line[y])
      $display("NOTE   line %0d near %0d raw %0d", y, near_of_line[y], raw_of_line[y]);
    end
    for (int c = 0; c < 3; c++) begin
      recon_rows[c][0] = new[sw];
      recon_rows[c][1] = new[sw];
      row_above_known[c] = 0;
    end
    model_previous_raw = 0;
    model_band_lines = 0;
    cycles_total = 0;
    pixels_total = 0;
    worst_period = 0;
    for (int cl = 0; cl < plan.height * components; cl++) begin
      int y = cl / components;
      int c = cl % components;
      stream_line = y;
      stream_comp = c;
      lb_line_frame <= frame_number;
      lb_line_num   <= y;
      lb_line_comp  <= 2'(c);
      lb_line_last  <= (y == plan.height - 1) && (c == components - 1);
      if (!measuring) repeat (rand_range(0, 3)) @(posedge clk);
      lb_line_valid <= 1'b1;
      @(posedge clk iff lb_line_start);
      line_start_cycle = cycle_count;
      if (cl == 0) frame_start_cycle = cycle_count;
      else if (cycle_count - previous_start_cycle > worst_period)
        worst_period = cycle_count - previous_start_cycle;
      previous_start_cycle = cycle_count;
      lb_line_valid <= 1'b0;
      lines_left = 1;
      if (stop_after == y && c == 0) begin
        // reset in mid-line
        repeat (rand_range(5, 200)) @(posedge clk);
        return;
      end
      fork
        begin
          wait (lines_left == 0);
        end
        begin
          repeat (200000) @(posedge clk);
          fail("watchdog", $sformatf("line %0d did not finish", y));
        end
      join_any
      disable fork;
    end
    // the last line ends with its packer result
    while (done_pending || line_done) @(posedge clk);
    if (frame_end_cycle - previous_start_cycle > worst_period)
      worst_period = frame_end_cycle - previous_start_cycle;
    repeat (20) @(posedge clk);
    if (expected_symbols.size() != 0) fail("symbols", "missing symbols at frame end");
    if (expected_pixels.size() != 0) fail("pixels", "missing pixels at frame end");
  endtask

  task automatic hard_reset();
    in_reset = 1;
    #2 rst_n = 1'b0;
    lb_line_valid <= 1'b0;
    expected_symbols.delete();
    expected_pixels.delete();
    done_pending = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    in_reset = 0;
  endtask

  task automatic report_frame();
    if (pixels_total > 0) begin
      string near_text = (forced_near >= 0) ? $sformatf("%0d", forced_near) : "mixed";
      $display("NOTE rate %-7s B=%0d SW=%0d NEAR %s: %0d lines, cycles a pixel %0.3f %s, %0.3f %s, %0.3f %s",
               plan.kind, plan.bits, plan.width / LANES, near_text, plan.height,
               real'(cycles_total) / real'(pixels_total), "line start to line done",
               real'(frame_end_cycle - frame_start_cycle) / real'(pixels_total), "with line overhead",
               real'(worst_period) / real'(plan.width / LANES), "worst line");
    end
  endtask

  // corner cases the run must reach, counted on the design's own signals
  int seen_halving_forward;
  int seen_write_forward;
  int seen_reduction;
  int seen_ri_reduction[2];
  int seen_line_end_run;
  int seen_interrupt[2];
  int seen_raw_reset;
  int seen_long_run;
  int seen_keep;
  int seen_short;
  int seen_double_pop;
  int seen_back_to_back;
  int seen_first_step_end;
  int seen_late_result;
  int seen_late_raw;

  always @(posedge clk) begin
    if (rst_n && u_dut.advance) begin
      if (u_dut.u_loop.l_regular && u_dut.u_loop.hit_u && u_dut.u_loop.u_ctx_q[43:37] == 7'd64)
        seen_halving_forward++;
      if (u_dut.u_loop.l_regular && u_dut.u_loop.hit_w && !u_dut.u_loop.hit_u) seen_write_forward++;
      if (u_dut.u_loop.u_valid_q && u_dut.u_loop.u_err_scaled_q != u_dut.u_loop.u_fwd.err_reduced)
        seen_reduction++;
      if (u_dut.u_run.emit_interrupt && !u_dut.u_run.emit_merged && u_dut.u_run.u_quot.raise)
        seen_ri_reduction[0]++;
      if (u_dut.u_run.emit_interrupt && !u_dut.u_run.emit_merged && u_dut.u_run.u_quot.lower)
        seen_ri_reduction[1]++;
      if (u_dut.run_eol) seen_line_end_run++;
      if (u_dut.run_sym_valid && u_dut.run_sym[59:57] == 3'd4) seen_interrupt[u_dut.run_sym[52]]++;
      if (u_dut.run_sym_valid && u_dut.run_sym[59:57] == 3'd2 && u_dut.run_sym[3:0] == 4'd8)
        seen_long_run++;
      if (u_dut.run_taken && u_dut.run_keep) seen_keep++;
      if (u_dut.run_taken && u_dut.run_stopped && !u_dut.run_keep) seen_short++;
      if (u_dut.u_walk.pop_count == 2'd2) seen_double_pop++;
      if (u_dut.run_taken && u_dut.u_run.emit_interrupt) seen_back_to_back++;
      if (u_dut.run_taken && u_dut.run_eol) seen_first_step_end++;
    end
    if (rst_n && line_done && line_raw) seen_raw_reset++;
    if (rst_n && line_done && u_dut.u_seq.seq_q == 3'd1) seen_late_result++;
    if (rst_n && line_done && line_raw && u_dut.u_seq.seq_q == 3'd1) seen_late_raw++;
  end

  task automatic report_coverage();
    $display("NOTE halving forwarded %0d, write forwarded %0d, reductions %0d, line-end runs %0d",
             seen_halving_forward, seen_write_forward, seen_reduction, seen_line_end_run);
    $display("NOTE interruptions %0d and %0d, runs of 8 or more segments %0d, raw resets %0d",
             seen_interrupt[0], seen_interrupt[1], seen_long_run, seen_raw_reset);
    if (seen_halving_forward == 0) fail("coverage", "no halving on a forwarded context");
    if (seen_write_forward == 0) fail("coverage", "no forward from the write register");
    if (seen_reduction == 0) fail("coverage", "no modulo reduction");
    $display("NOTE interruption errors reduced up %0d, down %0d", seen_ri_reduction[0],
             seen_ri_reduction[1]);
    if (seen_ri_reduction[0] == 0 || seen_ri_reduction[1] == 0)
      fail("coverage", "an interruption error reduction missing");
    if (seen_line_end_run == 0) fail("coverage", "no run to the stripe edge");
    if (seen_interrupt[0] == 0 || seen_interrupt[1] == 0)
      fail("coverage", "an interruption type missing");
    if (seen_long_run == 0) fail("coverage", "no run of eight segments");
    if (seen_raw_reset == 0) fail("coverage", "no reset after a raw line");
    $display("NOTE runs stopped at the first pixel %0d, within the first word %0d, two words left %0d",
             seen_keep, seen_short, seen_double_pop);
    $display("NOTE runs started beside the last symbol of the previous one %0d, ended in the first step %0d",
             seen_back_to_back, seen_first_step_end);
    if (seen_keep == 0) fail("coverage", "no run stopped at its first pixel");
    if (seen_short == 0) fail("coverage", "no run stopped within its first word");
    if (seen_double_pop == 0) fail("coverage", "no run that left two words");
    if (seen_back_to_back == 0) fail("coverage", "no run started beside the previous one's last symbol");
    if (seen_first_step_end == 0) fail("coverage", "no run reaching the line end in its first step");
    $display("NOTE line results after the next line started %0d, of them raw %0d", seen_late_result,
             seen_late_raw);
    if (seen_late_result == 0) fail("coverage", "no line result after the next line started");
    if (seen_late_raw == 0) fail("coverage", "no raw result after the next line started");
    $display("NOTE run ends merged with their interruption pixel %0d", seen_merged);
    if (seen_merged == 0) fail("coverage", "no run end merged with its interruption pixel");
  endtask

  static string kinds[] = '{
      "noise", "ramp", "flat", "text", "sparse", "checker", "edge", "mixed", "phantom", "pixcheck"
  };
  int seed_errors;

  initial begin
    test_name = "fb_ctx";
    checks = 0;
    lines_checked = 0;
    cycle_count = 0;
    in_reset = 0;
    lb_line_valid = 0;
    lb_line_frame = 0;
    lb_line_num = 0;
    lb_line_last = 0;
    lb_word_src = '0;
    lb_word_above = '0;
    lb_word_last = 0;
    half_free = 1'b1;
    near_value = 0;
    ack_delay = 0;
    done_pending = 0;
    frame_number = 0;
    enc_cfg = '0;
    lb_line_comp = '0;
    lb_word_cur0 = '0;
    lb_word_above0 = '0;
    current_row = '{0, 0, 0};
    model_comp = 0;
    model_run_index = '{0, 0, 0};
`ifdef TB_COLOR
    if (!$value$plusargs("mode=%d", color_mode)) color_mode = 2;
    components = 3;
`else
    color_mode = 0;
    components = 1;
`endif
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // every class at full width, no stalls, to measure the rate
    if (!$value$plusargs("result_delay=%d", result_delay)) result_delay = 8;
    if (!$value$plusargs("near=%d", forced_near)) forced_near = -1;
    measuring = 1;
    foreach (kinds[k]) begin
      plan.width = 480;
      if (!$value$plusargs("rate_height=%d", rate_height)) rate_height = 16;
      plan.height = rate_height;
      plan.bits   = (k % 3 == 0) ? 8 : ((k % 3 == 1) ? 12 : 16);
      if (kinds[k] == "phantom" || kinds[k] == "pixcheck") plan.bits = 12;
      if (plan.bits > MAX_BITS) plan.bits = MAX_BITS;
      plan.restart = 16;
      plan.kind = kinds[k];
      plan.stall_percent = 0;
      plan.land_percent = 100;
      run_frame(-1);
      report_frame();
      frame_number++;
    end

    // random geometry, depths, thresholds, bands, stalls and late words
    measuring = 0;
    for (int f = 0; f < ($test$plusargs("rate_only") ? 0 : 40); f++) begin
      plan.width = 8 * rand_range(1, 60);
      if (chance(20)) plan.width = 8;
      plan.height = rand_range(2, 7);
      plan.bits = chance(30) ? 8 : rand_range(8, MAX_BITS);
      plan.restart = chance(30) ? 0 : rand_range(1, 4);
      plan.kind = kinds[rand_range(0, kinds.size()-1)];
      plan.stall_percent = chance(50) ? 0 : rand_range(5, 60);
      plan.land_percent = chance(50) ? 100 : rand_range(10, 90);
      if (f == 20) begin
        // reset in mid-line, then a clean frame from line 0
        run_frame(rand_range(0, plan.height - 1));
        hard_reset();
        current_row = '{0, 0, 0};
      end else begin
        run_frame(-1);
      end
      frame_number++;
    end

    if (!$test$plusargs("rate_only")) report_coverage();
    report_result($sformatf("(%0d checks, %0d lines)", checks, lines_checked));
    $finish;
  end

endmodule
