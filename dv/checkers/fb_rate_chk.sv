module fb_rate_chk #(
    parameter int LANES = 8,
    parameter int MAX_BITS = 16,
    parameter int ADDR_W = 32,
    parameter int CFG_W = 2 * (189 + 32),
    parameter int FILL_W = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CFG_W-1:0] enc_cfg_i,
    input logic enc_start_i,
    input logic [LANES-1:0] ctx_near_req_i,
    input logic [LANES-1:0] ctx_near_parity_i,
    input logic [LANES-1:0] rate_near_ack_o,
    input logic [LANES*4-1:0] rate_near_o,
    input logic [LANES-1:0] pack_line_done_i,
    input logic [LANES*13-1:0] pack_line_bits_i,
    input logic [LANES-1:0] pack_line_parity_i,
    input logic [LANES*8-1:0] pack_store_beats_i
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  localparam longint FILL_LIMIT = (64'd1 << FILL_W) - 1;

  initial begin
    if (CFG_W != 2 * ENC_CFG_W) $fatal(1, "fb_rate_chk: configuration width %0d, expected %0d", CFG_W, 2 * ENC_CFG_W);
  end

  function automatic int cfg_field(input int copy, input int lsb, input int width);
    logic [15:0] raw;
    raw = enc_cfg_i[copy*ENC_CFG_W+lsb+:16];
    return int'(raw & 16'((32'd1 << width) - 1));
  endfunction

  // shadow of the controller, from the rate control rules
  int shadow_near[LANES];
  longint shadow_fill[LANES];
  int held_answer[LANES];
  bit waiting[LANES];

  // decisions under rate control by their reason, reported at the end
  int unsigned up_by_fill = 0;
  int unsigned up_by_beats = 0;
  int unsigned down_steps = 0;
  int unsigned rate_decisions = 0;
  int unsigned beats_max = 0;

  // lengths as reported, for the testbench to match against the packets it sees
  int reported_bits[LANES][$];

  final begin
    if (rate_decisions != 0) begin
      $display("NOTE rate_chk: %0d decisions under rate control, %0d up on V, %0d up on beats alone, %0d down",
               rate_decisions, up_by_fill, up_by_beats, down_steps);
      $display("NOTE rate_chk: at most %0d beats waiting at a decision", beats_max);
    end
  end

  // the answer to a request, taken in the request's first cycle and held until the ack
  function automatic int answer_now(input int lane, output int stepped);
    int copy = ctx_near_parity_i[lane];
    bit locked = ((cfg_field(copy, EC_LOCK_LSB, EC_LOCK_W) >> lane) & 1) != 0;
    bit enabled = cfg_field(copy, EC_RATE_EN_BIT, 1) != 0;
    int ceiling = cfg_field(copy, EC_CEIL_LSB, NEAR_W);
    int lower = cfg_field(copy, EC_RATE_LO_LSB, EC_RATE_THRESH_W);
    int upper = cfg_field(copy, EC_RATE_HI_LSB, EC_RATE_THRESH_W);
    int watermark = cfg_field(copy, EC_WATERMARK_LSB, EC_WATERMARK_W);
    int beats = pack_store_beats_i[lane*8+:8];
    stepped = shadow_near[lane];
    if (shadow_fill[lane] > upper || beats > watermark) stepped = stepped + 1;
    else if (shadow_fill[lane] < lower && beats < watermark && stepped > 0) stepped = stepped - 1;
    if (stepped > ceiling) stepped = ceiling;

    // a locked stripe, or a run without rate control, leaves the current NEAR as it is
    if (locked || !enabled) begin
      stepped = shadow_near[lane];
      return locked ? 0 : ceiling;
    end
    return stepped;
  endfunction

  function automatic void count_decision(input int lane, input int stepped);
    int copy = ctx_near_parity_i[lane];
    bit locked = ((cfg_field(copy, EC_LOCK_LSB, EC_LOCK_W) >> lane) & 1) != 0;
    if (locked || cfg_field(copy, EC_RATE_EN_BIT, 1) == 0) return;
    rate_decisions++;
    if (pack_store_beats_i[lane*8+:8] > beats_max) beats_max = pack_store_beats_i[lane*8+:8];
    if (shadow_fill[lane] > cfg_field(copy, EC_RATE_HI_LSB, EC_RATE_THRESH_W)) up_by_fill++;
    else if (pack_store_beats_i[lane*8+:8] > cfg_field(copy, EC_WATERMARK_LSB, EC_WATERMARK_W)) up_by_beats++;
    else if (stepped < shadow_near[lane]) down_steps++;
  endfunction

  int expected[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int stepped;
      expected[lane] = waiting[lane] ? held_answer[lane] : answer_now(lane, stepped);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (shadow_near[lane]) begin
        reported_bits[lane].delete();
        shadow_near[lane] <= 0;
        shadow_fill[lane] <= 0;
        held_answer[lane] <= 0;
        waiting[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint fill;
        int stepped;
        int answer;

        // decision on a new request
        if (ctx_near_req_i[lane] && !waiting[lane]) begin
          answer = answer_now(lane, stepped);
          count_decision(lane, stepped);
          held_answer[lane] <= answer;
          shadow_near[lane] <= stepped;
          waiting[lane] <= !rate_near_ack_o[lane];
        end else if (rate_near_ack_o[lane]) begin
          waiting[lane] <= 1'b0;
        end

        // virtual buffer: payload in, budget out, floor at zero
        fill = shadow_fill[lane];
        if (pack_line_done_i[lane]) begin
          reported_bits[lane].push_back(int'(pack_line_bits_i[lane*13+:13]));
          fill = fill + longint'(pack_line_bits_i[lane*13+:13]) -
              longint'(cfg_field(pack_line_parity_i[lane], EC_BUDGET_LSB, EC_BUDGET_W));
          if (fill < 0) fill = 0;
        end
        shadow_fill[lane] <= fill;

        // encoder enable clears both
        if (enc_start_i) begin
          shadow_near[lane] <= 0;
          shadow_fill[lane] <= 0;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // the request is a level held until its ack
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_near_req_i[lane] && !rate_near_ack_o[lane] |=> ctx_near_req_i[lane]);

    a_ack_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rate_near_ack_o[lane] |=> !rate_near_ack_o[lane]);

    a_ack_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rate_near_ack_o[lane] |-> $past(
        ctx_near_req_i[lane]
    ));

    a_answer_soon :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        ctx_near_req_i[lane]
    ) |-> ##[0:3] rate_near_ack_o[lane]);

    // step rule, ceiling and lock against the shadow
    a_near_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rate_near_ack_o[lane] |-> int'(rate_near_o[lane*4+:4]) == expected[lane])
    else
      fb_tb_pkg::fail("rate", $sformatf(
                      "lane %0d answered NEAR %0d, the rule gives %0d (V %0d, beats %0d)",
                      lane,
                      rate_near_o[lane*4+:4],
                      expected[lane],
                      shadow_fill[lane],
                      pack_store_beats_i[lane*8+:8]
                      ));

    // virtual buffer against the shadow; past the register's range only V above every threshold matters
    wire [FILL_W-1:0] rtl_fill = fb_rate.g_lane[lane].fill_q;

    a_fill_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shadow_fill[lane] < FILL_LIMIT ? longint'(rtl_fill) == shadow_fill[lane] : longint'(rtl_fill) > 65535)
    else
      fb_tb_pkg::fail("rate", $sformatf(
                      "lane %0d virtual buffer %0d, the rule gives %0d", lane, rtl_fill, shadow_fill[lane]));
  end

  // checked from the second edge of a reset, because a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_no_ack_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> rate_near_ack_o == '0);

endmodule

bind fb_rate fb_rate_chk #(
    .LANES(LANES),
    .MAX_BITS(MAX_BITS),
    .ADDR_W(ADDR_W),
    .CFG_W($bits(enc_cfg_i)),
    .FILL_W(FILL_W)
) u_rate_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .enc_cfg_i(enc_cfg_i),
    .enc_start_i(enc_start_i),
    .ctx_near_req_i(ctx_near_req_i),
    .ctx_near_parity_i(ctx_near_parity_i),
    .rate_near_ack_o(rate_near_ack_o),
    .rate_near_o(rate_near_o),
    .pack_line_done_i(pack_line_done_i),
    .pack_line_bits_i(pack_line_bits_i),
    .pack_line_parity_i(pack_line_parity_i),
    .pack_store_beats_i(pack_store_beats_i)
);
