module tb_fb_rate;

  import fb_tb_pkg::*;

  parameter int LANES = 4;
  parameter int MAX_BITS = 16;
  parameter int ADDR_W = 32;
  parameter int REQUESTS = 3000;

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  logic clk = 1'b0;
  // starts high so that the reset at time 0 is an edge
  logic rst_n = 1'b1;
  bit reset_released = 1'b0;
  logic [2*ENC_CFG_W-1:0] enc_cfg = '0;
  logic enc_start = 1'b0;
  logic [LANES-1:0] near_req = '0;
  logic [LANES-1:0] near_parity = '0;
  logic [LANES-1:0] near_ack;
  logic [LANES*NEAR_W-1:0] near;
  logic [LANES-1:0] line_done = '0;
  logic [LANES*PKT_LEN_W-1:0] line_bits = '0;
  logic [LANES-1:0] line_parity = '0;
  logic [LANES*8-1:0] store_beats = '0;

  always #5 clk = ~clk;

  fb_rate #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enc_cfg_i(enc_cfg),
      .enc_start_i(enc_start),
      .ctx_near_req_i(near_req),
      .ctx_near_parity_i(near_parity),
      .rate_near_ack_o(near_ack),
      .rate_near_o(near),
      .pack_line_done_i(line_done),
      .pack_line_bits_i(line_bits),
      .pack_line_parity_i(line_parity),
      .pack_store_beats_i(store_beats)
  );


  // reference controller, from the rate control rules
  int model_near[LANES];
  int model_fill[LANES];
  int answers = 0;
  int steps_up = 0;
  int steps_down = 0;
  int locked_answers = 0;
  int ceiling_answers = 0;

  function automatic int cfg_field(input int copy, input int lsb, input int width);
    return int'((enc_cfg >> (copy * ENC_CFG_W + lsb)) & ((64'd1 << width) - 1));
  endfunction

  int pending_near[LANES];
  bit pending[LANES];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        // a request answered in this cycle
        if (near_req[lane] && !pending[lane] && !near_ack[lane]) begin
          automatic int copy = near_parity[lane];
          automatic bit locked = (cfg_field(copy, EC_LOCK_LSB, 8) >> lane) & 1;
          automatic int ceiling = cfg_field(copy, EC_CEIL_LSB, NEAR_W);
          automatic bit enabled = cfg_field(copy, EC_RATE_EN_BIT, 1);
          automatic int low = cfg_field(copy, EC_RATE_LO_LSB, 16);
          automatic int high = cfg_field(copy, EC_RATE_HI_LSB, 16);
          automatic int watermark = cfg_field(copy, EC_WATERMARK_LSB, 8);
          automatic int beats = store_beats[lane*8+:8];
          automatic int stepped = model_near[lane];
          if (model_fill[lane] > high || beats > watermark) begin
            if (stepped < 15) stepped++;
          end else if (model_fill[lane] < low && beats < watermark) begin
            if (stepped > 0) stepped--;
          end
          if (stepped > ceiling) stepped = ceiling;
          if (locked) begin
            pending_near[lane] = 0;
            locked_answers++;
          end else if (!enabled) begin
            pending_near[lane] = ceiling;
            ceiling_answers++;
          end else begin
            if (stepped > model_near[lane]) steps_up++;
            if (stepped < model_near[lane]) steps_down++;
            pending_near[lane] = stepped;
            model_near[lane]   = stepped;
          end
          pending[lane] = 1'b1;
        end
        if (near_ack[lane]) begin
          if (!pending[lane]) begin
            fail("rate", $sformatf("lane %0d ack without a request", lane));
          end else if (near[lane*NEAR_W+:NEAR_W] !== pending_near[lane]) begin
            fail("rate", $sformatf(
                 "lane %0d NEAR %0d expected %0d",
                 lane,
                 near[lane*NEAR_W+:NEAR_W],
                 pending_near[lane]
                 ));
          end
          pending[lane] = 1'b0;
          answers++;
        end
        // virtual buffer
        if (line_done[lane]) begin
          automatic int budget = cfg_field(line_parity[lane], EC_BUDGET_LSB, 16);
          model_fill[lane] += line_bits[lane*PKT_LEN_W+:PKT_LEN_W] - budget;
          if (model_fill[lane] < 0) model_fill[lane] = 0;
        end
      end
      if (enc_start) begin
        for (int lane = 0; lane < LANES; lane++) begin
          model_near[lane] = 0;
          model_fill[lane] = 0;
        end
      end
    end
  end

  // lanes: request, hold until the ack, then a line result some time later
  int requests_sent = 0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    initial begin
      wait (reset_released);
      while (requests_sent < REQUESTS) begin
        automatic int wait_cycles = 0;
        repeat (rand_range(0, 4)) @(posedge clk);
        near_parity[lane] <= $urandom % 2;
        near_req[lane] <= 1'b1;
        do begin
          @(posedge clk);
          wait_cycles++;
        end while (!near_ack[lane]);
        near_req[lane] <= 1'b0;
        if (wait_cycles > 3)
          fail("rate", $sformatf("lane %0d waited %0d cycles", lane, wait_cycles));
        requests_sent++;
        repeat (rand_range(1, 6)) @(posedge clk);
        line_bits[lane*PKT_LEN_W+:PKT_LEN_W] <= PKT_LEN_W'(chance(
            50
        ) ? rand_range(
            0, 2000
        ) : rand_range(
            3000, 7680
        ));
        line_parity[lane] <= $urandom % 2;
        store_beats[lane*8+:8] <= 8'(rand_range(0, 126));
        line_done[lane] <= 1'b1;
        @(posedge clk);
        line_done[lane] <= 1'b0;
      end
    end
  end

  task automatic set_copy(input int copy, input int ceiling, input int lock, input bit enabled,
                          input int budget, input int low, input int high, input int watermark);
    enc_cfg[copy*ENC_CFG_W+EC_CEIL_LSB+:NEAR_W] = NEAR_W'(ceiling);
    enc_cfg[copy*ENC_CFG_W+EC_LOCK_LSB+:8] = 8'(lock);
    enc_cfg[copy*ENC_CFG_W+EC_RATE_EN_BIT] = enabled;
    enc_cfg[copy*ENC_CFG_W+EC_BUDGET_LSB+:16] = 16'(budget);
    enc_cfg[copy*ENC_CFG_W+EC_RATE_LO_LSB+:16] = 16'(low);
    enc_cfg[copy*ENC_CFG_W+EC_RATE_HI_LSB+:16] = 16'(high);
    enc_cfg[copy*ENC_CFG_W+EC_WATERMARK_LSB+:8] = 8'(watermark);
  endtask

  initial begin
    rst_n = 1'b0;
    test_name = $sformatf("fb_rate LANES=%0d", LANES);
    for (int lane = 0; lane < LANES; lane++) begin
      model_near[lane] = 0;
      model_fill[lane] = 0;
      pending[lane] = 1'b0;
    end
    set_copy(0, 9, 'h1, 1'b1, 3600, 2000, 6000, 60);
    set_copy(1, 3, 'h2, 1'b0, 3600, 2000, 6000, 60);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_released <= 1'b1;
    wait (requests_sent >= REQUESTS / 2);
    // a start in mid-traffic clears the controller, then the ceiling drops
    @(posedge clk);
    enc_start <= 1'b1;
    @(posedge clk);
    enc_start <= 1'b0;
    wait (near_req == '0 && line_done == '0);
    set_copy(0, 2, 'h4, 1'b1, 3000, 500, 9000, 20);
    fork
      wait (requests_sent >= REQUESTS);
      repeat (200000) @(posedge clk);
    join_any
    disable fork;
    repeat (20) @(posedge clk);
    if (requests_sent < REQUESTS) fail("rate", "requests stalled");
    if (steps_up == 0 || steps_down == 0 || locked_answers == 0 || ceiling_answers == 0) begin
      fail("rate", "a rule was not exercised");
    end
    report_result($sformatf(
                  "%0d answers, %0d up, %0d down, %0d locked, %0d at the ceiling",
                  answers,
                  steps_up,
                  steps_down,
                  locked_answers,
                  ceiling_answers
                  ));
    $finish;
  end

endmodule
