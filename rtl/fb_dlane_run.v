module fb_dlane_run (
    clk_i,
    rst_ni,
    enter_i,
    active_i,
    x_i,
    sw_i,
    base_i,
    shift_i,
    xform_i,
    code_i,
    ready_i,
    exhausted_i,
    run_index_i,
    interrupt_i,
    run_j_o,
    consume_o,
    consume_bits_o,
    overflow_o,
    target_o,
    bits_done_o,
    settle_o,
    end_of_line_o,
    fill_o,
    chunk_end_o,
    fill_mask_o,
    line_end_o,
    index_busy_o,
    two_o,
    run_index_wr_o,
    run_index_o
);

  `include "fb_defs.vh"

  localparam integer X_W = PX_X_W + 1;
  localparam integer TARGET_W = 17;
  localparam integer REMAINDER_W = 15;
  localparam integer CODE_W = 32;
  localparam integer CONSUME_W = 8;

  input wire clk_i;
  input wire rst_ni;

  input wire enter_i;
  input wire active_i;
  input wire [X_W-1:0] x_i;
  input wire [X_W-1:0] sw_i;
  input wire [WORD_ADDR_W:0] base_i;
  input wire shift_i;
  input wire xform_i;

  input wire [CODE_W-1:0] code_i;
  input wire ready_i;
  input wire exhausted_i;

  input wire [RUN_INDEX_W-1:0] run_index_i;
  input wire interrupt_i;

  output wire [RUN_J_W-1:0] run_j_o;
  output wire consume_o;
  output wire [CONSUME_W-1:0] consume_bits_o;
  output wire overflow_o;
  output wire [TARGET_W-1:0] target_o;
  output wire bits_done_o;
  output wire settle_o;
  output wire end_of_line_o;
  output wire fill_o;
  output wire [X_W-1:0] chunk_end_o;
  output wire [PX_PER_WORD-1:0] fill_mask_o;
  output wire line_end_o;
  output wire index_busy_o;
  output wire two_o;
  output reg run_index_wr_o;
  output reg [RUN_INDEX_W-1:0] run_index_o;

  reg [TARGET_W-1:0] target_q;
  reg bits_done_q;
  reg end_of_line_q;
  reg [TARGET_W-1:0] left_q;
  reg index_busy_q;

  wire [TARGET_W-1:0] segment;
  wire eol_start;
  wire one;
  wire [TARGET_W-1:0] remainder;
  wire [TARGET_W-1:0] target_next;
  wire overflow;
  wire [X_W-1:0] chunk_end_word;
  wire [X_W-4:0] x_word;
  wire [X_W-4:0] base_word;
  wire fill_ok;
  wire [TARGET_W-1:0] x_wide;

  fb_jtab u_jtab (
      .index_i(run_index_i),
      .j_o(run_j_o)
  );

  // J of the symbol after a '1', with RUNindex one step on
  wire [RUN_INDEX_W-1:0] index_after;
  wire [RUN_J_W-1:0] j_after;

  assign index_after = (run_index_i == 5'd31) ? run_index_i : run_index_i + 1'b1;

  fb_jtab u_jtab_after (
      .index_i(index_after),
      .j_o(j_after)
  );

  // segments of 2^J[RUNindex] pixels for each '1', a '0' and J bits end the run; up to two symbols
  // are taken a cycle, the first in the cycle that enters the run
  wire bits_done;
  wire one_after;
  wire [TARGET_W-1:0] segment_after;
  wire [TARGET_W-1:0] remainder_after;
  wire [TARGET_W-1:0] step_one;
  wire [TARGET_W-1:0] step_two;
  wire [TARGET_W-1:0] sw_wide;

  assign bits_done = !enter_i && bits_done_q;
  assign segment = {{(TARGET_W - 1) {1'b0}}, 1'b1} << run_j_o;
  assign eol_start = enter_i && exhausted_i;
  assign consume_o = (active_i || enter_i) && !bits_done && !eol_start && ready_i;
  assign one = code_i[CODE_W-1];
  assign remainder = (run_j_o == {RUN_J_W{1'b0}}) ? {TARGET_W{1'b0}} :
      ({{(TARGET_W - REMAINDER_W) {1'b0}}, code_i[CODE_W-2-:REMAINDER_W]} >> (4'd15 - run_j_o));
  assign one_after = code_i[CODE_W-2];
  assign segment_after = {{(TARGET_W - 1) {1'b0}}, 1'b1} << j_after;
  assign remainder_after = (j_after == {RUN_J_W{1'b0}}) ? {TARGET_W{1'b0}} :
      ({{(TARGET_W - REMAINDER_W) {1'b0}}, code_i[CODE_W-3-:REMAINDER_W]} >> (4'd15 - j_after));
  assign step_one = one ? segment : remainder;
  assign step_two = segment + (one_after ? segment_after : remainder_after);
  assign sw_wide = {{(TARGET_W - X_W) {1'b0}}, sw_i};

  // sums from both bases ahead of the late entry select
  wire [TARGET_W-1:0] next_one_x;
  wire [TARGET_W-1:0] next_one_run;
  wire [TARGET_W-1:0] next_two_x;
  wire [TARGET_W-1:0] next_two_run;
  wire two_x;
  wire two_run;
  wire two;
  wire [TARGET_W-1:0] target_two;

  assign next_one_x = x_wide + step_one;
  assign next_one_run = target_q + step_one;
  assign next_two_x = x_wide + step_two;
  assign next_two_run = target_q + step_two;
  assign two_x = one && (next_two_x < sw_wide);
  assign two_run = one && (next_two_run < sw_wide);
  assign two = active_i ? two_run : two_x;
  assign target_next = enter_i ? next_one_x : next_one_run;
  assign target_two = enter_i ? next_two_x : next_two_run;
  assign overflow = target_next >= sw_wide;
  assign overflow_o = consume_o && overflow;
  assign consume_bits_o = two ? (one_after ? 8'd2 : ({4'd0, j_after} + 8'd2)) :
      (one ? 8'd1 : ({4'd0, run_j_o} + 8'd1));
  assign two_o = two;

  // run ends with no pixel left to write
  assign settle_o = consume_o && !one && !overflow && (target_next == x_wide);

  // the run's pixels are written up to a word boundary a cycle; the row above must keep up, except
  // for a run to the end of the line, which no interruption pixel follows, unless the line is
  // transformed, whose run pixels are formed from component 0's word beside the row above
  assign x_wide = {{(TARGET_W - X_W) {1'b0}}, x_i};
  assign x_word = x_i[X_W-1:3];
  assign base_word = {{(X_W - 4 - WORD_ADDR_W) {1'b0}}, base_i};
  assign chunk_end_word = {x_word + 1'b1, 3'b000};
  assign chunk_end_o = ({{(TARGET_W - X_W) {1'b0}}, chunk_end_word} < target_q) ? chunk_end_word :
      target_q[X_W-1:0];
  assign fill_ok = (x_word == base_word) || ((x_word == base_word + 1'b1) && shift_i);
  assign fill_o = active_i && (x_wide < target_q) && (fill_ok || (end_of_line_q && !xform_i));
  assign line_end_o = active_i && bits_done_q && end_of_line_q && !fill_o && (x_wide == target_q);

  genvar m;
  generate
    for (m = 0; m < PX_PER_WORD; m = m + 1) begin : g_fill_mask
      wire [X_W-1:0] position;
      assign position = {x_word, 3'b000} + m;
      assign fill_mask_o[m] = (position >= x_i) && (position < chunk_end_o);
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= {TARGET_W{1'b0}};
      bits_done_q <= 1'b0;
      end_of_line_q <= 1'b0;
      left_q <= {TARGET_W{1'b0}};
      index_busy_q <= 1'b0;
    end else begin
      if (index_busy_q) begin
        if (left_q >= segment) begin
          left_q <= left_q - segment;
        end else begin
          index_busy_q <= 1'b0;
        end
      end
      if (enter_i || active_i) begin
        if (enter_i) begin
          target_q <= x_wide;
          bits_done_q <= 1'b0;
          end_of_line_q <= 1'b0;
        end
        if (eol_start) begin
          target_q <= {{(TARGET_W - X_W) {1'b0}}, sw_i};
          left_q <= {{(TARGET_W - X_W) {1'b0}}, sw_i - x_i};
          index_busy_q <= 1'b1;
          bits_done_q <= 1'b1;
          end_of_line_q <= 1'b1;
        end else if (consume_o && two) begin
          target_q <= target_two;
          if (!one_after) begin
            bits_done_q <= 1'b1;
          end
        end else if (consume_o && !overflow) begin
          target_q <= target_next;
          if (!one) begin
            bits_done_q <= 1'b1;
          end
        end
      end
    end
  end

  // run index: segments of a run, the interruption pixel, runs to the end of the line
  always @(*) begin
    run_index_wr_o = 1'b0;
    run_index_o = run_index_i;
    if (index_busy_q && (left_q >= segment)) begin
      run_index_wr_o = run_index_i != 5'd31;
      run_index_o = run_index_i + 1'b1;
    end else if (consume_o && two && one_after) begin
      run_index_wr_o = run_index_i != 5'd31;
      run_index_o = (index_after == 5'd31) ? index_after : index_after + 1'b1;
    end else if (consume_o && one && !overflow) begin
      run_index_wr_o = run_index_i != 5'd31;
      run_index_o = index_after;
    end else if (interrupt_i) begin
      run_index_wr_o = run_index_i != {RUN_INDEX_W{1'b0}};
      run_index_o = run_index_i - 1'b1;
    end
  end

  assign target_o = target_q;
  assign bits_done_o = bits_done_q;
  assign end_of_line_o = end_of_line_q;
  assign index_busy_o = index_busy_q;

endmodule
