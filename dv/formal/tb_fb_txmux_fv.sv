`timescale 1ns / 100ps

module tb_fb_txmux_fv;

`ifdef TB_LANES
  localparam int LANES = `TB_LANES;
`else
  localparam int LANES = 4;
`endif
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  logic [LANES*128-1:0] lane_data;
  logic [LANES-1:0] lane_last;
  logic [LANES-1:0] lane_frame_end;
  logic [127:0] tx_data;
  logic tx_last;
  logic tx_valid;
  logic tx_ready;
  logic line_event;
  logic frame_event;
  logic busy;

  fb_txmux #(
      .LANES(LANES),
      .MAX_BITS(8)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pack_tx_tvalid_i(lane_valid),
      .txm_tx_tready_o(lane_ready),
      .pack_tx_tdata_i(lane_data),
      .pack_tx_tlast_i(lane_last),
      .pack_tx_frame_end_i(lane_frame_end),
      .tx_tdata_o(tx_data),
      .tx_tlast_o(tx_last),
      .tx_tvalid_o(tx_valid),
      .tx_tready_i(tx_ready),
      .evt_enc_line_o(line_event),
      .evt_enc_frame_o(frame_event),
      .txm_busy_o(busy)
  );

  // lane sources: packets of 1 to 8 beats, offered after a random pause and then without gaps, each
  // lane in coding order through frames of random mode and height; beat 0 is a packet header
  localparam int FRAMES = 4096;
  int frame_mode[FRAMES];
  int frame_height[FRAMES];
  int lane_frame[LANES];
  int lane_line[LANES];
  int lane_comp[LANES];
  int color_packets;
  int beats_left[LANES];
  int pause[LANES];
  int beats_in;
  int beats_out;
  int ready_percent;

  function automatic logic [127:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [127:0] header_beat(input int lane);
    logic [127:0] beat = random_beat();
    int mode = frame_mode[lane_frame[lane]];
    beat[15:0] = 16'hFB5A;
    beat[19:16] = (mode != 0) ? 4'd2 : 4'd1;
    beat[39:24] = 16'(lane_frame[lane]);
    beat[51:40] = 12'(lane_line[lane]);
    beat[54:52] = 3'(lane);
    beat[59:58] = 2'(lane_comp[lane]);
    beat[61:60] = 2'(mode);
    return beat;
  endfunction

  // the next component-line of a lane, and whether the current one ends its frame
  function automatic bit frame_ends(input int lane);
    return lane_line[lane] == frame_height[lane_frame[lane]] - 1 &&
        lane_comp[lane] == ((frame_mode[lane_frame[lane]] != 0) ? 2 : 0);
  endfunction

  task automatic advance(input int lane);
    if (frame_mode[lane_frame[lane]] != 0) color_packets++;
    if (frame_mode[lane_frame[lane]] != 0 && lane_comp[lane] < 2) begin
      lane_comp[lane]++;
    end else begin
      lane_comp[lane] = 0;
      lane_line[lane]++;
      if (lane_line[lane] == frame_height[lane_frame[lane]]) begin
        lane_line[lane]  = 0;
        lane_frame[lane] = (lane_frame[lane] + 1) % FRAMES;
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
      lane_last <= '0;
      lane_frame_end <= '0;
      tx_ready <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        beats_left[lane] = 0;
        pause[lane] = 0;
        lane_frame[lane] = 0;
        lane_line[lane] = 0;
        lane_comp[lane] = 0;
      end
    end else begin
      if (tx_valid && tx_ready) beats_out++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_valid[lane] && lane_ready[lane]) begin
          beats_in++;
          beats_left[lane]--;
          if (beats_left[lane] == 0) begin
            lane_valid[lane] <= 1'b0;
            advance(lane);
            pause[lane] = ($urandom_range(3) == 0) ? $urandom_range(20) : 0;
          end else begin
            lane_data[lane*128+:128] <= random_beat();
            lane_last[lane] <= beats_left[lane] == 1;
          end
        end else if (!lane_valid[lane]) begin
          if (pause[lane] == 0) begin
            beats_left[lane] = 1 + $urandom_range(7);
            lane_valid[lane] <= 1'b1;
            lane_frame_end[lane] <= frame_ends(lane);
            lane_data[lane*128+:128] <= header_beat(lane);
            lane_last[lane] <= beats_left[lane] == 1;
          end else begin
            pause[lane]--;
          end
        end
      end
      tx_ready <= $urandom_range(99) < ready_percent;
    end
  end

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int errors_before;
    beats_in = 0;
    beats_out = 0;
    color_packets = 0;
    ready_percent = 70;
    for (int frame = 0; frame < FRAMES; frame++) begin
      frame_mode[frame]   = $urandom_range(2);
      frame_height[frame] = 1 + $urandom_range(3);
    end
    restart();
    repeat (CYCLES / 2) @(posedge clk);

    // reset in mid-traffic, then full speed and heavy backpressure
    restart();
    beats_in = 0;
    beats_out = 0;
    ready_percent = 100;
    repeat (CYCLES / 4) @(posedge clk);
    ready_percent = 20;
    repeat (CYCLES / 4) @(posedge clk);

    ready_percent = 100;
    repeat (200) @(posedge clk);
    errors_before = 0;
    if (beats_in < 1000) begin
      $error("txmux: only %0d beats went through", beats_in);
      errors_before++;
    end
    if (color_packets < 100) begin
      $error("txmux: only %0d color packets", color_packets);
      errors_before++;
    end
    if (beats_out + 1 < beats_in) begin
      $error("txmux: %0d beats taken, %0d sent", beats_in, beats_out);
      errors_before++;
    end
    $display("%s tb_fb_txmux_fv lanes %0d: %0d beats taken, %0d sent", (errors_before == 0) ? "PASS" : "FAIL",
             LANES, beats_in, beats_out);
    $finish;
  end

endmodule
