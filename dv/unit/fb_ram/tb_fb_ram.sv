module tb_fb_ram;

  logic clk;
  logic rst_n;

  localparam int CASES = 15;

  logic [CASES-1:0] done;
  int errors[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    // a falling edge, so asynchronous resets act before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // flops
  ram_case #(
      .WIDTH  (16),
      .DEPTH  (64),
      .MASK_EN(1)
  ) u_flop_mask (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  ram_case #(
      .WIDTH  (44),
      .DEPTH  (41),
      .MASK_EN(0)
  ) u_flop_odd (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  ram_case #(
      .WIDTH  (1),
      .DEPTH  (2),
      .MASK_EN(1)
  ) u_flop_tiny (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2])
  );

  // macros
  ram_case #(
      .WIDTH  (128),
      .DEPTH  (128),
      .MASK_EN(1)
  ) u_receive (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  ram_case #(
      .WIDTH  (128),
      .DEPTH  (256),
      .MASK_EN(0)
  ) u_packet (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  ram_case #(
      .WIDTH  (120),
      .DEPTH  (40),
      .MASK_EN(0)
  ) u_narrow_64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  ram_case #(
      .WIDTH  (72),
      .DEPTH  (120),
      .MASK_EN(1)
  ) u_last_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  ram_case #(
      .WIDTH  (12),
      .DEPTH  (480),
      .MASK_EN(1)
  ) u_512x16 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  ram_case #(
      .WIDTH  (40),
      .DEPTH  (1000),
      .MASK_EN(1)
  ) u_1024 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[8]),
      .errors_o(errors[8])
  );
  ram_case #(
      .WIDTH  (16),
      .DEPTH  (2500),
      .MASK_EN(1)
  ) u_banks (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[9]),
      .errors_o(errors[9])
  );
  ram_case #(
      .WIDTH  (8),
      .DEPTH  (600),
      .MASK_EN(1)
  ) u_two_banks_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[10]),
      .errors_o(errors[10])
  );

  // fifos, flops and macros
  fifo_case #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[11]),
      .errors_o(errors[11])
  );
  fifo_case #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[12]),
      .errors_o(errors[12])
  );
  fifo_case #(
      .WIDTH(128),
      .DEPTH(64)
  ) u_fifo_ram (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[13]),
      .errors_o(errors[13])
  );
  fifo_case #(
      .WIDTH(40),
      .DEPTH(300)
  ) u_fifo_ram_odd (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[14]),
      .errors_o(errors[14])
  );

  initial begin
    int total;
    do @(posedge clk); while (rst_n !== 1'b1 || done != {CASES{1'b1}});
    @(posedge clk);
    total = 0;
    for (int i = 0; i < CASES; i++) total += errors[i];
    if (total == 0) $display("PASS tb_fb_ram");
    else $display("FAIL tb_fb_ram: %0d errors", total);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_fb_ram: time-out");
    $finish;
  end

endmodule
