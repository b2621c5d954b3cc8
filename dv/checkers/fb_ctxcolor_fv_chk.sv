module fb_ctxcolor_fv_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic line_start_i,
    input logic [1:0] line_comp_i,
    input logic clear_i,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_wr_i,
    input logic [4:0] run_index_i
);

  logic after_reset;
  logic after_start;
  logic swap_window;
  logic lined;
  logic [4:0] run_index[3];

  // RUNindex of each component as a plain array, every component reset by a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset <= 1'b1;
      after_start <= 1'b0;
      swap_window <= 1'b0;
      lined <= 1'b0;
      for (int comp = 0; comp < 3; comp++) run_index[comp] <= '0;
    end else begin
      after_reset <= 1'b0;
      after_start <= line_start_i;
      swap_window <= after_start;
      if (line_start_i) lined <= 1'b1;
      if (clear_i) begin
        for (int comp = 0; comp < 3; comp++) run_index[comp] <= '0;
      end else if (run_index_wr_en_i && line_comp_i <= 2'd2) begin
        run_index[line_comp_i] <= run_index_wr_i;
      end
    end
  end

  // from the third cycle of a line on, the store holds the RUNindex of the line's component
  a_run_index_own_component :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lined && !after_start && !swap_window |-> line_comp_i <= 2'd2 && run_index_i == run_index[line_comp_i])
  else $error("ctx: RUNindex %0d in the store, component %0d holds %0d", run_index_i, line_comp_i,
              run_index[line_comp_i]);

  // what the proof assumes of the sequencer and the run unit
  a_comp_with_line_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lined && !$past(line_start_i) |-> $stable(
      line_comp_i
  ))
  else $error("ctx: component changed without a line start");

  a_line_start_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_start_i |=> !line_start_i ##1 !line_start_i)
  else $error("ctx: line start within two cycles of the last");

  a_run_index_write_after_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (after_start || swap_window || !lined) |-> !run_index_wr_en_i)
  else $error("ctx: RUNindex written before the line's own was swapped in");

endmodule

bind fb_ctx fb_ctxcolor_fv_chk u_ctxcolor_fv_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .line_start_i(line_start),
    .line_comp_i(line_comp),
    .clear_i(ctx_clear),
    .run_index_wr_en_i(run_index_wr_en),
    .run_index_wr_i(run_index_wr),
    .run_index_i(run_index)
);
