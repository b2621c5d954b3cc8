module fb_run_chk #(
    parameter int MAX_BITS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic start_i,
    input logic [2:0] pos_i,
    input logic [3:0] step_o,
    input logic [1:0] state_q,
    input logic [4:0] run_index_i,
    input logic [4:0] index_q,
    input logic run_index_wr_en_o,
    input logic [4:0] run_index_o,
    input logic sym_valid_o,
    input logic [59:0] sym_o,
    input logic eol_o,
    input logic fill_valid_o,
    input logic emit_interrupt,
    input logic busy_o
);

  // a run starts only when the unit is idle or emits the last symbol of the previous run
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && start_i |-> state_q == 2'd0 || emit_interrupt)
  else $error("run: start while busy");

  // the scan never passes the end of the word
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(pos_i) + int'(step_o) <= 8)
  else $error("run: step passes the word");

  // symbols of the run tail
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_valid_o |-> sym_o[59:57] inside {3'd2, 3'd3, 3'd4, 3'd6})
  else $error("run: symbol of a wrong type");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_valid_o && sym_o[59:57] == 3'd2 |-> sym_o[3:0] >= 4'd1 && sym_o[3:0] <= 4'd8)
  else $error("run: segment count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_valid_o && sym_o[59:57] == 3'd3 |-> int'(sym_o[14:0]) < (1 << sym_o[56:53]))
  else $error("run: remainder does not fit its J bits");

  // RUNindex drops by one at an interruption, and starts from the stored one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_index_wr_en_o && sym_valid_o && !eol_o |-> run_index_o == index_q - (index_q != 0))
  else $error("run: RUNindex not decremented by one");

  // RUNindex only grows while a run is scanned, by at most eight segments a step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && state_q == 2'd1 |=> index_q >= $past(
      index_q
  ) && index_q <= $past(
      index_q
  ) + 8)
  else $error("run: RUNindex moved wrongly while scanning");

  // an end-of-line run emits nothing; only the previous run's last symbol may share its cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eol_o |-> !sym_valid_o || sym_o[59:57] == 3'd4 || sym_o[59:57] == 3'd6)
  else $error("run: symbol at an end-of-line run");

  cover property (@(posedge clk_i) disable iff (!rst_ni) advance_i && eol_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && sym_valid_o && sym_o[59:57] == 3'd4);

endmodule

bind fb_run fb_run_chk #(.MAX_BITS(MAX_BITS)) u_run_chk (.*);
