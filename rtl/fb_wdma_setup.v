module fb_wdma_setup #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    dec_cfg_i,
    dec_frame_start_i,
    lb_wb_valid_i,
    lb_wb_desc_i,
    lb_wb_height_i,
    lane_release_i,
    lane_take_o,
    job_valid_o,
    job_take_i,
    job_lane_o,
    job_beat_o,
    job_offset_o,
    job_beats_o,
    job_words_o,
    job_container_o,
    job_tag_o,
    job_concealed_o,
    job_frame_end_o,
    end_line_o,
    end_line_tag_o,
    setup_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer DESC_LINE_LSB = DL_LINE_LSB;
  localparam integer DESC_WIDTH_LSB = DL_WIDTH_LSB;
  localparam integer DESC_CONCEALED_BIT = DL_CONCEALED_BIT;
  localparam integer BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer STRIPE_BYTES_W = 10;
  localparam integer STRIPE_OFFSET_W = STRIPE_BYTES_W + 3;
  localparam integer LINE_HALF_W = LINE_W / 2;
  localparam integer PRODUCT_W = STRIDE_W + LINE_HALF_W;
  localparam integer LANES_LOG2 = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer LANE_LAST = LANES - 1;
  localparam [LANE_IDX_W-1:0] LANE_MASK = LANE_LAST[LANE_IDX_W-1:0];
  localparam [WORDS_W-1:0] WORDS_LIMIT = WORDS_MAX[WORDS_W-1:0];
  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] STEP_IDLE = 3'd0;
  localparam [STEP_W-1:0] STEP_FIELDS = 3'd1;
  localparam [STEP_W-1:0] STEP_PRODUCTS = 3'd2;
  localparam [STEP_W-1:0] STEP_OFFSET = 3'd3;
  localparam [STEP_W-1:0] STEP_ADDRESS = 3'd4;

  input wire clk_i;
  input wire rst_ni;
  input wire [DEC_COPIES*DEC_CFG_W-1:0] dec_cfg_i;
  input wire dec_frame_start_i;
  input wire [LANES-1:0] lb_wb_valid_i;
  input wire [LANES*DLINE_W-1:0] lb_wb_desc_i;
  input wire [LANES*HEIGHT_W-1:0] lb_wb_height_i;
  input wire [LANES-1:0] lane_release_i;
  output wire [LANES-1:0] lane_take_o;
  output reg job_valid_o;
  input wire job_take_i;
  output reg [LANE_IDX_W-1:0] job_lane_o;
  output reg [BEAT_ADDR_W-1:0] job_beat_o;
  output reg [BEAT_OFFSET_W-1:0] job_offset_o;
  output reg [SLOT_ROW_W-1:0] job_beats_o;
  output reg [WORDS_W-1:0] job_words_o;
  output reg [CONTAINER_W-1:0] job_container_o;
  output reg [DEC_TAG_W-1:0] job_tag_o;
  output reg job_concealed_o;
  output reg job_frame_end_o;
  output wire end_line_o;
  output wire [DEC_TAG_W-1:0] end_line_tag_o;
  output wire setup_busy_o;

  integer i;
  genvar g;

  reg [LANES-1:0] in_service_q;
  reg [LANE_IDX_W-1:0] next_lane_q;
  reg [STEP_W-1:0] step_q;
  reg [LANE_IDX_W-1:0] lane_q;
  reg [DESC_CONCEALED_BIT:0] desc_q;
  reg frame_end_q;
  wire [DEC_TAG_W-1:0] copy;
  reg [CONTAINER_W-1:0] container_q;
  reg [STRIDE_W-1:0] stride_q;
  reg [ADDR_W-1:0] base_q;
  reg [WORDS_W-1:0] words_q;
  reg [PRODUCT_W-1:0] product_low_q;
  reg [PRODUCT_W-1:0] product_high_q;
  reg [STRIPE_BYTES_W-1:0] stripe_bytes_q;
  reg [ADDR_W-1:0] line_addr_q;
  reg [STRIPE_OFFSET_W-1:0] stripe_offset_q;

  reg pick_valid;
  reg [LANE_IDX_W-1:0] pick;
  reg [LANE_IDX_W-1:0] candidate;
  wire [LANES-1:0] waiting;
  wire [LANES-1:0] waiting_decoded;
  wire [LANES-1:0] candidates;
  wire take_line;
  // the component fields are read only in a color build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DLINE_W-1:0] pick_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HEIGHT_W-1:0] pick_height;
  wire [LINE_W-1:0] pick_line;
  wire [COMP_W-1:0] pick_comp;
  wire pick_color;
  reg [COMP_W-1:0] comp_q;
  wire [WIDTH_W-1:0] desc_words;
  wire [LINE_W-1:0] desc_line;
  wire [STRIPE_BYTES_W-1:0] words_x2;
  wire [STRIPE_BYTES_W-1:0] words_x4;
  wire [STRIPE_BYTES_W-1:0] words_x8;
  wire [STRIPE_BYTES_W-1:0] words_x16;
  reg [STRIPE_BYTES_W-1:0] stripe_bytes;
  wire [ADDR_W-1:0] stripe_start;
  reg [ADDR_W-BEAT_OFFSET_W-1:0] plane_base;

  // the destination copy of the line's decoder frame
  assign copy = desc_q[DL_TAG_LSB+:DEC_TAG_W];

  always @* begin
    case (comp_q)
      2'd1: plane_base = dec_cfg_i[copy*DEC_CFG_W+DC_BASE1_LSB+BEAT_OFFSET_W+:ADDR_W-BEAT_OFFSET_W];
      2'd2: plane_base = dec_cfg_i[copy*DEC_CFG_W+DC_BASE2_LSB+BEAT_OFFSET_W+:ADDR_W-BEAT_OFFSET_W];
      default: plane_base = dec_cfg_i[copy*DEC_CFG_W+DC_BASE_LSB+BEAT_OFFSET_W+:ADDR_W-BEAT_OFFSET_W];
    endcase
  end

  // only the beat part of the stripe end, a 5-bit count and ADDR_W bits of the products are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] stripe_last;
  wire [BEAT_ADDR_W-1:0] stripe_beats;
  wire [ADDR_W+PRODUCT_W-1:0] product_low_wide;
  wire [ADDR_W+PRODUCT_W+LINE_HALF_W-1:0] product_high_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // a frame's last line, in its fields step
  assign end_line_o = (step_q == STEP_FIELDS) && frame_end_q;
  assign end_line_tag_o = copy;

  assign waiting = lb_wb_valid_i & ~in_service_q;
  assign setup_busy_o = (step_q != STEP_IDLE) || (|in_service_q);

  // decoded lines go before concealed ones
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_waiting
      assign waiting_decoded[g] = waiting[g] && !lb_wb_desc_i[g*DLINE_W+DESC_CONCEALED_BIT];
    end
  endgenerate

  assign candidates = (|waiting_decoded) ? waiting_decoded : waiting;

  // round robin over lanes with a finished line
  always @* begin
    pick_valid = 1'b0;
    pick = {LANE_IDX_W{1'b0}};
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      candidate = (next_lane_q + i[LANE_IDX_W-1:0]) & LANE_MASK;
      if (candidates[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  // the lane index has exactly as many values as there are lanes, and one lane needs none
  generate
    if (LANES > 1) begin : g_pick
      assign pick_desc   = lb_wb_desc_i[pick*DLINE_W+:DLINE_W];
      assign pick_height = lb_wb_height_i[pick*HEIGHT_W+:HEIGHT_W];
    end else begin : g_pick_one
      assign pick_desc   = lb_wb_desc_i;
      assign pick_height = lb_wb_height_i;
    end
  endgenerate
  assign pick_line   = pick_desc[DESC_LINE_LSB+:LINE_W];

  // component of a color frame's line; grayscale lines and builds without color use plane 0
  generate
    if ((COLOR != 0) && (DLINE_W > DL_COLOR_BIT)) begin : g_comp
      assign pick_comp  = pick_desc[DL_COMP_LSB+:COMP_W];
      assign pick_color = pick_desc[DL_COLOR_BIT];
    end else begin : g_gray
      assign pick_comp  = {COMP_W{1'b0}};
      assign pick_color = 1'b0;
    end
  endgenerate
  // no line is taken in the cycle of a decoder frame start, whose copy is written at its end and would be
  // read by that line's fields step; the frame start drops the concealed lines of a retaken tag meanwhile
  assign take_line   = pick_valid && (step_q == STEP_IDLE) && !job_valid_o && !dec_frame_start_i;
  assign lane_take_o = take_line ? ({{(LANES - 1) {1'b0}}, 1'b1} << pick) : {LANES{1'b0}};

  // a lane stays in service from the pick until its last data beat has been sent
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_service_q <= {LANES{1'b0}};
      next_lane_q  <= {LANE_IDX_W{1'b0}};
    end else begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (take_line && (pick == i[LANE_IDX_W-1:0])) begin
          in_service_q[i] <= 1'b1;
        end else if (lane_release_i[i]) begin
          in_service_q[i] <= 1'b0;
        end
      end
      if (take_line) begin
        next_lane_q <= (pick + 1'b1) & LANE_MASK;
      end
    end
  end

  // address steps: configuration fields, line products, stripe offset, stripe address
  assign desc_words = desc_q[DESC_WIDTH_LSB+:WIDTH_W] >> (3 + LANES_LOG2);
  assign desc_line  = desc_q[DESC_LINE_LSB+:LINE_W];
  assign words_x2   = {{(STRIPE_BYTES_W - WORDS_W - 1) {1'b0}}, words_q, 1'b0};
  assign words_x4   = {{(STRIPE_BYTES_W - WORDS_W - 2) {1'b0}}, words_q, 2'b00};
  assign words_x8   = {words_q, 3'b000};
  assign words_x16  = {words_q[WORDS_W-2:0], 4'h0};

  always @* begin
    case (container_q)
      CONTAINER_8: stripe_bytes = words_x8;
      CONTAINER_10: stripe_bytes = words_x8 + words_x2;
      CONTAINER_12: stripe_bytes = words_x8 + words_x4;
      default: stripe_bytes = words_x16;
    endcase
  end

  assign product_low_wide = {{ADDR_W{1'b0}}, product_low_q};
  assign product_high_wide = {{ADDR_W{1'b0}}, product_high_q, {LINE_HALF_W{1'b0}}};
  assign stripe_start = line_addr_q + {{(ADDR_W - STRIPE_OFFSET_W) {1'b0}}, stripe_offset_q};
  assign stripe_last = stripe_start + {{(ADDR_W - STRIPE_BYTES_W) {1'b0}}, stripe_bytes_q} - 1'b1;
  assign stripe_beats = stripe_last[ADDR_W-1:BEAT_OFFSET_W] -
                        stripe_start[ADDR_W-1:BEAT_OFFSET_W] + 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      job_valid_o <= 1'b0;
    end else begin
      case (step_q)
        STEP_IDLE: begin
          if (take_line) begin
            step_q <= STEP_FIELDS;
          end
        end
        STEP_FIELDS:   step_q <= STEP_PRODUCTS;
        STEP_PRODUCTS: step_q <= STEP_OFFSET;
        STEP_OFFSET:   step_q <= STEP_ADDRESS;
        default: begin
          step_q <= STEP_IDLE;
          job_valid_o <= 1'b1;
        end
      endcase
      if (job_take_i) begin
        job_valid_o <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (take_line) begin
      lane_q <= pick;
      desc_q <= pick_desc[DESC_CONCEALED_BIT:0];
      comp_q <= pick_color ? pick_comp : {COMP_W{1'b0}};
      frame_end_q <= ((pick_line + 1'b1) == pick_height) && (!pick_color || (pick_comp == 2'd2));
    end
    if (step_q == STEP_FIELDS) begin
      container_q <= dec_cfg_i[copy*DEC_CFG_W+DC_CONTAINER_LSB+:CONTAINER_W];
      stride_q <= {
        dec_cfg_i[copy*DEC_CFG_W+DC_STRIDE_LSB+BEAT_OFFSET_W+:STRIDE_W-BEAT_OFFSET_W],
        {BEAT_OFFSET_W{1'b0}}
      };
      base_q <= {plane_base, {BEAT_OFFSET_W{1'b0}}};
      words_q <= (desc_words > {{(WIDTH_W - WORDS_W) {1'b0}}, WORDS_LIMIT}) ?
                 WORDS_LIMIT : desc_words[WORDS_W-1:0];
    end
    if (step_q == STEP_PRODUCTS) begin
      product_low_q  <= stride_q * desc_line[LINE_HALF_W-1:0];
      product_high_q <= stride_q * desc_line[LINE_W-1:LINE_HALF_W];
      stripe_bytes_q <= stripe_bytes;
    end
    if (step_q == STEP_OFFSET) begin
      line_addr_q <= base_q + product_low_wide[ADDR_W-1:0] + product_high_wide[ADDR_W-1:0];
      stripe_offset_q <= lane_q * stripe_bytes_q;
    end
    if (step_q == STEP_ADDRESS) begin
      job_lane_o <= lane_q;
      job_beat_o <= stripe_start[ADDR_W-1:BEAT_OFFSET_W];
      job_offset_o <= stripe_start[BEAT_OFFSET_W-1:0];
      job_beats_o <= stripe_beats[SLOT_ROW_W-1:0];
      job_words_o <= words_q;
      job_container_o <= container_q;
      job_tag_o <= copy;
      job_concealed_o <= desc_q[DESC_CONCEALED_BIT];
      job_frame_end_o <= frame_end_q;
    end
  end

endmodule
