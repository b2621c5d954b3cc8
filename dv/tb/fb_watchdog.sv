module fb_watchdog #(
    parameter string NAME = "watchdog"
) (
    input logic clk_i,
    input logic activity_i
);

  longint unsigned idle_limit = 200000;
  longint unsigned total_limit = 50000000;
  longint unsigned idle_cycles = 0;
  longint unsigned total_cycles = 0;
  bit enable = 1'b1;

  always @(posedge clk_i) begin
    total_cycles++;
    if (activity_i || !enable) idle_cycles = 0;
    else idle_cycles++;
    if (enable && (idle_cycles > idle_limit || total_cycles > total_limit)) begin
      fb_tb_pkg::fail(NAME, $sformatf("no progress for %0d cycles, %0d cycles in all", idle_cycles, total_cycles));
      fb_tb_pkg::report_result("hung");
      $fatal(1, "%s: test %s hung", NAME, fb_tb_pkg::test_name);
    end
  end

endmodule
