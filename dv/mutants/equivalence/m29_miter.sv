module miter (
  clk_i, rst_ni, enter_i, active_i, x_i, sw_i, base_i, shift_i, code_i, ready_i, exhausted_i, run_index_i, interrupt_i
);
  `include "fb_defs.vh"
  localparam integer X_W = PX_X_W + 1;
  localparam integer TARGET_W = 17;
  localparam integer CODE_W = 32;
  localparam integer CONSUME_W = 8;
  input wire  clk_i;
  input wire  rst_ni;
  input wire  enter_i;
  input wire  active_i;
  input wire [X_W-1:0] x_i;
  input wire [X_W-1:0] sw_i;
  input wire [WORD_ADDR_W:0] base_i;
  input wire  shift_i;
  input wire [CODE_W-1:0] code_i;
  input wire  ready_i;
  input wire  exhausted_i;
  input wire [RUN_INDEX_W-1:0] run_index_i;
  input wire  interrupt_i;
  wire [RUN_J_W-1:0] gold_run_j_o;
  wire [RUN_J_W-1:0] gate_run_j_o;
  wire  gold_consume_o;
  wire  gate_consume_o;
  wire [CONSUME_W-1:0] gold_consume_bits_o;
  wire [CONSUME_W-1:0] gate_consume_bits_o;
  wire  gold_overflow_o;
  wire  gate_overflow_o;
  wire [TARGET_W-1:0] gold_target_o;
  wire [TARGET_W-1:0] gate_target_o;
  wire  gold_bits_done_o;
  wire  gate_bits_done_o;
  wire  gold_settle_o;
  wire  gate_settle_o;
  wire  gold_end_of_line_o;
  wire  gate_end_of_line_o;
  wire  gold_fill_o;
  wire  gate_fill_o;
  wire [X_W-1:0] gold_chunk_end_o;
  wire [X_W-1:0] gate_chunk_end_o;
  wire [PX_PER_WORD-1:0] gold_fill_mask_o;
  wire [PX_PER_WORD-1:0] gate_fill_mask_o;
  wire  gold_line_end_o;
  wire  gate_line_end_o;
  wire  gold_index_busy_o;
  wire  gate_index_busy_o;
  wire  gold_run_index_wr_o;
  wire  gate_run_index_wr_o;
  wire [RUN_INDEX_W-1:0] gold_run_index_o;
  wire [RUN_INDEX_W-1:0] gate_run_index_o;
  fb_dlane_run_gold gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enter_i(enter_i),
      .active_i(active_i),
      .x_i(x_i),
      .sw_i(sw_i),
      .base_i(base_i),
      .shift_i(shift_i),
      .code_i(code_i),
      .ready_i(ready_i),
      .exhausted_i(exhausted_i),
      .run_index_i(run_index_i),
      .interrupt_i(interrupt_i),
      .run_j_o(gold_run_j_o),
      .consume_o(gold_consume_o),
      .consume_bits_o(gold_consume_bits_o),
      .overflow_o(gold_overflow_o),
      .target_o(gold_target_o),
      .bits_done_o(gold_bits_done_o),
      .settle_o(gold_settle_o),
      .end_of_line_o(gold_end_of_line_o),
      .fill_o(gold_fill_o),
      .chunk_end_o(gold_chunk_end_o),
      .fill_mask_o(gold_fill_mask_o),
      .line_end_o(gold_line_end_o),
      .index_busy_o(gold_index_busy_o),
      .run_index_wr_o(gold_run_index_wr_o),
      .run_index_o(gold_run_index_o),
      .state_o(gold_state)
  );
  fb_dlane_run_mutant gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enter_i(enter_i),
      .active_i(active_i),
      .x_i(x_i),
      .sw_i(sw_i),
      .base_i(base_i),
      .shift_i(shift_i),
      .code_i(code_i),
      .ready_i(ready_i),
      .exhausted_i(exhausted_i),
      .run_index_i(run_index_i),
      .interrupt_i(interrupt_i),
      .run_j_o(gate_run_j_o),
      .consume_o(gate_consume_o),
      .consume_bits_o(gate_consume_bits_o),
      .overflow_o(gate_overflow_o),
      .target_o(gate_target_o),
      .bits_done_o(gate_bits_done_o),
      .settle_o(gate_settle_o),
      .end_of_line_o(gate_end_of_line_o),
      .fill_o(gate_fill_o),
      .chunk_end_o(gate_chunk_end_o),
      .fill_mask_o(gate_fill_mask_o),
      .line_end_o(gate_line_end_o),
      .index_busy_o(gate_index_busy_o),
      .run_index_wr_o(gate_run_index_wr_o),
      .run_index_o(gate_run_index_o),
      .state_o(gate_state)
  );
  wire [2*TARGET_W+2:0] gold_state;
  wire [2*TARGET_W+2:0] gate_state;

  // both copies start in reset
  reg start_q = 1'b1;
  always @(posedge clk_i) start_q <= 1'b0;
  always @(*) assume (rst_ni == !start_q);

  // the cycle after reset ends
  reg first_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) first_q <= 1'b1;
    else first_q <= 1'b0;
  end
  always @(*) begin
    if (rst_ni) begin
      // the copies differ at most in the busy flag of the first cycle, with nothing left
      assert (gold_state[2*TARGET_W+2:1] == gate_state[2*TARGET_W+2:1]);
      if (!first_q) assert (gold_state[0] == gate_state[0]);
      if (first_q) assert (gate_state[TARGET_W:1] == 0);
      assert (gold_run_j_o == gate_run_j_o);
      assert (gold_consume_o == gate_consume_o);
      assert (gold_consume_bits_o == gate_consume_bits_o);
      assert (gold_overflow_o == gate_overflow_o);
      assert (gold_target_o == gate_target_o);
      assert (gold_bits_done_o == gate_bits_done_o);
      assert (gold_settle_o == gate_settle_o);
      assert (gold_end_of_line_o == gate_end_of_line_o);
      assert (gold_fill_o == gate_fill_o);
      assert (gold_chunk_end_o == gate_chunk_end_o);
      assert (gold_fill_mask_o == gate_fill_mask_o);
      assert (gold_line_end_o == gate_line_end_o);
      if (!first_q) assert (gold_index_busy_o == gate_index_busy_o);
      assert (gold_run_index_wr_o == gate_run_index_wr_o);
      assert (gold_run_index_o == gate_run_index_o);
    end
  end
endmodule
