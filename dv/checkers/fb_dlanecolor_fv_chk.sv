module fb_dlanecolor_fv_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic line_start_i,
    input logic line_close_i,
    input logic [1:0] line_comp_i,
    input logic line_color_i,
    input logic line_raw_i,
    input logic line_reset_i,
    input logic clear_i,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_wr_i,
    input logic [4:0] run_index_i,
    input logic [3:0] run_j_i,
    input logic [3:0] run_j_after_i,
    input logic run_enter_i,
    input logic running_i,
    input logic run_busy_i,
    input logic interrupt_i
);

  // J table of the bitstream specification
  function automatic logic [3:0] j_of(input logic [4:0] index);
    logic [3:0] table_j[32] = '{
        4'd0, 4'd0, 4'd0, 4'd0, 4'd1, 4'd1, 4'd1, 4'd1, 4'd2, 4'd2, 4'd2, 4'd2, 4'd3, 4'd3, 4'd3, 4'd3,
        4'd4, 4'd4, 4'd5, 4'd5, 4'd6, 4'd6, 4'd7, 4'd7, 4'd8, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14, 4'd15
    };
    return table_j[index];
  endfunction

  logic open;
  logic after_start;
  logic lined;
  logic [1:0] comp_line;
  logic color_line;
  logic raw_line;
  logic reset_line;
  logic [4:0] run_index[3];

  // RUNindex of each component as a plain array, all three reset by a line that begins with a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open <= 1'b0;
      after_start <= 1'b0;
      lined <= 1'b0;
      comp_line <= 2'd0;
      color_line <= 1'b0;
      raw_line <= 1'b0;
      reset_line <= 1'b0;
      for (int comp = 0; comp < 3; comp++) run_index[comp] <= '0;
    end else begin
      after_start <= line_start_i;
      if (line_start_i) begin
        open <= 1'b1;
        lined <= 1'b1;
        comp_line <= line_comp_i;
        color_line <= line_color_i;
        raw_line <= line_raw_i;
        reset_line <= line_reset_i;
      end else if (line_close_i) begin
        open <= 1'b0;
      end
      if (line_start_i && line_reset_i) begin
        for (int comp = 0; comp < 3; comp++) run_index[comp] <= '0;
      end else if (run_index_wr_en_i && line_comp_i <= 2'd2) begin
        run_index[line_comp_i] <= run_index_wr_i;
      end
    end
  end

  logic [4:0] own;
  logic [4:0] own_after;

  assign own = run_index[comp_line];
  assign own_after = (own == 5'd31) ? own : own + 5'd1;

  // inside a decoded line the store holds the RUNindex of the line's component
  a_run_index_own_component :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open && !raw_line && !(after_start && reset_line) |-> run_index_i == own &&
      run_j_i == j_of(own) && run_j_after_i == j_of(own_after))
  else $error("dlane: RUNindex %0d in the store, component %0d holds %0d", run_index_i, comp_line, own);

  a_clear_after_reset_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i == (after_start && reset_line))
  else $error("dlane: context clear not one cycle after the start of a line that begins with a reset");

  // what the proof assumes of the sequencer, the line state machine and the run unit
  a_line_start_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_start_i |-> !open && line_comp_i <= 2'd2 && (line_color_i || line_comp_i == 2'd0))
  else $error("dlane: line started inside a line, or with component %0d", line_comp_i);

  a_color_change_resets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_start_i && lined && line_color_i != color_line |-> line_reset_i)
  else $error("dlane: color flag changed without a context reset");

  a_close_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_close_i |-> open)
  else $error("dlane: line closed outside a line");

  a_fields_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open |-> line_comp_i == comp_line && line_color_i == color_line && line_raw_i == raw_line &&
      line_reset_i == reset_line)
  else $error("dlane: line fields changed inside a line");

  a_run_index_write_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_index_wr_en_i |-> open && !raw_line && !after_start)
  else $error("dlane: RUNindex written outside a decoded line or in the cycle after its start");

  // the run unit reads the index only after the clear has landed
  a_run_index_read_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_start_i || after_start |-> !run_enter_i && !running_i && !run_busy_i && !interrupt_i)
  else $error("dlane: run unit active in a line's first two cycles");

endmodule

bind fb_dlane fb_dlanecolor_fv_chk u_dlanecolor_fv_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .line_start_i(line_start),
    .line_close_i(line_close),
    .line_comp_i(line_comp_q),
    .line_color_i(line_color_q),
    .line_raw_i(line_raw_q),
    .line_reset_i(line_reset_q),
    .clear_i(ctx_clear),
    .run_index_wr_en_i(run_index_write),
    .run_index_wr_i(run_index_next),
    .run_index_i(run_index),
    .run_j_i(run_j_now),
    .run_j_after_i(run_j_after),
    .run_enter_i(d_fire && loop_run),
    .running_i(running),
    .run_busy_i(run_index_busy_q),
    .interrupt_i(ri_fire)
);
