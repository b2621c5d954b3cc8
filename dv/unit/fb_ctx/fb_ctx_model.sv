// sequential reference of the encoder loop, written from the bitstream rules
package fb_ctx_model_pkg;

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int RESET = 64;

  typedef struct {
    int a;
    int b;
    int c;
    int n;
  } context_t;

  typedef struct {
    int a;
    int n;
    int nn;
  } ri_context_t;

  typedef struct {
    context_t regular[BANKS][ROWS];
    ri_context_t interrupt[2];
    int run_index;
    int init_a;
  } state_t;

  typedef enum int {
    SYM_LINE = 0,
    SYM_REGULAR = 1,
    SYM_RUN_ONES = 2,
    SYM_RUN_END = 3,
    SYM_INTERRUPT = 4,
    SYM_EOL = 5
  } sym_type_t;

  typedef struct {
    int bits;
    int near;
    int t1;
    int t2;
    int t3;
    int sw;
  } line_cfg_t;

  const
  int
  J_TABLE[32] = '{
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

  function automatic int range_of(input int bits, input int near);
    int maxval = (1 << bits) - 1;
    return (maxval + 2 * near) / (2 * near + 1) + 1;
  endfunction

  function automatic void reset_state(ref state_t st, input int bits, input int near);
    int range = range_of(bits, near);
    st.init_a = ((range + 32) >> 6) > 2 ? ((range + 32) >> 6) : 2;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        st.regular[bank][row].a = st.init_a;
        st.regular[bank][row].b = 0;
        st.regular[bank][row].c = 0;
        st.regular[bank][row].n = 1;
      end
    end
    for (int t = 0; t < 2; t++) begin
      st.interrupt[t].a  = st.init_a;
      st.interrupt[t].n  = 1;
      st.interrupt[t].nn = 0;
    end
    st.run_index = 0;
  endfunction

  function automatic int quantize_gradient(input int d, input line_cfg_t cfg);
    if (d >= -cfg.near && d <= cfg.near) return 0;
    if (d <= -cfg.t3) return -4;
    if (d <= -cfg.t2) return -3;
    if (d <= -cfg.t1) return -2;
    if (d < 0) return -1;
    if (d < cfg.t1) return 1;
    if (d < cfg.t2) return 2;
    if (d < cfg.t3) return 3;
    return 4;
  endfunction

  function automatic int abs_of(input int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic int golomb_k(input longint a, input int n);
    int k = 0;
    while ((longint'(n) << k) < a) k++;
    return k;
  endfunction

  // quantize by NEAR with a true division, as the rules state it
  function automatic int quantize_error(input int e, input int near);
    if (near == 0) return e;
    if (e > 0) return (e + near) / (2 * near + 1);
    return -((near - e) / (2 * near + 1));
  endfunction

  function automatic int reduce_error(input int e, input int range);
    if (e < 0) e = e + range;
    if (e >= (range + 1) / 2) e = e - range;
    return e;
  endfunction

  function automatic int reconstruct(input int px, input int sign, input int q, input int near,
                                     input int maxval);
    int rx = px + sign * q * (2 * near + 1);
    if (rx < 0) rx = 0;
    if (rx > maxval) rx = maxval;
    return rx;
  endfunction

  function automatic logic [59:0] pack_regular(input int err, input context_t cx);
    logic [59:0] s = '0;
    s[59:57] = 3'(SYM_REGULAR);
    s[16:0]  = 17'(err);
    s[37:17] = 21'(cx.a);
    s[44:38] = 7'(cx.n);
    s[52:45] = 8'(cx.b);
    return s;
  endfunction

  function automatic logic [59:0] pack_interrupt(input int err, input ri_context_t cx,
                                                 input int ritype, input int j);
    logic [59:0] s = '0;
    s[59:57] = 3'(SYM_INTERRUPT);
    s[16:0] = 17'(err);
    s[37:17] = 21'(cx.a);
    s[44:38] = 7'(cx.n);
    s[51:45] = 7'(cx.nn);
    s[52] = 1'(ritype);
    s[56:53] = 4'(j);
    return s;
  endfunction

  function automatic logic [59:0] pack_ones(input int count);
    logic [59:0] s = '0;
    s[59:57] = 3'(SYM_RUN_ONES);
    s[3:0]   = 4'(count);
    return s;
  endfunction

  function automatic logic [59:0] pack_run_end(input int j, input int remainder);
    logic [59:0] s = '0;
    s[59:57] = 3'(SYM_RUN_END);
    s[14:0]  = 15'(remainder);
    s[56:53] = 4'(j);
    return s;
  endfunction

  // one stripe-line: pixel symbols and reconstruction, contexts updated in place
  function automatic void code_line(input line_cfg_t cfg, input int source[], input int above[],
                                    ref state_t st, ref logic [59:0] symbols[$], ref int recon[]);
    int maxval = (1 << cfg.bits) - 1;
    int range = range_of(cfg.bits, cfg.near);
    int m = 2 * cfg.near + 1;
    int x = 0;
    recon = new[cfg.sw];
    while (x < cfg.sw) begin
      int ra, rb, rc, rd, q1, q2, q3, sign, bank, row;
      rb = above[x];
      rc = (x == 0) ? rb : above[x-1];
      rd = (x == cfg.sw - 1) ? rb : above[x+1];
      ra = (x == 0) ? rb : recon[x-1];
      q1 = quantize_gradient(rd - rb, cfg);
      q2 = quantize_gradient(rb - rc, cfg);
      q3 = quantize_gradient(rc - ra, cfg);
      if (q1 == 0 && q2 == 0 && q3 == 0) begin
        // run mode
        int run_value = ra;
        int count = 0;
        int ones = 0;
        while (x < cfg.sw && abs_of(
            source[x] - run_value
        ) <= cfg.near) begin
          recon[x] = run_value;
          count++;
          x++;
        end
        while (count >= (1 << J_TABLE[st.run_index])) begin
          count -= (1 << J_TABLE[st.run_index]);
          ones++;
          if (st.run_index < 31) st.run_index++;
        end
        if (x == cfg.sw) break;
        while (ones > 0) begin
          int chunk = (ones > 8) ? 8 : ones;
          symbols.push_back(pack_ones(chunk));
          ones -= chunk;
        end
        symbols.push_back(pack_run_end(J_TABLE[st.run_index], count));
        begin
          // run interruption pixel
          int ritype, px, e, q, rx, k, map, em, temp;
          ri_context_t cx;
          rb = above[x];
          ra = run_value;
          ritype = (abs_of(ra - rb) <= cfg.near) ? 1 : 0;
          px = ritype ? ra : rb;
          sign = 1;
          e = source[x] - px;
          if (ritype == 0 && ra > rb) begin
            e = -e;
            sign = -1;
          end
          q = quantize_error(e, cfg.near);
          rx = reconstruct(px, sign, q, cfg.near, maxval);
          recon[x] = rx;
          q = reduce_error(q, range);
          cx = st.interrupt[ritype];
          symbols.push_back(pack_interrupt(q, cx, ritype, J_TABLE[st.run_index]));
          temp = ritype ? cx.a + (cx.n >> 1) : cx.a;
          k = golomb_k(temp, cx.n);
          map = ((k == 0 && q > 0 && 2 * cx.nn < cx.n) ||
                 (q < 0 && (2 * cx.nn >= cx.n || k != 0))) ? 1 : 0;
          em = 2 * abs_of(q) - ritype - map;
          if (q < 0) cx.nn++;
          cx.a = cx.a + ((em + 1 - ritype) >>> 1);
          if (cx.n == RESET) begin
            cx.a  = cx.a >> 1;
            cx.n  = cx.n >> 1;
            cx.nn = cx.nn >> 1;
          end
          cx.n++;
          st.interrupt[ritype] = cx;
          if (st.run_index > 0) st.run_index--;
          x++;
        end
      end else begin
        // regular pixel
        int px, mx, mn, e, q, rx;
        context_t cx;
        sign = 1;
        if (q1 != 0 || q2 != 0) begin
          if (q1 < 0 || (q1 == 0 && q2 < 0)) sign = -1;
        end else if (q3 < 0) begin
          sign = -1;
        end
        q1 *= sign;
        q2 *= sign;
        q3 *= sign;
        bank = q3 + 4;
        if (q1 == 0) row = q2;
        else row = 5 + (q1 - 1) * 9 + (q2 + 4);
        cx = st.regular[bank][row];
        mx = (ra > rb) ? ra : rb;
        mn = (ra < rb) ? ra : rb;
        if (rc >= mx) px = mn;
        else if (rc <= mn) px = mx;
        else px = ra + rb - rc;
        px = px + sign * cx.c;
        if (px < 0) px = 0;
        if (px > maxval) px = maxval;
        e = sign * (source[x] - px);
        q = quantize_error(e, cfg.near);
        rx = reconstruct(px, sign, q, cfg.near, maxval);
        recon[x] = rx;
        q = reduce_error(q, range);
        symbols.push_back(pack_regular(q, cx));
        cx.b = cx.b + q * m;
        cx.a = cx.a + abs_of(q);
        if (cx.n == RESET) begin
          cx.a = cx.a >> 1;
          cx.b = (cx.b >= 0) ? (cx.b >> 1) : -((1 - cx.b) >> 1);
          cx.n = cx.n >> 1;
        end
        cx.n++;
        if (cx.b <= -cx.n) begin
          cx.b += cx.n;
          if (cx.c > -128) cx.c--;
          if (cx.b <= -cx.n) cx.b = -cx.n + 1;
        end else if (cx.b > 0) begin
          cx.b -= cx.n;
          if (cx.c < 127) cx.c++;
          if (cx.b > 0) cx.b = 0;
        end
        st.regular[bank][row] = cx;
        x++;
      end
    end
  endfunction

  // a component-line of component 1 or 2 under the transform: differences with component 0's
  // reconstruction g of the same line and its row above, the edge rules on the differences, the
  // run sample clamped in the sample's own values
  function automatic void code_line_xform(input line_cfg_t cfg, input int source[],
                                          input int above[], input int above0[], input int base[],
                                          ref state_t st, ref logic [59:0] symbols[$],
                                          ref int recon[]);
    int maxval = (1 << cfg.bits) - 1;
    int range = range_of(cfg.bits, cfg.near);
    int m = 2 * cfg.near + 1;
    int x = 0;
    int bp[];
    recon = new[cfg.sw];
    bp = new[cfg.sw];
    for (int i = 0; i < cfg.sw; i++) bp[i] = above[i] - above0[i];
    while (x < cfg.sw) begin
      int ra, rb, rc, rd, q1, q2, q3, sign, bank, row;
      rb = bp[x];
      rd = (x == cfg.sw - 1) ? rb : bp[x+1];
      rc = (x == 0) ? rb : bp[x-1];
      ra = (x == 0) ? rb : recon[x-1] - base[x-1];
      q1 = quantize_gradient(rd - rb, cfg);
      q2 = quantize_gradient(rb - rc, cfg);
      q3 = quantize_gradient(rc - ra, cfg);
      if (q1 == 0 && q2 == 0 && q3 == 0) begin
        int run_value = ra;
        int count = 0;
        int ones = 0;
        while (x < cfg.sw) begin
          int v = run_value + base[x];
          if (v < 0) v = 0;
          if (v > maxval) v = maxval;
          if (abs_of(source[x] - v) > cfg.near) break;
          recon[x] = v;
          count++;
          x++;
        end
        while (count >= (1 << J_TABLE[st.run_index])) begin
          count -= (1 << J_TABLE[st.run_index]);
          ones++;
          if (st.run_index < 31) st.run_index++;
        end
        if (x == cfg.sw) break;
        while (ones > 0) begin
          int chunk = (ones > 8) ? 8 : ones;
          symbols.push_back(pack_ones(chunk));
          ones -= chunk;
        end
        symbols.push_back(pack_run_end(J_TABLE[st.run_index], count));
        begin
          int ritype, px, e, q, rx, k, map, em, temp;
          ri_context_t cx;
          rb = bp[x];
          ra = run_value;
          ritype = (abs_of(ra - rb) <= cfg.near) ? 1 : 0;
          px = (ritype ? ra : rb) + base[x];
          if (px < 0) px = 0;
          if (px > maxval) px = maxval;
          sign = 1;
          e = source[x] - px;
          if (ritype == 0 && ra > rb) begin
            e = -e;
            sign = -1;
          end
          q = quantize_error(e, cfg.near);
          rx = reconstruct(px, sign, q, cfg.near, maxval);
          recon[x] = rx;
          q = reduce_error(q, range);
          cx = st.interrupt[ritype];
          symbols.push_back(pack_interrupt(q, cx, ritype, J_TABLE[st.run_index]));
          temp = ritype ? cx.a + (cx.n >> 1) : cx.a;
          k = golomb_k(temp, cx.n);
          map = ((k == 0 && q > 0 && 2 * cx.nn < cx.n) ||
                 (q < 0 && (2 * cx.nn >= cx.n || k != 0))) ? 1 : 0;
          em = 2 * abs_of(q) - ritype - map;
          if (q < 0) cx.nn++;
          cx.a = cx.a + ((em + 1 - ritype) >>> 1);
          if (cx.n == RESET) begin
            cx.a  = cx.a >> 1;
            cx.n  = cx.n >> 1;
            cx.nn = cx.nn >> 1;
          end
          cx.n++;
          st.interrupt[ritype] = cx;
          if (st.run_index > 0) st.run_index--;
          x++;
        end
      end else begin
        int px, mx, mn, e, q, rx;
        context_t cx;
        sign = 1;
        if (q1 != 0 || q2 != 0) begin
          if (q1 < 0 || (q1 == 0 && q2 < 0)) sign = -1;
        end else if (q3 < 0) begin
          sign = -1;
        end
        q1 *= sign;
        q2 *= sign;
        q3 *= sign;
        bank = q3 + 4;
        if (q1 == 0) row = q2;
        else row = 5 + (q1 - 1) * 9 + (q2 + 4);
        cx = st.regular[bank][row];
        mx = (ra > rb) ? ra : rb;
        mn = (ra < rb) ? ra : rb;
        if (rc >= mx) px = mn;
        else if (rc <= mn) px = mx;
        else px = ra + rb - rc;
        px = px + sign * cx.c + base[x];
        if (px < 0) px = 0;
        if (px > maxval) px = maxval;
        e = sign * (source[x] - px);
        q = quantize_error(e, cfg.near);
        rx = reconstruct(px, sign, q, cfg.near, maxval);
        recon[x] = rx;
        q = reduce_error(q, range);
        symbols.push_back(pack_regular(q, cx));
        cx.b = cx.b + q * m;
        cx.a = cx.a + abs_of(q);
        if (cx.n == RESET) begin
          cx.a = cx.a >> 1;
          cx.b = (cx.b >= 0) ? (cx.b >> 1) : -((1 - cx.b) >> 1);
          cx.n = cx.n >> 1;
        end
        cx.n++;
        if (cx.b <= -cx.n) begin
          cx.b += cx.n;
          if (cx.c > -128) cx.c--;
          if (cx.b <= -cx.n) cx.b = -cx.n + 1;
        end else if (cx.b > 0) begin
          cx.b -= cx.n;
          if (cx.c < 127) cx.c++;
          if (cx.b > 0) cx.b = 0;
        end
        st.regular[bank][row] = cx;
        x++;
      end
    end
  endfunction

endpackage
