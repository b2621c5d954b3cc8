module fifo_case #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int TRANSFERS = 3000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  // a reset of the fifo alone, in mid-traffic
  logic local_reset = 1'b0;
  logic fifo_rst_n;

  assign fifo_rst_n = rst_ni && !local_reset;

  fb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(fifo_rst_n),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_data_i(in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o(out_data),
      .count_o(count)
  );

  // data is a sequence number, so order and content are checked by counting
  int sent;
  int received;
  int phase;
  int full_seen;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid <= 1'b0;
      in_data <= '0;
      out_ready <= 1'b0;
      sent <= 0;
      received <= 0;
      phase <= 0;
      full_seen <= 0;
      done_o <= 1'b0;
      errors_o <= 0;
      local_reset <= 1'b0;
    end else if (local_reset) begin
      // the words in the fifo are lost, the source goes on with its next word
      if (in_ready || out_valid || count != 0) begin
        errors_o <= errors_o + 1;
        $error("%m: fifo not idle in reset");
      end
      received <= sent;
      phase <= phase + 1;
      if (phase == 1003) local_reset <= 1'b0;
    end else begin
      phase <= phase + 1;
      if (phase == 1000) local_reset <= 1'b1;
      if (count == DEPTH) full_seen <= full_seen + 1;

      if (out_valid && out_ready) begin
        if (out_data !== WIDTH'(received)) begin
          errors_o <= errors_o + 1;
          $error("%m: received %h, expected %h", out_data, WIDTH'(received));
        end
        received <= received + 1;
      end

      if (in_valid && in_ready) begin
        sent <= sent + 1;
      end
      if (!in_valid || in_ready) begin
        if (sent + (in_valid && in_ready) < TRANSFERS && $urandom_range(3, 0) != 0) begin
          in_valid <= 1'b1;
          in_data  <= WIDTH'(sent + (in_valid && in_ready));
        end else begin
          in_valid <= 1'b0;
        end
      end

      // phases of slow and fast draining
      case ((phase / 500) % 3)
        0: out_ready <= ($urandom_range(3, 0) == 0);
        1: out_ready <= 1'b1;
        default: out_ready <= ($urandom_range(1, 0) == 1);
      endcase

      if (received == TRANSFERS && !done_o) begin
        if (full_seen == 0) begin
          errors_o <= errors_o + 1;
          $error("%m: never full");
        end
        if (count != 0 || out_valid) begin
          errors_o <= errors_o + 1;
          $error("%m: not empty at the end");
        end
        done_o <= 1'b1;
      end
    end
  end

endmodule
