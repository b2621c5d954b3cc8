module tb_fb_errmap;

  import fb_tb_pkg::*;

  localparam int MAX_BITS = 16;
  localparam int ERR_W = 17;

  logic interrupt;
  logic [ERR_W-1:0] errval;
  logic [4:0] k;
  logic near_zero;
  logic [7:0] ctx_b;
  logic [6:0] ctx_n;
  logic [6:0] ctx_nn;
  logic ritype;
  logic [ERR_W-1:0] merrval;
  logic [ERR_W-1:0] errval_back;

  fb_errmap #(
      .MAX_BITS(MAX_BITS)
  ) u_map (
      .interrupt_i(interrupt),
      .errval_i(errval),
      .k_i(k),
      .near_zero_i(near_zero),
      .ctx_b_i(ctx_b),
      .ctx_n_i(ctx_n),
      .ctx_nn_i(ctx_nn),
      .ritype_i(ritype),
      .merrval_o(merrval)
  );

  // the decoder unmaps only run interruption errors here; the decode loop unmaps the regular ones
  fb_errunmap u_unmap (
      .merrval_i(merrval),
      .k_i(k),
      .ctx_n_i(ctx_n),
      .ctx_nn_i(ctx_nn),
      .ritype_i(ritype),
      .errval_o(errval_back)
  );

  // reference mapping, written from the coding rules
  function automatic int ref_map(input bit is_interrupt, input int e, input int kk, input bit nz,
                                 input int b, input int n, input int nn, input int rt);
    int map_bit;
    int magnitude;
    if (!is_interrupt) begin
      if (nz && kk == 0 && 2 * b <= -n) begin
        return (e >= 0) ? 2 * e + 1 : -2 * (e + 1);
      end
      return (e >= 0) ? 2 * e : -2 * e - 1;
    end
    map_bit   = ((kk == 0 && e > 0 && 2 * nn < n) || (e < 0 && (2 * nn >= n || kk != 0))) ? 1 : 0;
    magnitude = (e < 0) ? -e : e;
    return 2 * magnitude - rt - map_bit;
  endfunction

  int checks = 0;

  task automatic check_one(input bit is_interrupt, input int e, input int kk, input bit nz,
                           input int b, input int n, input int nn, input int rt);
    int expected;
    interrupt = is_interrupt;
    errval = e[ERR_W-1:0];
    k = kk[4:0];
    near_zero = nz;
    ctx_b = b[7:0];
    ctx_n = n[6:0];
    ctx_nn = nn[6:0];
    ritype = rt[0];
    #1;
    expected = ref_map(is_interrupt, e, kk, nz, b, n, nn, rt);
    checks++;
    if (merrval !== expected[ERR_W-1:0]) begin
      fail("errmap", $sformatf(
           "interrupt %0d e %0d k %0d nz %0d B %0d N %0d Nn %0d RItype %0d: got %0d expected %0d",
           is_interrupt,
           e,
           kk,
           nz,
           b,
           n,
           nn,
           rt,
           merrval,
           expected
           ));
    end
    if (is_interrupt && $signed(errval_back) !== e) begin
      fail("errunmap", $sformatf(
           "interrupt %0d M %0d k %0d nz %0d B %0d N %0d Nn %0d RItype %0d: got %0d expected %0d",
           is_interrupt,
           merrval,
           kk,
           nz,
           b,
           n,
           nn,
           rt,
           $signed(
               errval_back
           ),
           e
           ));
    end
  endtask

  initial begin
    int e;
    int n;
    test_name = "fb_errmap";

    // every error value in a few contexts, both branches of the inversion
    for (e = -32768; e <= 32767; e += 1) begin
      check_one(1'b0, e, 0, 1'b1, -40, 64, 0, 0);
      if (e % 7 == 0) begin
        check_one(1'b0, e, 0, 1'b1, -1, 64, 0, 0);
        check_one(1'b0, e, 3, 1'b0, -40, 64, 0, 0);
      end
    end

    // corners of the inversion test
    for (n = 1; n <= 64; n++) begin
      for (e = -3; e <= 3; e++) begin
        check_one(1'b0, e, 0, 1'b1, -((n + 1) / 2), n, 0, 0);
        check_one(1'b0, e, 0, 1'b1, -(n / 2), n, 0, 0);
        check_one(1'b0, e, 0, 1'b1, -(n / 2) + 1, n, 0, 0);
        check_one(1'b0, e, 0, 1'b0, -n + 1, n, 0, 0);
      end
    end

    // run interruption, Nn around N / 2, k zero and not
    for (n = 1; n <= 64; n++) begin
      for (int nn = 0; nn <= n; nn++) begin
        for (e = -4; e <= 4; e++) begin
          for (int kk = 0; kk <= 2; kk++) begin
            if (e != 0) check_one(1'b1, e, kk, 1'b0, 0, n, nn, 1);
            check_one(1'b1, e, kk, 1'b0, 0, n, nn, 0);
          end
        end
      end
    end

    // random
    repeat (200000) begin
      automatic int kk = rand_range(0, 21);
      automatic bit is_interrupt = chance(50);
      automatic int rt = $urandom % 2;
      n = rand_range(1, 64);
      e = int'(rand_range(0, 65535)) - 32768;
      if (is_interrupt && rt == 1 && e == 0) e = 1;
      check_one(is_interrupt, e, kk, chance(50), int'(rand_range(0, 255)) - 128, n, rand_range(0, n
                ), rt);
    end

    report_result($sformatf("%0d checks", checks));
    $finish;
  end

endmodule
