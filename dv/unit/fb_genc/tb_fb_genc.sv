module tb_fb_genc;

  import fb_tb_pkg::*;

  parameter int LANES = 8;
  parameter int MAX_BITS = 16;
  parameter int ADDR_W = 32;
  parameter int SYMBOLS = 40000;

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"

  localparam int J_TABLE[32] = '{
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      2,
      2,
      2,
      2,
      3,
      3,
      3,
      3,
      4,
      4,
      5,
      5,
      6,
      6,
      7,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15
  };

  logic clk = 1'b0;
  // starts high so that the reset at time 0 is an edge
  logic rst_n = 1'b1;
  bit reset_released = 1'b0;
  logic [2*ENC_CFG_W-1:0] enc_cfg = '0;
  logic sym_valid = 1'b0;
  logic sym_ready;
  logic [SYM_W-1:0] sym = '0;
  logic tok_valid;
  logic tok_ready = 1'b0;
  logic [SYM_TYPE_W-1:0] tok_type;
  logic [TOKEN_W-1:0] tok_bits;
  logic [TOKEN_LEN_W-1:0] tok_len;
  logic [SYM_PAYLOAD_W-1:0] tok_line;
  logic busy;

  always #5 clk = ~clk;

  // cycle watchdog: a design that hangs fails the test
  initial begin
    repeat (5000000) @(posedge clk);
    fail("watchdog", "no result within the cycle limit");
    report_result("");
    $finish;
  end

  fb_genc #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enc_cfg_i(enc_cfg),
      .ctx_sym_valid_i(sym_valid),
      .genc_sym_ready_o(sym_ready),
      .ctx_sym_i(sym),
      .genc_tok_valid_o(tok_valid),
      .pack_tok_ready_i(tok_ready),
      .genc_tok_type_o(tok_type),
      .genc_tok_bits_o(tok_bits),
      .genc_tok_len_o(tok_len),
      .genc_tok_line_o(tok_line),
      .genc_busy_o(busy)
  );


  // expected tokens as bit strings, first bit first
  typedef struct {
    logic [SYM_TYPE_W-1:0] kind;
    bit code[$];
    logic [SYM_PAYLOAD_W-1:0] line;
  } token_t;

  token_t expected[$];
  int tokens_checked = 0;
  int escapes = 0;
  int merged = 0;
  int max_len = 0;

  // reference coding steps, written from the coding rules
  function automatic int ref_range(input int bits, input int near);
    int maxval = (1 << bits) - 1;
    return (maxval + 2 * near) / (2 * near + 1) + 1;
  endfunction

  function automatic int ref_qbpp(input int range);
    int q = 0;
    while ((1 << q) < range) q++;
    return q;
  endfunction

  function automatic int ref_k(input longint n, input longint a);
    int k = 0;
    while ((n << k) < a) k++;
    return k;
  endfunction

  function automatic void put_bits(ref bit code[$], input longint value, input int count);
    for (int i = count - 1; i >= 0; i--) code.push_back(bit'((value >> i) & 1));
  endfunction

  function automatic int ref_golomb(ref bit code[$], input longint value, input int k,
                                    input int limit, input int qbpp);
    longint high = value >> k;
    if (high < limit - qbpp - 1) begin
      for (int i = 0; i < high; i++) code.push_back(1'b0);
      code.push_back(1'b1);
      put_bits(code, value, k);
      return 0;
    end else begin
      for (int i = 0; i < limit - qbpp - 1; i++) code.push_back(1'b0);
      code.push_back(1'b1);
      put_bits(code, value - 1, qbpp);
      return 1;
    end
  endfunction

  // symbol builders
  int cur_bits;
  int cur_near;
  int cur_range;
  int cur_qbpp;
  int cur_limit;
  logic [SYM_W-1:0] queue_sym[$];

  function automatic logic [SYM_W-1:0] make_sym(input logic [SYM_TYPE_W-1:0] kind,
                                                input logic [SYM_PAYLOAD_W-1:0] payload);
    logic [SYM_W-1:0] s = '0;
    s[SYM_TYPE_LSB+:SYM_TYPE_W] = kind;
    s[SYM_PAYLOAD_W-1:0] = payload;
    return s;
  endfunction

  task automatic add_line(input int frame, input int line);
    logic [SYM_PAYLOAD_W-1:0] p = '0;
    token_t t;
    int parity = frame & 1;
    cur_bits = enc_cfg[parity*ENC_CFG_W+EC_BITS_LSB+:BITS_W];
    cur_near = chance(40) ? 0 : rand_range(0, 15);
    cur_range = ref_range(cur_bits, cur_near);
    cur_qbpp = ref_qbpp(cur_range);
    cur_limit = 2 * (cur_bits + ((cur_bits > 8) ? cur_bits : 8));
    p[SYM_FRAME_LSB+:FRAME_W] = frame[FRAME_W-1:0];
    p[SYM_LINE_LSB+:LINE_W] = line[LINE_W-1:0];
    p[SYM_NEAR_LSB+:NEAR_W] = cur_near[NEAR_W-1:0];
    p[SYM_BAND_BIT] = chance(20);
    p[SYM_CTXRST_BIT] = chance(20);
    p[SYM_P0_LSB+:16] = 16'($urandom);
    p[SYM_LAST_BIT] = chance(10);
    // a color component-line is coded as a grayscale line, and its component and mode ride along
    p[SYM_MODE_LSB+:MODE_W] = MODE_W'(rand_range(0, 2));
    if (p[SYM_MODE_LSB+:MODE_W] != MODE_GRAY) p[SYM_COMP_LSB+:COMP_W] = COMP_W'(rand_range(0, 2));
    queue_sym.push_back(make_sym(SYM_LINE, p));
    t.kind = SYM_LINE;
    t.line = p;
    expected.push_back(t);
  endtask

  task automatic add_eol();
    token_t t;
    queue_sym.push_back(make_sym(SYM_EOL, '0));
    t.kind = SYM_EOL;
    t.line = '0;
    expected.push_back(t);
  endtask

  // an error value of the reduced range, often small, sometimes at the edges
  function automatic int pick_error();
    int low = -(cur_range / 2);
    int high = (cur_range + 1) / 2 - 1;
    int pick = $urandom % 10;
    if (pick == 0) return low;
    if (pick == 1) return high;
    if (pick < 5) return int'(rand_range(0, high - low)) + low;
    return int'(rand_range(0, 16)) - 8;
  endfunction

  function automatic int pick_a(input int n, input int bias_extra);
    longint a_max = longint'(n) << cur_qbpp;
    int a_pick;
    if (chance(30)) return int'(rand_range(1, 4));
    a_pick = int'(rand_range(1, (a_max > 2000000) ? 2000000 : int'(a_max)));
    if (a_pick + bias_extra > a_max) a_pick = int'(a_max) - bias_extra;
    if (a_pick < 1) a_pick = 1;
    return a_pick;
  endfunction

  task automatic add_regular();
    logic [SYM_PAYLOAD_W-1:0] p = '0;
    token_t t;
    int e = pick_error();
    int n = rand_range(1, 64);
    int a = pick_a(n, 0);
    int b = chance(80) ? -int'(rand_range(0, n - 1)) : int'(rand_range(0, 255)) - 128;
    int k = ref_k(n, a);
    int m;
    if (cur_near == 0 && k == 0 && 2 * b <= -n) m = (e >= 0) ? 2 * e + 1 : -2 * (e + 1);
    else m = (e >= 0) ? 2 * e : -2 * e - 1;
    p[SYM_ERR_LSB+:ERR_W] = e[ERR_W-1:0];
    p[SYM_A_LSB+:CTX_A_W] = a[CTX_A_W-1:0];
    p[SYM_N_LSB+:CTX_N_W] = n[CTX_N_W-1:0];
    p[SYM_B_LSB+:CTX_B_W] = b[CTX_B_W-1:0];
    queue_sym.push_back(make_sym(SYM_REGULAR, p));
    t.kind = SYM_REGULAR;
    t.line = '0;
    escapes += ref_golomb(t.code, m, k, cur_limit, cur_qbpp);
    expected.push_back(t);
  endtask

  task automatic add_interrupt();
    logic [SYM_PAYLOAD_W-1:0] p = '0;
    token_t t;
    int ritype = $urandom % 2;
    int e = pick_error();
    int n = rand_range(1, 64);
    int a = pick_a(n, ritype ? n / 2 : 0);
    int nn = rand_range(0, n);
    int j = J_TABLE[$urandom%32];
    int temp = ritype ? a + n / 2 : a;
    int k = ref_k(n, temp);
    int map_bit;
    int em;
    if (ritype && e == 0) e = 1;
    map_bit = ((k == 0 && e > 0 && 2 * nn < n) || (e < 0 && (2 * nn >= n || k != 0))) ? 1 : 0;
    em = 2 * ((e < 0) ? -e : e) - ritype - map_bit;
    p[SYM_ERR_LSB+:ERR_W] = e[ERR_W-1:0];
    p[SYM_A_LSB+:CTX_A_W] = a[CTX_A_W-1:0];
    p[SYM_N_LSB+:CTX_N_W] = n[CTX_N_W-1:0];
    p[SYM_NN_LSB+:CTX_N_W] = nn[CTX_N_W-1:0];
    p[SYM_RITYPE_BIT] = ritype[0];
    p[SYM_J_LSB+:RUN_J_W] = j[RUN_J_W-1:0];
    // half of them carry the run end of remainder zero ahead: a zero and J zero bits
    t.kind = chance(50) ? SYM_END_INTERRUPT : SYM_INTERRUPT;
    queue_sym.push_back(make_sym(t.kind, p));
    t.line = '0;
    if (t.kind == SYM_END_INTERRUPT) begin
      t.code.push_back(1'b0);
      put_bits(t.code, 0, j);
      merged++;
    end
    escapes += ref_golomb(t.code, em, k, cur_limit - j - 1, cur_qbpp);
    expected.push_back(t);
  endtask

  task automatic add_run_ones();
    logic [SYM_PAYLOAD_W-1:0] p = '0;
    token_t t;
    int ones = rand_range(1, 8);
    p[SYM_ONES_LSB+:SYM_ONES_W] = ones[SYM_ONES_W-1:0];
    queue_sym.push_back(make_sym(SYM_RUN_ONES, p));
    t.kind = SYM_RUN_ONES;
    t.line = '0;
    for (int i = 0; i < ones; i++) t.code.push_back(1'b1);
    expected.push_back(t);
  endtask

  task automatic add_run_end();
    logic [SYM_PAYLOAD_W-1:0] p = '0;
    token_t t;
    int j = J_TABLE[$urandom%32];
    int remainder = (j == 0) ? 0 : int'($urandom % (1 << j));
    p[SYM_REM_LSB+:SYM_REM_W] = remainder[SYM_REM_W-1:0];
    p[SYM_J_LSB+:RUN_J_W] = j[RUN_J_W-1:0];
    queue_sym.push_back(make_sym(SYM_RUN_END, p));
    t.kind = SYM_RUN_END;
    t.line = '0;
    t.code.push_back(1'b0);
    put_bits(t.code, remainder, j);
    expected.push_back(t);
  endtask

  // with a sink that never stalls, every symbol offered is taken at once
  int full_rate_cycles = 0;
  int full_rate_refusals = 0;
  int full_rate_since = 0;

  always @(posedge clk) begin
    if (rst_n && stall_percent == 0) begin
      full_rate_since++;
      if (full_rate_since > 8 && sym_valid) begin
        full_rate_cycles++;
        if (!sym_ready) full_rate_refusals++;
      end
    end
  end

  // driver with random gaps
  int stall_percent = 20;
  int gap_percent = 20;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sym_valid && sym_ready) begin
        sym_valid <= 1'b0;
      end
      if ((!sym_valid || sym_ready) && queue_sym.size() != 0 && !chance(gap_percent)) begin
        sym <= queue_sym.pop_front();
        sym_valid <= 1'b1;
      end
      tok_ready <= !chance(stall_percent);
    end
  end

  // monitor
  always @(posedge clk) begin
    if (rst_n && tok_valid && tok_ready) begin
      token_t t;
      if (expected.size() == 0) begin
        fail("genc", "token without a symbol");
      end else begin
        t = expected.pop_front();
        tokens_checked++;
        if (tok_type !== t.kind) begin
          fail("genc", $sformatf("token %0d type %0d expected %0d", tokens_checked, tok_type, t.kind
               ));
        end else if (t.kind == SYM_LINE) begin
          if (tok_line !== t.line)
            fail("genc", $sformatf("token %0d line descriptor differs", tokens_checked));
          if (tok_len !== 0)
            fail("genc", $sformatf(
                 "token %0d line descriptor has length %0d", tokens_checked, tok_len));
        end else begin
          logic [TOKEN_W-1:0] want;
          want = '0;
          foreach (t.code[i]) want = {want[TOKEN_W-2:0], t.code[i]};
          if (t.code.size() > max_len) max_len = t.code.size();
          if (tok_len !== t.code.size() || tok_bits !== want) begin
            fail("genc", $sformatf(
                 "token %0d type %0d: got %0d bits %h expected %0d bits %h",
                 tokens_checked,
                 t.kind,
                 tok_len,
                 tok_bits,
                 t.code.size(),
                 want
                 ));
          end
        end
      end
    end
  end

  initial begin
    int frame;
    int line;
    int sent;
    int pixels;
    frame = 0;
    line = 0;
    sent = 0;
    rst_n = 1'b0;
    test_name = $sformatf("fb_genc MAX_BITS=%0d", MAX_BITS);
    // copy 0 and copy 1 carry different depths
    enc_cfg[0*ENC_CFG_W+EC_BITS_LSB+:BITS_W] = BITS_W'(MAX_BITS);
    enc_cfg[1*ENC_CFG_W+EC_BITS_LSB+:BITS_W] = BITS_W'(8);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_released <= 1'b1;

    while (sent < SYMBOLS) begin
      pixels = rand_range(1, 60);
      if (chance(30)) frame++;
      if (chance(10)) begin
        // the pipeline empties before a copy changes under its lines
        wait (queue_sym.size() == 0 && expected.size() == 0);
        @(posedge clk);
        enc_cfg[(frame&1)*ENC_CFG_W+EC_BITS_LSB+:BITS_W] = BITS_W'(rand_range(8, MAX_BITS));
      end
      add_line(frame, line);
      line++;
      for (int i = 0; i < pixels; i++) begin
        case ($urandom % 8)
          0: add_run_ones();
          1: add_run_end();
          2, 3: add_interrupt();
          default: add_regular();
        endcase
      end
      add_eol();
      sent += pixels + 2;
      if (sent > SYMBOLS / 2) begin
        stall_percent = 0;
        gap_percent   = 0;
      end
      while (queue_sym.size() > 64) @(posedge clk);
    end

    fork
      wait (expected.size() == 0);
      repeat (200000) @(posedge clk);
    join_any
    disable fork;
    repeat (5) @(posedge clk);
    if (expected.size() != 0) fail("genc", $sformatf("%0d tokens never came", expected.size()));
    if (busy) fail("genc", "busy after the last token");
    if (escapes == 0) fail("genc", "no escape code exercised");
    if (merged == 0) fail("genc", "no merged run end exercised");
    if (full_rate_cycles < 1000 || full_rate_refusals != 0) begin
      fail("genc", $sformatf(
           "%0d of %0d symbols refused at full rate", full_rate_refusals, full_rate_cycles));
    end
    report_result($sformatf(
                  "%0d tokens, %0d escapes, longest %0d bits", tokens_checked, escapes, max_len));
    $finish;
  end

endmodule
