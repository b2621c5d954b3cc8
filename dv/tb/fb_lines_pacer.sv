module fb_lines_pacer #(
    parameter string NAME = "pacer"
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic lines_ready_o,
    output logic frame_start_o
);

  longint unsigned cycle = 0;
  longint unsigned pulse_cycle[$];
  int unsigned pulses = 0;
  bit busy = 1'b0;

  initial begin
    lines_ready_o = 1'b0;
    frame_start_o = 1'b0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void clear_log();
    pulse_cycle.delete();
    pulses = 0;
  endfunction

  // one pulse, frame_start on line 0, driven on the falling edge
  task automatic pulse(input bit frame_start);
    @(negedge clk_i);
    lines_ready_o = 1'b1;
    frame_start_o = frame_start;
    pulse_cycle.push_back(cycle);
    pulses++;
    @(negedge clk_i);
    lines_ready_o = 1'b0;
    frame_start_o = 1'b0;
  endtask

  // period 0 or 1 sends every line back to back; skip_line loses one pulse (none when negative)
  task automatic run_frame(input int unsigned height, input int unsigned period, input int skip_line = -1);
    int unsigned line = 0;
    longint unsigned next_cycle;
    busy = 1'b1;
    @(negedge clk_i);
    next_cycle = cycle;
    while (line < height) begin
      if (cycle >= next_cycle) begin
        if (int'(line) == skip_line) begin
          lines_ready_o = 1'b0;
          frame_start_o = 1'b0;
          pulse_cycle.push_back(0);
        end else begin
          lines_ready_o = 1'b1;
          frame_start_o = (line == 0);
          pulse_cycle.push_back(cycle);
          pulses++;
        end
        line++;
        next_cycle = cycle + ((period == 0) ? 1 : period);
      end else begin
        lines_ready_o = 1'b0;
        frame_start_o = 1'b0;
      end
      @(negedge clk_i);
    end
    lines_ready_o = 1'b0;
    frame_start_o = 1'b0;
    busy = 1'b0;
  endtask

  // one pulse a cycle in consecutive cycles, frame_start where the list sets it
  task automatic run_pulses(input bit frame_starts[$]);
    busy = 1'b1;
    foreach (frame_starts[i]) begin
      @(negedge clk_i);
      lines_ready_o = 1'b1;
      frame_start_o = frame_starts[i];
      pulse_cycle.push_back(cycle);
      pulses++;
    end
    @(negedge clk_i);
    lines_ready_o = 1'b0;
    frame_start_o = 1'b0;
    busy = 1'b0;
  endtask

endmodule
