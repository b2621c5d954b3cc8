module fb_rdma_burst #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    setup_i,
    setup_parity_i,
    line_go_i,
    line_frame_i,
    line_num_i,
    line_comp_i,
    line_last_i,
    line_ready_o,
    issue_idle_o,
    fetch_idle_o,
    lb_src_free_i,
    lb_src_slot_i,
    rdma_alloc_o,
    rdma_alloc_frame_o,
    rdma_alloc_line_o,
    rdma_alloc_comp_o,
    rdma_alloc_last_o,
    rdma_alloc_offset_o,
    rdma_alloc_container_o,
    rdma_alloc_bits_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arvalid_o,
    axi_arready_i,
    desc_ready_i,
    desc_push_o,
    desc_lane_o,
    desc_slot_o,
    desc_row_o,
    burst_done_i
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  // beat and slot geometry
  localparam integer BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;
  localparam integer STRIDE_BEAT_W = STRIDE_W - BEAT_OFFSET_W;
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer STRIPE_BYTES_W = 10;
  localparam integer STRIPE_OFFSET_W = STRIPE_BYTES_W + 3;
  localparam integer PAGE_BEAT_W = 7;
  localparam integer PAGE_LEFT_W = PAGE_BEAT_W + 1;
  localparam integer BURST_W = 5;
  localparam integer OUTSTANDING_W = 5;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 5'd16;
  localparam [PAGE_LEFT_W-1:0] PAGE_BEATS = 8'd128;
  localparam [BURST_W-1:0] BURST_BEATS_MAX = 5'd16;
  localparam [WORDS_W-1:0] WORDS_LIMIT = WORDS_MAX[WORDS_W-1:0];
  localparam integer LANES_LOG2 = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer LANE_LAST = LANES - 1;
  localparam [LANE_IDX_W-1:0] LANE_MASK = LANE_LAST[LANE_IDX_W-1:0];
  localparam integer AR_W = BEAT_ADDR_W + BURST_W;
  localparam integer AR_DEPTH = 2;

  input wire clk_i;
  input wire rst_ni;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire setup_i;
  input wire setup_parity_i;
  input wire line_go_i;
  input wire [FRAME_W-1:0] line_frame_i;
  input wire [LINE_W-1:0] line_num_i;
  input wire [COMP_W-1:0] line_comp_i;
  input wire line_last_i;
  output wire line_ready_o;
  output wire issue_idle_o;
  output wire fetch_idle_o;
  input wire [LANES-1:0] lb_src_free_i;
  input wire [LANES-1:0] lb_src_slot_i;
  output reg [LANES-1:0] rdma_alloc_o;
  output reg [FRAME_W-1:0] rdma_alloc_frame_o;
  output reg [LINE_W-1:0] rdma_alloc_line_o;
  output reg [COMP_W-1:0] rdma_alloc_comp_o;
  output reg rdma_alloc_last_o;
  output reg [LANES*BEAT_OFFSET_W-1:0] rdma_alloc_offset_o;
  output reg [CONTAINER_W-1:0] rdma_alloc_container_o;
  output reg [BITS_W-1:0] rdma_alloc_bits_o;
  output wire [ADDR_W-1:0] axi_araddr_o;
  output wire [AXI_LEN_W-1:0] axi_arlen_o;
  output wire axi_arvalid_o;
  input wire axi_arready_i;
  input wire desc_ready_i;
  output wire desc_push_o;
  output wire [LANE_IDX_W-1:0] desc_lane_o;
  output wire desc_slot_o;
  output wire [SLOT_ROW_W-1:0] desc_row_o;
  input wire burst_done_i;

  genvar g;
  integer i;

  // frame geometry
  reg setup_d1_q;
  reg setup_d2_q;
  reg [CONTAINER_W-1:0] container_q;
  reg [BITS_W-1:0] bits_q;
  reg [STRIDE_BEAT_W-1:0] stride_q;
  reg [BEAT_ADDR_W-1:0] line_beat_q;
  wire [BEAT_ADDR_W-1:0] plane_beat;
  reg [WORDS_W-1:0] words_q;
  reg [STRIPE_BYTES_W-1:0] stripe_bytes_q;
  reg [STRIPE_OFFSET_W-1:0] stripe_offset_q[0:LANES-1];

  // per-lane burst state
  reg [BEAT_ADDR_W-1:0] start_beat_q[0:LANES-1];
  reg [BEAT_ADDR_W-1:0] beat_q[0:LANES-1];
  reg [SLOT_ROW_W-1:0] left_q[0:LANES-1];
  reg [SLOT_ROW_W-1:0] row_q[0:LANES-1];
  reg [LANES-1:0] slot_q;
  reg [LANE_IDX_W-1:0] next_lane_q;
  reg [OUTSTANDING_W-1:0] outstanding_q;

  wire [WIDTH_W-1:0] cfg_width;
  wire [WIDTH_W-1:0] cfg_words;
  wire [LANES-1:0] lane_busy;
  wire [STRIPE_BYTES_W-1:0] words_x2;
  wire [STRIPE_BYTES_W-1:0] words_x4;
  wire [STRIPE_BYTES_W-1:0] words_x8;
  wire [STRIPE_BYTES_W-1:0] words_x16;
  reg [STRIPE_BYTES_W-1:0] stripe_bytes;
  reg pick_valid;
  reg [LANE_IDX_W-1:0] pick;
  reg [LANE_IDX_W-1:0] candidate;
  wire [LANES-1:0] pick_lane;
  wire [LANES*BURST_W-1:0] lane_beats;
  reg [BEAT_ADDR_W-1:0] pick_beat;
  reg [BURST_W-1:0] pick_beats;
  reg pick_slot;
  reg [SLOT_ROW_W-1:0] pick_row;
  wire ar_room;
  wire [AR_W-1:0] ar_tail;
  wire [AR_W-1:0] ar_head;
  // the queue's occupancy is not needed beside its ready and valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue;

  assign cfg_width = enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W];
  assign cfg_words = cfg_width >> (3 + LANES_LOG2);
  assign words_x2  = {{(STRIPE_BYTES_W - WORDS_W - 1) {1'b0}}, words_q, 1'b0};
  assign words_x4  = {{(STRIPE_BYTES_W - WORDS_W - 2) {1'b0}}, words_q, 2'b00};
  assign words_x8  = {words_q, 3'b000};
  assign words_x16 = {words_q[WORDS_W-2:0], 4'h0};

  always @* begin
    case (container_q)
      CONTAINER_8: stripe_bytes = words_x8;
      CONTAINER_10: stripe_bytes = words_x8 + words_x2;
      CONTAINER_12: stripe_bytes = words_x8 + words_x4;
      default: stripe_bytes = words_x16;
    endcase
  end

  // geometry pipeline: fields, stripe bytes, stripe offsets
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_d1_q <= 1'b0;
      setup_d2_q <= 1'b0;
    end else begin
      setup_d1_q <= setup_i;
      setup_d2_q <= setup_d1_q;
    end
  end

  always @(posedge clk_i) begin
    if (setup_i) begin
      container_q <= enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_CONTAINER_LSB+:CONTAINER_W];
      bits_q <= enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_BITS_LSB+:BITS_W];
      stride_q <= enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_STRIDE_LSB+BEAT_OFFSET_W+:STRIDE_BEAT_W];
      words_q <= (cfg_words > {{(WIDTH_W - WORDS_W) {1'b0}}, WORDS_LIMIT}) ?
                 WORDS_LIMIT : cfg_words[WORDS_W-1:0];
    end
    if (setup_d1_q) begin
      stripe_bytes_q <= stripe_bytes;
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_offset
      always @(posedge clk_i) begin
        if (setup_d2_q) begin
          stripe_offset_q[g] <= g * stripe_bytes_q;
        end
      end
    end
  endgenerate

  // line address of each plane, stepped by the stride after that plane's component-line
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_beat_q <= {BEAT_ADDR_W{1'b0}};
    end else if (setup_i) begin
      line_beat_q <= enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_BASE_LSB+BEAT_OFFSET_W+:BEAT_ADDR_W];
    end else if (line_go_i && (line_comp_i == {COMP_W{1'b0}})) begin
      line_beat_q <= line_beat_q + {{(BEAT_ADDR_W - STRIDE_BEAT_W) {1'b0}}, stride_q};
    end
  end

  generate
    if (COLOR != 0) begin : g_planes
      reg [BEAT_ADDR_W-1:0] plane1_beat_q;
      reg [BEAT_ADDR_W-1:0] plane2_beat_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          plane1_beat_q <= {BEAT_ADDR_W{1'b0}};
          plane2_beat_q <= {BEAT_ADDR_W{1'b0}};
        end else if (setup_i) begin
          plane1_beat_q <= enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_BASE1_LSB+BEAT_OFFSET_W+:BEAT_ADDR_W];
          plane2_beat_q <= enc_cfg_i[setup_parity_i*ENC_CFG_W+EC_BASE2_LSB+BEAT_OFFSET_W+:BEAT_ADDR_W];
        end else if (line_go_i) begin
          if (line_comp_i == 2'd1) begin
            plane1_beat_q <= plane1_beat_q + {{(BEAT_ADDR_W - STRIDE_BEAT_W) {1'b0}}, stride_q};
          end
          if (line_comp_i == 2'd2) begin
            plane2_beat_q <= plane2_beat_q + {{(BEAT_ADDR_W - STRIDE_BEAT_W) {1'b0}}, stride_q};
          end
        end
      end

      // line_comp_i names the next line start's component and changes at a line start, two or more cycles
      // before the next one, so the start beat below has settled by then
      assign plane_beat = (line_comp_i == 2'd1) ? plane1_beat_q :
                          (line_comp_i == 2'd2) ? plane2_beat_q : line_beat_q;
    end else begin : g_gray
      assign plane_beat = line_beat_q;
    end
  endgenerate

  // line start: reserve a slot in every lane and load the burst state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdma_alloc_o <= {LANES{1'b0}};
    end else begin
      rdma_alloc_o <= line_go_i ? {LANES{1'b1}} : {LANES{1'b0}};
    end
  end

  always @(posedge clk_i) begin
    if (line_go_i) begin
      rdma_alloc_frame_o <= line_frame_i;
      rdma_alloc_line_o <= line_num_i;
      rdma_alloc_comp_o <= line_comp_i;
      rdma_alloc_last_o <= line_last_i;
      rdma_alloc_container_o <= container_q;
      rdma_alloc_bits_o <= bits_q;
      slot_q <= lb_src_slot_i;
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      // only the beat part of the stripe end and a 5-bit count are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [STRIPE_OFFSET_W-1:0] stripe_end;
      wire [STRIPE_OFFSET_W-BEAT_OFFSET_W-1:0] stripe_beats;
      /* verilator lint_on UNUSEDSIGNAL */

      assign stripe_end = stripe_offset_q[g] + {{(STRIPE_OFFSET_W - STRIPE_BYTES_W) {1'b0}},
                                                stripe_bytes_q} - 1'b1;
      assign stripe_beats = stripe_end[STRIPE_OFFSET_W-1:BEAT_OFFSET_W] -
                            stripe_offset_q[g][STRIPE_OFFSET_W-1:BEAT_OFFSET_W] + 1'b1;
      assign lane_busy[g] = (left_q[g] != {SLOT_ROW_W{1'b0}});
      assign pick_lane[g] = pick_valid && (pick == g);

      // a burst stops at the end of the stripe, at 16 beats and at a 4 KB boundary
      wire [PAGE_LEFT_W-1:0] page_left;
      reg [BURST_W-1:0] burst_beats;

      assign page_left = PAGE_BEATS - {1'b0, beat_q[g][PAGE_BEAT_W-1:0]};
      assign lane_beats[g*BURST_W+:BURST_W] = burst_beats;

      always @* begin
        burst_beats = left_q[g];
        if (burst_beats > BURST_BEATS_MAX) begin
          burst_beats = BURST_BEATS_MAX;
        end
        if ({{(PAGE_LEFT_W - BURST_W) {1'b0}}, burst_beats} > page_left) begin
          burst_beats = page_left[BURST_W-1:0];
        end
      end

      // the next line's first beat, ready before the line starts
      always @(posedge clk_i) begin
        start_beat_q[g] <= plane_beat + {{(BEAT_ADDR_W - STRIPE_OFFSET_W + BEAT_OFFSET_W) {1'b0}},
                                          stripe_offset_q[g][STRIPE_OFFSET_W-1:BEAT_OFFSET_W]};
        if (line_go_i) begin
          rdma_alloc_offset_o[g*BEAT_OFFSET_W+:BEAT_OFFSET_W] <=
              stripe_offset_q[g][BEAT_OFFSET_W-1:0];
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          beat_q[g] <= {BEAT_ADDR_W{1'b0}};
          left_q[g] <= {SLOT_ROW_W{1'b0}};
          row_q[g]  <= {SLOT_ROW_W{1'b0}};
        end else if (line_go_i) begin
          beat_q[g] <= start_beat_q[g];
          left_q[g] <= stripe_beats[SLOT_ROW_W-1:0];
          row_q[g] <= {SLOT_ROW_W{1'b0}};
        end else if (issue && pick_lane[g]) begin
          beat_q[g] <= beat_q[g] + {{(BEAT_ADDR_W - BURST_W) {1'b0}}, burst_beats};
          left_q[g] <= left_q[g] - burst_beats;
          row_q[g]  <= row_q[g] + burst_beats;
        end
      end
    end
  endgenerate

  // round robin over lanes with beats left
  always @* begin
    pick_valid = 1'b0;
    pick = {LANE_IDX_W{1'b0}};
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      candidate = (next_lane_q + i[LANE_IDX_W-1:0]) & LANE_MASK;
      if (lane_busy[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  // the picked lane's burst, selected by its one-hot pick
  always @* begin
    pick_beat  = {BEAT_ADDR_W{1'b0}};
    pick_beats = {BURST_W{1'b0}};
    pick_slot  = 1'b0;
    pick_row   = {SLOT_ROW_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      pick_beat  = pick_beat | ({BEAT_ADDR_W{pick_lane[i]}} & beat_q[i]);
      pick_beats = pick_beats | ({BURST_W{pick_lane[i]}} & lane_beats[i*BURST_W+:BURST_W]);
      pick_slot  = pick_slot | (pick_lane[i] & slot_q[i]);
      pick_row   = pick_row | ({SLOT_ROW_W{pick_lane[i]}} & row_q[i]);
    end
  end

  // issue waits for room in the address queue, never for the port's ready
  assign issue = pick_valid && desc_ready_i && ar_room &&
                 (outstanding_q < OUTSTANDING_MAX);
  assign desc_push_o = issue;
  assign desc_lane_o = pick;
  assign desc_slot_o = pick_slot;
  assign desc_row_o = pick_row;

  // read address queue in front of the port
  assign ar_tail = {pick_beat, pick_beats - 1'b1};

  fb_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_DEPTH)
  ) u_ar (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(issue),
      .in_ready_o(ar_room),
      .in_data_i(ar_tail),
      .out_valid_o(axi_arvalid_o),
      .out_ready_i(axi_arready_i),
      .out_data_o(ar_head),
      .count_o(ar_count)
  );

  assign axi_araddr_o = {ar_head[AR_W-1:BURST_W], {BEAT_OFFSET_W{1'b0}}};
  assign axi_arlen_o = {{(AXI_LEN_W - BURST_W) {1'b0}}, ar_head[BURST_W-1:0]};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lane_q   <= {LANE_IDX_W{1'b0}};
      outstanding_q <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (issue) begin
        next_lane_q <= (pick + 1'b1) & LANE_MASK;
      end
      // every line starts its bursts at lane 0, which the mux sends first
      if (line_go_i) begin
        next_lane_q <= {LANE_IDX_W{1'b0}};
      end
      if (issue && !burst_done_i) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (burst_done_i && !issue) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  assign issue_idle_o = !(|lane_busy) && !(|rdma_alloc_o);
  assign line_ready_o = issue_idle_o && (&lb_src_free_i);
  assign fetch_idle_o = issue_idle_o && (outstanding_q == {OUTSTANDING_W{1'b0}});

endmodule
