module fb_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic out_valid_o,
    input logic out_ready_i,
    input logic [WIDTH-1:0] out_data_o,
    input logic [COUNT_W-1:0] count_o
);

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // no transfer accepted in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !in_ready_o && !out_valid_o);

  // occupancy
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= DEPTH);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_o < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> count_o != 0);

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 $past(
      rst_ni
  ) |-> count_o == $past(
      count_o
  ) + $past(
      push
  ) - $past(
      pop
  ));

  a_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && count_o < DEPTH |-> in_ready_o);

  // handshake rules
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ));

  // order and content against a queue
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected.delete();
    end else begin
      if (pop) begin
        if (expected.size() == 0) begin
          $error("%m: pop from an empty queue");
        end else begin
          if (out_data_o !== expected[0]) begin
            $error("%m: out_data_o %h, expected %h", out_data_o, expected[0]);
          end
          void'(expected.pop_front());
        end
      end
      if (push) begin
        expected.push_back(in_data_i);
      end
    end
  end

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_o == DEPTH);

  c_push_pop_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_o == DEPTH && pop && in_valid_i);

endmodule

bind fb_fifo fb_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_data_i(in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o(out_data_o),
    .count_o(count_o)
);
