`timescale 1ns / 100ps

module tb_fb_leaves;

  import fb_tb_pkg::*;

  localparam int MAX_BITS = 16;
  localparam int SCALED_W = MAX_BITS + 2;
  localparam int CMP_W = 18;
  localparam int ROUNDS = 20000;

  // reference arithmetic, written from the bitstream rules
  function automatic int ref_range(input int bits, input int near);
    int maxval = (1 << bits) - 1;
    return (maxval + 2 * near) / (2 * near + 1) + 1;
  endfunction

  function automatic int ref_qbpp(input int range);
    int q = 0;
    while ((1 << q) < range) q++;
    return q;
  endfunction

  function automatic int ref_quant(input int d, input int near, input int t1, input int t2,
                                   input int t3);
    if (d >= -near && d <= near) return 0;
    if (d <= -t3) return -4;
    if (d <= -t2) return -3;
    if (d <= -t1) return -2;
    if (d < 0) return -1;
    if (d < t1) return 1;
    if (d < t2) return 2;
    if (d < t3) return 3;
    return 4;
  endfunction

  function automatic int ref_k(input longint a, input int n);
    int k = 0;
    while ((longint'(n) << k) < a) k++;
    return k;
  endfunction

  function automatic int ref_j(input int index);
    int table_j[32] = '{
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
    return table_j[index];
  endfunction

  function automatic int sext(input longint value, input int width);
    longint m = longint'(1) << (width - 1);
    value = value & ((longint'(1) << width) - 1);
    return int'((value ^ m) - m);
  endfunction

  // leaf instances
  logic [ 4:0] bits;
  logic [ 3:0] near;
  logic [15:0] maxval;
  logic [ 4:0] modulus;
  logic [16:0] range_value;
  logic [16:0] range_half;
  logic [17:0] range_scaled;
  logic [17:0] half_scaled;
  logic [ 4:0] qbpp;
  logic [ 6:0] limit;
  logic [20:0] init_a;
  logic [17:0] inverse;

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(bits),
      .near_i(near),
      .maxval_o(maxval),
      .mod_o(modulus),
      .range_o(range_value),
      .range_half_o(range_half),
      .range_scaled_o(range_scaled),
      .half_scaled_o(half_scaled),
      .qbpp_o(qbpp),
      .limit_o(limit),
      .init_a_o(init_a),
      .inverse_o(inverse)
  );

  logic [16:0] diff;
  logic [15:0] t1, t2, t3;
  logic [3:0] q_direct;
  logic [15:0] ra, rb, rc;
  logic [8*CMP_W-1:0] bounds;
  logic [3:0] q_late;

  fb_gradq #(
      .MAX_BITS(MAX_BITS)
  ) u_gradq (
      .diff_i(diff),
      .near_i(near),
      .t1_i(t1),
      .t2_i(t2),
      .t3_i(t3),
      .q_o(q_direct)
  );

  fb_gradq_bound #(
      .MAX_BITS(MAX_BITS)
  ) u_bound (
      .ref_i(rc),
      .near_i(near),
      .t1_i(t1),
      .t2_i(t2),
      .t3_i(t3),
      .bounds_o(bounds)
  );

  fb_gradq_sel #(
      .MAX_BITS(MAX_BITS)
  ) u_sel (
      .value_i(ra),
      .bounds_i(bounds),
      .q_o(q_late)
  );

  logic [21:0] k_a;
  logic [ 6:0] k_n;
  logic [ 4:0] k;
  logic [ 4:0] j_index;
  logic [ 3:0] j;

  fb_ksel u_ksel (
      .a_i(k_a),
      .n_i(k_n),
      .k_o(k)
  );

  fb_jtab u_jtab (
      .index_i(j_index),
      .j_o(j)
  );

  logic [15:0] ix, px;
  logic [4:0] ix_res, px_res, maxval_res, rx_res;
  logic negative;
  logic [15:0] rx;
  logic [17:0] err_scaled;
  logic [17:0] reduced_scaled;
  logic [16:0] err_q;
  logic [16:0] reduced_q;
  logic [17:0] err_scaled_mul;
  logic unused_top;
  logic [15:0] rx_decoded;

  fb_resid_ref #(
      .VALUE_W(16)
  ) u_ix_res (
      .value_i(ix),
      .near_i (near),
      .res_o  (ix_res)
  );

  fb_resid_ref #(
      .VALUE_W(16)
  ) u_px_res (
      .value_i(px),
      .near_i (near),
      .res_o  (px_res)
  );

  fb_resid_ref #(
      .VALUE_W(16)
  ) u_max_res (
      .value_i(maxval),
      .near_i (near),
      .res_o  (maxval_res)
  );

  fb_nearq #(
      .MAX_BITS(MAX_BITS)
  ) u_nearq (
      .ix_i(ix),
      .ix_res_i(ix_res),
      .px_i(px),
      .px_res_i(px_res),
      .negative_i(negative),
      .near_i(near),
      .maxval_i(maxval),
      .maxval_res_i(maxval_res),
      .rx_o(rx),
      .rx_res_o(rx_res),
      .err_scaled_o(err_scaled)
  );

  fb_modred #(
      .WIDTH(SCALED_W)
  ) u_modred_scaled (
      .err_i  (err_scaled),
      .range_i(range_scaled[16:0]),
      .half_i (half_scaled[16:0]),
      .err_o  (reduced_scaled)
  );

  fb_modred #(
      .WIDTH(18)
  ) u_modred_q (
      .err_i  ({err_q[16], err_q}),
      .range_i(range_value),
      .half_i (range_half),
      .err_o  ({unused_top, reduced_q})
  );
  fb_nearmul #(
      .MAX_BITS(MAX_BITS)
  ) u_nearmul (
      .err_i(reduced_q),
      .near_i(near),
      .err_scaled_o(err_scaled_mul)
  );

  fb_nearrec #(
      .MAX_BITS(MAX_BITS)
  ) u_nearrec (
      .px_i(px),
      .err_scaled_i(err_scaled_mul),
      .negative_i(negative),
      .near_i(near),
      .maxval_i(maxval),
      .range_scaled_i(range_scaled),
      .rx_o(rx_decoded)
  );

  logic [7:0] c_value;
  logic [4:0] c_res;

  fb_resid_ref #(
      .VALUE_W(8),
      .SIGNED (1)
  ) u_c_res (
      .value_i(c_value),
      .near_i (near),
      .res_o  (c_res)
  );

  // context update against the threshold form
  logic [43:0] ctx_in, ctx_out;
  logic [16:0] upd_err;
  logic [17:0] upd_scaled;
  logic [10:0] dec_thr, inc_thr;
  logic [7:0] c_fast;
  logic step_down, step_up;

  // the next C as the two compares give it
  assign c_fast = step_down ? ctx_in[36:29] - 8'd1 : (step_up ? ctx_in[36:29] + 8'd1 : ctx_in[36:29]);

  fb_ctxupd #(
      .MAX_BITS(MAX_BITS)
  ) u_ctxupd (
      .ctx_i(ctx_in),
      .err_i(upd_err),
      .err_scaled_i(upd_scaled),
      .ctx_o(ctx_out)
  );

  fb_ctxthr u_ctxthr (
      .b_i(ctx_in[28:21]),
      .n_i(ctx_in[43:37]),
      .dec_thr_o(dec_thr),
      .inc_thr_o(inc_thr)
  );

  fb_ctxbias #(
      .MAX_BITS(MAX_BITS)
  ) u_ctxbias (
      .err_scaled_i(err_scaled),
      .range_scaled_i(range_scaled),
      .half_scaled_i(half_scaled),
      .dec_thr_i(dec_thr),
      .inc_thr_i(inc_thr),
      .c_i(ctx_in[36:29]),
      .step_down_o(step_down),
      .step_up_o(step_up)
  );

  logic [20:0] ri_a, ri_a_new;
  logic [6:0] ri_n, ri_nn, ri_n_new, ri_nn_new;
  logic [16:0] ri_err;
  logic ritype;

  fb_riupd u_riupd (
      .a_i(ri_a),
      .n_i(ri_n),
      .nn_i(ri_nn),
      .err_i(ri_err),
      .ritype_i(ritype),
      .a_o(ri_a_new),
      .n_o(ri_n_new),
      .nn_o(ri_nn_new)
  );

  // the loop's prediction and reconstruction with the transform: neighbours shifted by
  // component 0 ahead of the loop, against the rules written on the differences
  localparam int NB_W = MAX_BITS + 2;
  localparam int CANDIDATES = 13;
  logic [15:0] x_ra, x_ix;
  logic [4:0] x_ra_res, x_ix_res, x_bc_res, x_delta_res, x_rbx_res;
  logic [NB_W-1:0] x_rb, x_rc, x_bc, x_delta, x_rbx;
  logic [CANDIDATES*8-1:0] x_cand_c;
  logic [CANDIDATES*5-1:0] x_cand_c_res;
  logic [CANDIDATES-1:0] x_select;
  logic x_negative;
  logic [15:0] x_rx;
  logic [4:0] x_rx_res;
  logic [SCALED_W-1:0] x_err_scaled;
  logic [7:0] x_c;
  logic [4:0] x_c_res;
  logic [8*CMP_W-1:0] x_bounds;
  logic [3:0] x_q3;

  fb_ctx_recon #(
      .MAX_BITS(MAX_BITS),
      .XFORM(1)
  ) u_recon_xform (
      .ra_i(x_ra),
      .ra_res_i(x_ra_res),
      .ix_i(x_ix),
      .rb_i(x_rb),
      .rc_i(x_rc),
      .bc_diff_i(x_bc),
      .delta_i(x_delta),
      .rbx_i(x_rbx),
      .ix_res_i(x_ix_res),
      .bc_res_i(x_bc_res),
      .delta_res_i(x_delta_res),
      .rbx_res_i(x_rbx_res),
      .near_i(near),
      .maxval_i(maxval),
      .maxval_res_i(maxval_res),
      .cand_c_i(x_cand_c),
      .cand_c_res_i(x_cand_c_res),
      .select_i(x_select),
      .negative_i(x_negative),
      .rx_o(x_rx),
      .rx_res_o(x_rx_res),
      .err_scaled_o(x_err_scaled),
      .c_o(x_c),
      .c_res_o(x_c_res)
  );

  fb_gradq_bound #(
      .MAX_BITS(MAX_BITS),
      .XFORM(1)
  ) u_bound_xform (
      .ref_i(x_rc),
      .near_i(near),
      .t1_i(t1),
      .t2_i(t2),
      .t3_i(t3),
      .bounds_o(x_bounds)
  );

  fb_gradq_sel #(
      .MAX_BITS(MAX_BITS)
  ) u_sel_xform (
      .value_i(x_ra),
      .bounds_i(x_bounds),
      .reached_o(),
      .q_o(x_q3)
  );

  function automatic int modulo(input int value, input int base);
    return ((value % base) + base) % base;
  endfunction

  function automatic int med3(input int a, input int b, input int c);
    if (c >= ((a > b) ? a : b)) return (a < b) ? a : b;
    if (c <= ((a < b) ? a : b)) return (a > b) ? a : b;
    return a + b - c;
  endfunction

  task automatic check(input string what, input longint got, input longint want);
    if (got != want) fail(what, $sformatf("got %0d expected %0d", got, want));
  endtask

  int checks;

  initial begin
    test_name = "fb_leaves";
    checks = 0;

    // per-line constants, every depth and NEAR
    for (int b = 8; b <= MAX_BITS; b++) begin
      for (int n = 0; n <= 15; n++) begin
        int rng;
        bits = b;
        near = n;
        #1;
        rng = ref_range(b, n);
        check($sformatf("range b%0d n%0d", b, n), range_value, rng);
        check("range half", range_half, (rng + 1) / 2);
        check("range scaled", range_scaled, rng * (2 * n + 1));
        check("half scaled", half_scaled, ((rng + 1) / 2) * (2 * n + 1));
        check("qbpp", qbpp, ref_qbpp(rng));
        check("limit", limit, 2 * (b + ((b > 8) ? b : 8)));
        check("init a", init_a, ((rng + 32) >> 6) > 2 ? ((rng + 32) >> 6) : 2);
        check("maxval", maxval, (1 << b) - 1);
        check("mod", modulus, 2 * n + 1);
        check("inverse", ((longint'(inverse) * (2 * n + 1)) & ((1 << SCALED_W) - 1)), 1);
        checks += 10;
      end
    end

    for (int round = 0; round < ROUNDS; round++) begin
      int b, mv, n, m, e, q, rng, want_rx, sign, want_q, want_red, emerr, ri_map, temp_k;
      b = rand_range(8, MAX_BITS);
      n = chance(30) ? 0 : rand_range(0, 15);
      bits = b;
      near = n;
      mv = (1 << b) - 1;
      m = 2 * n + 1;
      rng = ref_range(b, n);

      // gradients, both forms
      t1 = rand_range(n + 1, 40);
      t2 = rand_range(t1, 120);
      t3 = rand_range(t2, chance(50) ? 300 : mv);
      if (chance(10)) begin
        t1 = rand_range(1, 5);
        t2 = t1;
        t3 = t1;
      end
      ra = chance(20) ? 0 : (chance(20) ? mv : rand_range(0, mv));
      rb = chance(30) ? ra + rand_range(0, 3) : rand_range(0, mv);
      rc = chance(30) ? rb - rand_range(0, 3) : rand_range(0, mv);
      ra &= mv;
      rb &= mv;
      rc &= mv;
      diff = rc - ra;
      #1;
      check("gradq", sext(q_direct, 4), ref_quant(int'(rc) - int'(ra), n, t1, t2, t3));
      check("gradq late", sext(q_late, 4), ref_quant(int'(rc) - int'(ra), n, t1, t2, t3));

      // k and J
      k_n = rand_range(1, 64);
      k_a = chance(50) ? rand_range(1, 3000) : ($urandom & 22'h3fffff);
      j_index = $urandom;
      #1;
      check("ksel", k, ref_k(k_a, k_n));
      check("jtab", j, ref_j(j_index));

      // near-lossless quantization, reconstruction and reduction
      ix = rand_range(0, mv);
      px = chance(20) ? (chance(50) ? 0 : mv) : rand_range(0, mv);
      negative = chance(50);
      #1;
      check("resid ix", ix_res, ix % m);
      sign = negative ? -1 : 1;
      e = sign * (int'(ix) - int'(px));
      if (e > 0) q = (e + n) / m;
      else q = -((n - e) / m);
      want_rx = int'(px) + sign * q * m;
      if (want_rx < 0) want_rx = 0;
      if (want_rx > mv) want_rx = mv;
      check("nearq rx", rx, want_rx);
      check("nearq rx res", rx_res, want_rx % m);
      check("nearq scaled", sext(err_scaled, SCALED_W), q * m);
      want_red = q;
      if (want_red < 0) want_red += rng;
      if (want_red >= (rng + 1) / 2) want_red -= rng;
      check("modred scaled", sext(reduced_scaled, SCALED_W), want_red * m);
      err_q = q;
      #1;
      check("modred q", sext(reduced_q, 17), want_red);
      check("nearmul", sext(err_scaled_mul, SCALED_W), want_red * m);
      check("nearrec", rx_decoded, want_rx);
      c_value = $urandom;
      #1;
      check("resid c", c_res, ((sext(c_value, 8) % m) + m) % m);

      // regular context update, and the fast C against it
      begin
        int a0, b0, c0, n0, a1, b1, c1, n1;
        n0 = chance(30) ? 64 : rand_range(1, 64);
        b0 = -rand_range(0, n0 - 1);
        c0 = chance(10) ? (chance(50) ? -128 : 127) : rand_range(0, 255) - 128;
        // stored A stays below 2^21 - 32768 unless the context halves on this update
        a0 = chance(10) ? rand_range(1000000, (n0 == 64) ? 2097151 : 2064383) : rand_range(2, 5000);
        ctx_in = {7'(n0), 8'(c0), 8'(b0), 21'(a0)};
        upd_err = want_red;
        upd_scaled = want_red * m;
        #1;
        a1 = a0 + ((want_red < 0) ? -want_red : want_red);
        b1 = b0 + want_red * m;
        n1 = n0;
        if (n1 == 64) begin
          a1 = a1 >> 1;
          b1 = (b1 >= 0) ? (b1 >> 1) : -((1 - b1) >> 1);
          n1 = n1 >> 1;
        end
        n1 = n1 + 1;
        c1 = c0;
        if (b1 <= -n1) begin
          b1 += n1;
          if (c1 > -128) c1--;
          if (b1 <= -n1) b1 = -n1 + 1;
        end else if (b1 > 0) begin
          b1 -= n1;
          if (c1 < 127) c1++;
          if (b1 > 0) b1 = 0;
        end
        check("ctxupd a", ctx_out[20:0], a1);
        check("ctxupd b", sext(ctx_out[28:21], 8), b1);
        check("ctxupd c", sext(ctx_out[36:29], 8), c1);
        check("ctxupd n", ctx_out[43:37], n1);
        check("ctxbias c", sext(c_fast, 8), c1);
      end

      // run interruption update
      begin
        int a0, n0, nn0, a1, n1, nn1, er, kk, mp, em, tmp;
        ritype = chance(50);
        n0 = chance(30) ? 64 : rand_range(1, 64);
        nn0 = rand_range(0, n0 - 1);
        a0 = rand_range(2, 200000);
        er = want_red;
        if (ritype && er == 0) er = 1;
        ri_a   = a0;
        ri_n   = n0;
        ri_nn  = nn0;
        ri_err = er;
        #1;
        tmp = ritype ? a0 + (n0 >> 1) : a0;
        kk = ref_k(tmp, n0);
        mp = ((kk == 0 && er > 0 && 2 * nn0 < n0) || (er < 0 && (2 * nn0 >= n0 || kk != 0))) ? 1 : 0;
        em = 2 * ((er < 0) ? -er : er) - ritype - mp;
        nn1 = nn0 + ((er < 0) ? 1 : 0);
        a1 = a0 + ((em + 1 - ritype) >>> 1);
        n1 = n0;
        if (n1 == 64) begin
          a1  = a1 >> 1;
          n1  = n1 >> 1;
          nn1 = nn1 >> 1;
        end
        n1 = n1 + 1;
        check("riupd a", ri_a_new, a1);
        check("riupd n", ri_n_new, n1);
        check("riupd nn", ri_nn_new, nn1);
      end
      checks += 22;

      // transform: a sample Ra, differences with component 0 on both lines, and the clamp
      begin
        int ga, g, rap, rbp, rcp, pp, cc, sg, pc, pxv, er, qq, want;
        int pick;
        ga = chance(20) ? (chance(50) ? 0 : mv) : rand_range(0, mv);
        g = chance(20) ? (chance(50) ? 0 : mv) : rand_range(0, mv);
        x_ra = chance(20) ? (chance(50) ? 0 : mv) : rand_range(0, mv);
        rap = int'(x_ra) - ga;
        rbp = chance(30) ? rap + int'(rand_range(0, 6)) - 3 : int'(rand_range(0, 2 * mv)) - mv;
        rcp = chance(30) ? rbp + int'(rand_range(0, 6)) - 3 : int'(rand_range(0, 2 * mv)) - mv;
        if (rbp > mv) rbp = mv;
        if (rbp < -mv) rbp = -mv;
        if (rcp > mv) rcp = mv;
        if (rcp < -mv) rcp = -mv;
        x_ix = chance(20) ? (chance(50) ? 0 : mv) : rand_range(0, mv);
        x_negative = chance(50);
        pick = rand_range(0, CANDIDATES - 1);
        x_select = '0;
        x_select[pick] = 1'b1;
        for (int c = 0; c < CANDIDATES; c++) begin
          int cv;
          cv = chance(10) ? (chance(50) ? -128 : 127) : int'(rand_range(0, 255)) - 128;
          if (c == pick) cc = cv;
          x_cand_c[c*8+:8] = 8'(cv);
          x_cand_c_res[c*5+:5] = 5'(modulo(cv, m));
        end
        x_rb = NB_W'(rbp + ga);
        x_rc = NB_W'(rcp + ga);
        x_delta = NB_W'(g - ga);
        x_bc = NB_W'(rbp - rcp + g - ga);
        x_rbx = NB_W'(rbp + g);
        x_ra_res = 5'(modulo(int'(x_ra), m));
        x_ix_res = 5'(modulo(int'(x_ix), m));
        x_bc_res = 5'(modulo(rbp - rcp + g - ga, m));
        x_delta_res = 5'(modulo(g - ga, m));
        x_rbx_res = 5'(modulo(rbp + g, m));
        #1;
        sg = x_negative ? -1 : 1;
        pp = med3(rap, rbp, rcp);
        pc = pp + sg * cc;
        pxv = pc + g;
        if (pxv < 0) pxv = 0;
        if (pxv > mv) pxv = mv;
        er = sg * (int'(x_ix) - pxv);
        if (er > 0) qq = (er + n) / m;
        else qq = -((n - er) / m);
        want = pxv + sg * qq * m;
        if (want < 0) want = 0;
        if (want > mv) want = mv;
        check("xform rx", x_rx, want);
        check("xform rx res", x_rx_res, want % m);
        check("xform scaled", sext(x_err_scaled, SCALED_W), qq * m);
        check("xform c", sext(x_c, 8), cc);
        check("xform q3", sext(x_q3, 4), ref_quant(rcp - rap, n, t1, t2, t3));
        checks += 5;
      end
    end
    report_result($sformatf("(%0d checks)", checks));
    $finish;
  end

endmodule
