`include "fb_bus.vh"

module fb_csr #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    input wire clk_i,
    input wire rst_ni,

    // apb4
    input wire [11:0] paddr_i,
    input wire psel_i,
    input wire penable_i,
    input wire pwrite_i,
    input wire [31:0] pwdata_i,
    output wire [31:0] prdata_o,
    output wire pready_o,
    output wire pslverr_o,

    // enables
    output wire enc_en_o,
    output wire dec_en_o,
    output wire enc_start_o,
    output wire dec_start_o,

    // applied configuration copies
    output wire [2*`FB_ENC_CFG_W(ADDR_W)-1:0] enc_cfg_o,
    output wire [`FB_DEC_COPIES*`FB_DEC_CFG_W(ADDR_W)-1:0] dec_cfg_o,
    output wire enc_cfg_ok_o,
    output wire [`FB_HEIGHT_W-1:0] enc_height_o,
    input wire enc_frame_start_i,
    input wire enc_frame_parity_i,
    input wire dec_frame_start_i,
    input wire [`FB_DEC_TAG_W-1:0] dec_frame_tag_i,

    // status
    input wire enc_busy_i,
    input wire dec_busy_i,

    // events
    input wire evt_cfg_err_i,
    input wire evt_sync_err_i,
    input wire evt_rd_err_i,
    input wire evt_wr_err_i,
    input wire evt_enc_line_i,
    input wire evt_enc_frame_i,
    input wire evt_dec_line_i,
    input wire evt_dec_frame_i,
    input wire [LANES-1:0] evt_raw_i,
    input wire evt_crc_err_i,
    input wire evt_hdr_err_i,
    input wire [LANES-1:0] evt_lost_i,
    input wire evt_conceal_i,
    input wire rx_near_valid_i,
    input wire [3:0] rx_near_i,

    output wire irq_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_regs.vh"
  `include "fb_dec.vh"

  localparam integer LANE_BITS = $clog2(LANES);
  localparam [7:0] LOCK_MASK = (1 << LANES) - 1;
  localparam integer INC_W = 4;
  localparam [WIDTH_W-1:0] SW_LOW = 13'd8;
  localparam [WIDTH_W-1:0] SW_HIGH = 13'd480;
  localparam [HEIGHT_W-1:0] HEIGHT_LOW = 12'd8;
  localparam [BITS_W-1:0] BITS_LOW = 5'd8;
  localparam [BITS_W-1:0] BITS_HIGH = MAX_BITS[BITS_W-1:0];
  localparam [7:0] BUILD_ADDR_W = ADDR_W[7:0];
  localparam [4:0] BUILD_MAX_BITS = MAX_BITS[4:0];
  localparam [3:0] BUILD_LANES = LANES[3:0];
  localparam [0:0] BUILD_COLOR = (COLOR != 0);
  localparam integer PLANE_BASES = 4;
  localparam integer PLANE_SRC1 = 0;
  localparam integer PLANE_SRC2 = 1;
  localparam integer PLANE_DST1 = 2;
  localparam integer PLANE_DST2 = 3;

  // apb access
  reg active_q;
  wire access;
  wire write;
  wire [11:0] addr;
  reg mapped;
  reg [31:0] read_data;

  // the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] paddr_unused = paddr_i;
  /* verilator lint_on UNUSEDSIGNAL */
  assign addr = {paddr_i[11:2], 2'b00};
  assign access = psel_i && penable_i && active_q;
  assign write = access && pwrite_i;
  assign pready_o = active_q;
  assign pslverr_o = access && !mapped;
  assign prdata_o = read_data;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // write strobes
  wire write_ctrl = write && (addr == REG_CTRL);
  wire write_irq_status = write && (addr == REG_IRQ_STATUS);
  wire write_irq_enable = write && (addr == REG_IRQ_ENABLE);
  wire write_frame_size = write && (addr == REG_FRAME_SIZE);
  wire write_frame_fmt = write && (addr == REG_FRAME_FMT);
  wire write_src_base_lo = write && (addr == REG_SRC_BASE_LO);
  wire write_src_stride = write && (addr == REG_SRC_STRIDE);
  wire write_src_fmt = write && (addr == REG_SRC_FMT);
  wire write_dst_base_lo = write && (addr == REG_DST_BASE_LO);
  wire write_dst_stride = write && (addr == REG_DST_STRIDE);
  wire write_dst_fmt = write && (addr == REG_DST_FMT);
  wire write_near = write && (addr == REG_NEAR);
  wire write_budget = write && (addr == REG_BUDGET);
  wire write_rate = write && (addr == REG_RATE);
  wire write_rate_thresh = write && (addr == REG_RATE_THRESH);
  wire write_thresh_a = write && (addr == REG_THRESH_A);
  wire write_thresh_b = write && (addr == REG_THRESH_B);
  wire write_near_max = write && (addr == REG_NEAR_MAX_SEEN);

  // control and status
  reg  enc_en_q;
  reg  dec_en_q;
  reg  enc_start_q;
  reg  dec_start_q;
  reg  cfg_err_q;
  reg  enc_en_d;
  reg  dec_en_d;

  // a configuration error wins over a write of ENC_EN in the same cycle
  always @(*) begin
    enc_en_d = enc_en_q;
    if (evt_cfg_err_i) begin
      enc_en_d = 1'b0;
    end else if (write_ctrl) begin
      enc_en_d = pwdata_i[CTRL_ENC_EN_BIT];
    end
    dec_en_d = write_ctrl ? pwdata_i[CTRL_DEC_EN_BIT] : dec_en_q;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_en_q <= 1'b0;
      dec_en_q <= 1'b0;
      enc_start_q <= 1'b0;
      dec_start_q <= 1'b0;
      cfg_err_q <= 1'b0;
    end else begin
      enc_en_q <= enc_en_d;
      dec_en_q <= dec_en_d;
      // an enable from idle only, so a re-enable in mid-frame keeps the frame numbers and rate state
      enc_start_q <= enc_en_d && !enc_en_q && !enc_busy_i;
      dec_start_q <= dec_en_d && !dec_en_q;
      if (evt_cfg_err_i) begin
        cfg_err_q <= 1'b1;
      end else if (write_ctrl && pwdata_i[CTRL_ENC_EN_BIT]) begin
        cfg_err_q <= 1'b0;
      end
    end
  end

  assign enc_en_o = enc_en_q;
  assign dec_en_o = dec_en_q;
  assign enc_start_o = enc_start_q;
  assign dec_start_o = dec_start_q;

  wire [31:0] status_value = {
    27'd0, cfg_err_q, !dec_en_q && !dec_busy_i, !enc_en_q && !enc_busy_i, dec_busy_i, enc_busy_i
  };

  // interrupts
  reg [IRQS-1:0] irq_status_q;
  reg [IRQS-1:0] irq_enable_q;
  wire [IRQS-1:0] irq_events;
  wire [IRQS-1:0] irq_clear;

  assign irq_events[IRQ_ENC_FRAME_BIT] = evt_enc_frame_i;
  assign irq_events[IRQ_DEC_FRAME_BIT] = evt_dec_frame_i;
  assign irq_events[IRQ_CRC_ERR_BIT] = evt_crc_err_i;
  assign irq_events[IRQ_LOST_BIT] = (|evt_lost_i) || evt_conceal_i;
  assign irq_events[IRQ_AXI_ERR_BIT] = evt_rd_err_i || evt_wr_err_i;
  assign irq_events[IRQ_CFG_ERR_BIT] = evt_cfg_err_i;
  assign irq_events[IRQ_SYNC_ERR_BIT] = evt_sync_err_i;
  assign irq_events[IRQ_HDR_ERR_BIT] = evt_hdr_err_i;
  assign irq_clear = write_irq_status ? pwdata_i[IRQS-1:0] : {IRQS{1'b0}};

  // an event sets its bit even when the same cycle writes one to clear it
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= {IRQS{1'b0}};
      irq_enable_q <= {IRQS{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      if (write_irq_enable) begin
        irq_enable_q <= pwdata_i[IRQS-1:0];
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // configuration registers, with this cycle's write applied
  reg [WIDTH_W-1:0] frame_width_q;
  reg [HEIGHT_W-1:0] frame_height_q;
  reg [BITS_W-1:0] frame_bits_q;
  reg [MODE_W-1:0] frame_mode_q;
  reg [ADDR_W-1:BASE_ALIGN_BITS] src_base_q;
  reg [STRIDE_W-1:BASE_ALIGN_BITS] src_stride_q;
  reg [CONTAINER_W-1:0] src_fmt_q;
  reg [ADDR_W-1:BASE_ALIGN_BITS] dst_base_q;
  reg [STRIDE_W-1:BASE_ALIGN_BITS] dst_stride_q;
  reg [CONTAINER_W-1:0] dst_fmt_q;
  reg [NEAR_W-1:0] near_ceiling_q;
  reg [NEAR_LOCK_W-1:0] near_lock_q;
  reg [BUDGET_BITS_W-1:0] budget_bits_q;
  reg [RESTART_W-1:0] restart_q;
  reg rate_en_q;
  reg [RATE_WATERMARK_W-1:0] watermark_q;
  reg [RATE_THRESH_W-1:0] rate_lower_q;
  reg [RATE_THRESH_W-1:0] rate_upper_q;
  reg [THRESH_W-1:0] t1_q;
  reg [THRESH_W-1:0] t2_q;
  reg [THRESH_W-1:0] t3_q;

  wire [WIDTH_W-1:0] frame_width_d = write_frame_size ? pwdata_i[FRAME_WIDTH_LSB+:WIDTH_W] : frame_width_q;
  wire [HEIGHT_W-1:0] frame_height_d = write_frame_size ? pwdata_i[FRAME_HEIGHT_LSB+:HEIGHT_W] : frame_height_q;
  wire [BITS_W-1:0] frame_bits_d = write_frame_fmt ? pwdata_i[FRAME_BITS_LSB+:BITS_W] : frame_bits_q;
  wire [MODE_W-1:0] frame_mode_d = write_frame_fmt ? pwdata_i[FRAME_MODE_LSB+:MODE_W] : frame_mode_q;
  wire [ADDR_W-1:BASE_ALIGN_BITS] src_base_d;
  wire [STRIDE_W-1:BASE_ALIGN_BITS] src_stride_d = write_src_stride ? pwdata_i[31:BASE_ALIGN_BITS] : src_stride_q;
  wire [CONTAINER_W-1:0] src_fmt_d = write_src_fmt ? pwdata_i[FMT_CONTAINER_LSB+:CONTAINER_W] : src_fmt_q;
  wire [ADDR_W-1:BASE_ALIGN_BITS] dst_base_d;
  wire [STRIDE_W-1:BASE_ALIGN_BITS] dst_stride_d = write_dst_stride ? pwdata_i[31:BASE_ALIGN_BITS] : dst_stride_q;
  wire [CONTAINER_W-1:0] dst_fmt_d = write_dst_fmt ? pwdata_i[FMT_CONTAINER_LSB+:CONTAINER_W] : dst_fmt_q;
  wire [NEAR_W-1:0] near_ceiling_d = write_near ? pwdata_i[NEAR_CEILING_LSB+:NEAR_W] : near_ceiling_q;
  wire [NEAR_LOCK_W-1:0] near_lock_d = write_near ? (pwdata_i[NEAR_LOCK_LSB+:NEAR_LOCK_W] & LOCK_MASK) : near_lock_q;
  wire [BUDGET_BITS_W-1:0] budget_bits_d = write_budget ? pwdata_i[BUDGET_BITS_LSB+:BUDGET_BITS_W] : budget_bits_q;
  wire [RESTART_W-1:0] restart_d = write_budget ? pwdata_i[BUDGET_RESTART_LSB+:RESTART_W] : restart_q;
  wire rate_en_d = write_rate ? pwdata_i[RATE_ENABLE_BIT] : rate_en_q;
  wire [RATE_WATERMARK_W-1:0] watermark_d = write_rate ? pwdata_i[RATE_WATERMARK_LSB+:RATE_WATERMARK_W] : watermark_q;
  wire [RATE_THRESH_W-1:0] rate_lower_d = write_rate_thresh ? pwdata_i[RATE_LOWER_LSB+:RATE_THRESH_W] : rate_lower_q;
  wire [RATE_THRESH_W-1:0] rate_upper_d = write_rate_thresh ? pwdata_i[RATE_UPPER_LSB+:RATE_THRESH_W] : rate_upper_q;
  wire [THRESH_W-1:0] t1_d = write_thresh_a ? pwdata_i[THRESH_T1_LSB+:THRESH_W] : t1_q;
  wire [THRESH_W-1:0] t2_d = write_thresh_a ? pwdata_i[THRESH_T2_LSB+:THRESH_W] : t2_q;
  wire [THRESH_W-1:0] t3_d = write_thresh_b ? pwdata_i[THRESH_T3_LSB+:THRESH_W] : t3_q;

  // base registers, the high word only where ADDR_W is above 32
  generate
    if (ADDR_W > 32) begin : g_base_hi
      wire write_src_base_hi = write && (addr == REG_SRC_BASE_HI);
      wire write_dst_base_hi = write && (addr == REG_DST_BASE_HI);

      assign src_base_d[ADDR_W-1:32] = write_src_base_hi ? pwdata_i[ADDR_W-33:0] : src_base_q[ADDR_W-1:32];
      assign dst_base_d[ADDR_W-1:32] = write_dst_base_hi ? pwdata_i[ADDR_W-33:0] : dst_base_q[ADDR_W-1:32];
    end
  endgenerate

  assign src_base_d[31:BASE_ALIGN_BITS] = write_src_base_lo ? pwdata_i[31:BASE_ALIGN_BITS] : src_base_q[31:BASE_ALIGN_BITS];
  assign dst_base_d[31:BASE_ALIGN_BITS] = write_dst_base_lo ? pwdata_i[31:BASE_ALIGN_BITS] : dst_base_q[31:BASE_ALIGN_BITS];

  // plane 1 and 2 bases of both sides, in offset order, only in a color build
  wire [PLANE_BASES*ADDR_W-1:0] plane_base_d;
  wire [PLANE_BASES*ADDR_W-1:0] plane_base_q;
  genvar plane;

  generate
    for (plane = 0; plane < PLANE_BASES; plane = plane + 1) begin : g_plane_base
      if (COLOR != 0) begin : g_reg
        reg  [ADDR_W-1:BASE_ALIGN_BITS] base_q;
        wire [ADDR_W-1:BASE_ALIGN_BITS] base_d;
        wire write_lo = write && (addr == REG_SRC_BASE1_LO + 8 * plane);

        assign base_d[31:BASE_ALIGN_BITS] = write_lo ? pwdata_i[31:BASE_ALIGN_BITS] : base_q[31:BASE_ALIGN_BITS];

        if (ADDR_W > 32) begin : g_hi
          wire write_hi = write && (addr == REG_SRC_BASE1_HI + 8 * plane);

          assign base_d[ADDR_W-1:32] = write_hi ? pwdata_i[ADDR_W-33:0] : base_q[ADDR_W-1:32];
        end

        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            base_q <= {(ADDR_W - BASE_ALIGN_BITS) {1'b0}};
          end else begin
            base_q <= base_d;
          end
        end

        assign plane_base_d[plane*ADDR_W+:ADDR_W] = {base_d, {BASE_ALIGN_BITS{1'b0}}};
        assign plane_base_q[plane*ADDR_W+:ADDR_W] = {base_q, {BASE_ALIGN_BITS{1'b0}}};
      end else begin : g_none
        assign plane_base_d[plane*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
        assign plane_base_q[plane*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_width_q <= {WIDTH_W{1'b0}};
      frame_height_q <= {HEIGHT_W{1'b0}};
      frame_bits_q <= {BITS_W{1'b0}};
      frame_mode_q <= {MODE_W{1'b0}};
      src_base_q <= {(ADDR_W - BASE_ALIGN_BITS) {1'b0}};
      src_stride_q <= {(STRIDE_W - BASE_ALIGN_BITS) {1'b0}};
      src_fmt_q <= {CONTAINER_W{1'b0}};
      dst_base_q <= {(ADDR_W - BASE_ALIGN_BITS) {1'b0}};
      dst_stride_q <= {(STRIDE_W - BASE_ALIGN_BITS) {1'b0}};
      dst_fmt_q <= {CONTAINER_W{1'b0}};
      near_ceiling_q <= {NEAR_W{1'b0}};
      near_lock_q <= {NEAR_LOCK_W{1'b0}};
      budget_bits_q <= {BUDGET_BITS_W{1'b0}};
      restart_q <= {RESTART_W{1'b0}};
      rate_en_q <= 1'b0;
      watermark_q <= {RATE_WATERMARK_W{1'b0}};
      rate_lower_q <= {RATE_THRESH_W{1'b0}};
      rate_upper_q <= {RATE_THRESH_W{1'b0}};
      t1_q <= {THRESH_W{1'b0}};
      t2_q <= {THRESH_W{1'b0}};
      t3_q <= {THRESH_W{1'b0}};
    end else begin
      frame_width_q <= frame_width_d;
      frame_height_q <= frame_height_d;
      frame_bits_q <= frame_bits_d;
      frame_mode_q <= frame_mode_d;
      src_base_q <= src_base_d;
      src_stride_q <= src_stride_d;
      src_fmt_q <= src_fmt_d;
      dst_base_q <= dst_base_d;
      dst_stride_q <= dst_stride_d;
      dst_fmt_q <= dst_fmt_d;
      near_ceiling_q <= near_ceiling_d;
      near_lock_q <= near_lock_d;
      budget_bits_q <= budget_bits_d;
      restart_q <= restart_d;
      rate_en_q <= rate_en_d;
      watermark_q <= watermark_d;
      rate_lower_q <= rate_lower_d;
      rate_upper_q <= rate_upper_d;
      t1_q <= t1_d;
      t2_q <= t2_d;
      t3_q <= t3_d;
    end
  end

  // effective thresholds, zero selects the default for BITS at NEAR 0
  reg [THRESH_W-1:0] default_t1;
  reg [THRESH_W-1:0] default_t2;
  reg [THRESH_W-1:0] default_t3;

  always @(*) begin
    if (frame_bits_d <= 5'd8) begin
      default_t1 = 16'd3;
      default_t2 = 16'd7;
      default_t3 = 16'd21;
    end else if (frame_bits_d == 5'd9) begin
      default_t1 = 16'd4;
      default_t2 = 16'd11;
      default_t3 = 16'd38;
    end else if (frame_bits_d == 5'd10) begin
      default_t1 = 16'd6;
      default_t2 = 16'd19;
      default_t3 = 16'd72;
    end else if (frame_bits_d == 5'd11) begin
      default_t1 = 16'd10;
      default_t2 = 16'd35;
      default_t3 = 16'd140;
    end else begin
      default_t1 = 16'd18;
      default_t2 = 16'd67;
      default_t3 = 16'd276;
    end
  end

  wire [THRESH_W-1:0] t1_effective = (t1_d == {THRESH_W{1'b0}}) ? default_t1 : t1_d;
  wire [THRESH_W-1:0] t2_effective = (t2_d == {THRESH_W{1'b0}}) ? default_t2 : t2_d;
  wire [THRESH_W-1:0] t3_effective = (t3_d == {THRESH_W{1'b0}}) ? default_t3 : t3_d;

  // configuration check
  wire [WIDTH_W-1:0] stripe_width = frame_width_d >> LANE_BITS;
  wire width_ok = (frame_width_d[LANE_BITS+2:0] == {(LANE_BITS + 3) {1'b0}}) &&
                  (stripe_width >= SW_LOW) && (stripe_width <= SW_HIGH);
  wire height_ok = (frame_height_d >= HEIGHT_LOW);
  wire bits_ok = (frame_bits_d >= BITS_LOW) && (frame_bits_d <= BITS_HIGH);
  reg container_ok;

  always @(*) begin
    case (src_fmt_d)
      CONTAINER_8: container_ok = (frame_bits_d == 5'd8);
      CONTAINER_10: container_ok = (frame_bits_d <= 5'd10);
      CONTAINER_12: container_ok = (frame_bits_d <= 5'd12);
      default: container_ok = 1'b1;
    endcase
  end

  wire mode_ok = (frame_mode_d == MODE_GRAY) ||
                 (BUILD_COLOR && ((frame_mode_d == MODE_COMP3) || (frame_mode_d == MODE_XFORM)));

  assign enc_cfg_ok_o = width_ok && height_ok && bits_ok && container_ok && mode_ok;
  assign enc_height_o = frame_height_q;

  // applied copies
  wire [ENC_CFG_W-1:0] enc_next;
  wire [DEC_CFG_W-1:0] dec_next;
  reg  [ENC_CFG_W-1:0] enc_copy0_q;
  reg  [ENC_CFG_W-1:0] enc_copy1_q;

  assign enc_next[EC_WIDTH_LSB+:WIDTH_W] = frame_width_d;
  assign enc_next[EC_HEIGHT_LSB+:HEIGHT_W] = frame_height_d;
  assign enc_next[EC_BITS_LSB+:BITS_W] = frame_bits_d;
  assign enc_next[EC_CONTAINER_LSB+:CONTAINER_W] = src_fmt_d;
  assign enc_next[EC_T1_LSB+:THRESH_W] = t1_effective;
  assign enc_next[EC_T2_LSB+:THRESH_W] = t2_effective;
  assign enc_next[EC_T3_LSB+:THRESH_W] = t3_effective;
  assign enc_next[EC_CEIL_LSB+:NEAR_W] = near_ceiling_d;
  assign enc_next[EC_LOCK_LSB+:EC_LOCK_W] = near_lock_d;
  assign enc_next[EC_RESTART_LSB+:RESTART_W] = restart_d;
  assign enc_next[EC_BUDGET_LSB+:EC_BUDGET_W] = budget_bits_d;
  assign enc_next[EC_RATE_EN_BIT] = rate_en_d;
  assign enc_next[EC_RATE_LO_LSB+:EC_RATE_THRESH_W] = rate_lower_d;
  assign enc_next[EC_RATE_HI_LSB+:EC_RATE_THRESH_W] = rate_upper_d;
  assign enc_next[EC_WATERMARK_LSB+:EC_WATERMARK_W] = watermark_d;
  assign enc_next[EC_STRIDE_LSB+:STRIDE_W] = {src_stride_d, {BASE_ALIGN_BITS{1'b0}}};
  assign enc_next[EC_BASE_LSB+:ADDR_W] = {src_base_d, {BASE_ALIGN_BITS{1'b0}}};
  assign enc_next[EC_MODE_LSB+:MODE_W] = frame_mode_d;
  assign enc_next[EC_BASE1_LSB+:ADDR_W] = plane_base_d[PLANE_SRC1*ADDR_W+:ADDR_W];
  assign enc_next[EC_BASE2_LSB+:ADDR_W] = plane_base_d[PLANE_SRC2*ADDR_W+:ADDR_W];

  assign dec_next[DC_CONTAINER_LSB+:CONTAINER_W] = dst_fmt_d;
  assign dec_next[DC_STRIDE_LSB+:STRIDE_W] = {dst_stride_d, {BASE_ALIGN_BITS{1'b0}}};
  assign dec_next[DC_BASE_LSB+:ADDR_W] = {dst_base_d, {BASE_ALIGN_BITS{1'b0}}};
  assign dec_next[DC_BASE1_LSB+:ADDR_W] = plane_base_d[PLANE_DST1*ADDR_W+:ADDR_W];
  assign dec_next[DC_BASE2_LSB+:ADDR_W] = plane_base_d[PLANE_DST2*ADDR_W+:ADDR_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_copy0_q <= {ENC_CFG_W{1'b0}};
      enc_copy1_q <= {ENC_CFG_W{1'b0}};
    end else begin
      if (enc_frame_start_i && !enc_frame_parity_i) begin
        enc_copy0_q <= enc_next;
      end
      if (enc_frame_start_i && enc_frame_parity_i) begin
        enc_copy1_q <= enc_next;
      end
    end
  end

  // decoder copies, one a decoder frame tag
  genvar copy;
  generate
    for (copy = 0; copy < DEC_COPIES; copy = copy + 1) begin : g_dec_copy
      localparam [DEC_TAG_W-1:0] TAG = copy;
      reg [DEC_CFG_W-1:0] copy_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          copy_q <= {DEC_CFG_W{1'b0}};
        end else if (dec_frame_start_i && (dec_frame_tag_i == TAG)) begin
          copy_q <= dec_next;
        end
      end
      assign dec_cfg_o[copy*DEC_CFG_W+:DEC_CFG_W] = copy_q;
    end
  endgenerate

  assign enc_cfg_o = {enc_copy1_q, enc_copy0_q};

  // counters
  function [INC_W-1:0] population;
    input [LANES-1:0] bits;
    integer i;
    begin
      population = {INC_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        population = population + {{(INC_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  wire [COUNTERS*INC_W-1:0] counter_inc;
  wire [COUNTERS-1:0] counter_clear;
  wire [COUNTERS*32-1:0] counter_values;

  assign counter_inc[CNT_ENC_LINES*INC_W+:INC_W] = {3'd0, evt_enc_line_i};
  assign counter_inc[CNT_DEC_LINES*INC_W+:INC_W] = {3'd0, evt_dec_line_i};
  assign counter_inc[CNT_ENC_FRAMES*INC_W+:INC_W] = {3'd0, evt_enc_frame_i};
  assign counter_inc[CNT_DEC_FRAMES*INC_W+:INC_W] = {3'd0, evt_dec_frame_i};
  assign counter_inc[CNT_RAW_LINES*INC_W+:INC_W] = population(evt_raw_i);
  assign counter_inc[CNT_CRC_ERRORS*INC_W+:INC_W] = {3'd0, evt_crc_err_i};
  assign counter_inc[CNT_HDR_ERRORS*INC_W+:INC_W] = {3'd0, evt_hdr_err_i};
  assign counter_inc[CNT_LOST_LINES*INC_W+:INC_W] = population(evt_lost_i);
  assign counter_inc[CNT_CONCEALED_LINES*INC_W+:INC_W] = {3'd0, evt_conceal_i};
  assign counter_inc[CNT_RD_ERRORS*INC_W+:INC_W] = {3'd0, evt_rd_err_i};
  assign counter_inc[CNT_WR_ERRORS*INC_W+:INC_W] = {3'd0, evt_wr_err_i};
  assign counter_inc[CNT_SYNC_ERRORS*INC_W+:INC_W] = {3'd0, evt_sync_err_i};

  // a write clears the counter and loses an event of the same cycle
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg  [31:0] value_q;
      wire [32:0] sum = {1'b0, value_q} + {29'd0, counter_inc[counter*INC_W+:INC_W]};

      assign counter_clear[counter] = write && (addr == REG_ENC_LINES + 4 * counter);
      assign counter_values[counter*32+:32] = value_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          value_q <= 32'd0;
        end else if (counter_clear[counter]) begin
          value_q <= 32'd0;
        end else if (sum[32]) begin
          value_q <= 32'hFFFFFFFF;
        end else begin
          value_q <= sum[31:0];
        end
      end
    end
  endgenerate

  reg [NEAR_W-1:0] near_max_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_max_q <= {NEAR_W{1'b0}};
    end else if (write_near_max) begin
      near_max_q <= {NEAR_W{1'b0}};
    end else if (rx_near_valid_i && (rx_near_i > near_max_q)) begin
      near_max_q <= rx_near_i;
    end
  end

  // read data and address map
  wire [31:0] build_value = {FORMAT_VERSION, BUILD_ADDR_W, 3'd0, BUILD_MAX_BITS, 3'd0, BUILD_COLOR, BUILD_LANES};

  wire [63:0] src_base_wide = {{(64 - ADDR_W) {1'b0}}, src_base_q, {BASE_ALIGN_BITS{1'b0}}};
  wire [63:0] dst_base_wide = {{(64 - ADDR_W) {1'b0}}, dst_base_q, {BASE_ALIGN_BITS{1'b0}}};
  wire [ADDR_W-1:0] plane_base_read = plane_base_q[addr[4:3]*ADDR_W+:ADDR_W];
  wire [63:0] plane_base_wide = {{(64 - ADDR_W) {1'b0}}, plane_base_read};

  always @(*) begin
    mapped = 1'b1;
    read_data = 32'd0;
    case (addr)
      REG_ID: read_data = REG_ID_VALUE;
      REG_BUILD: read_data = build_value;
      REG_CTRL: read_data = {30'd0, dec_en_q, enc_en_q};
      REG_STATUS: read_data = status_value;
      REG_IRQ_STATUS: read_data = {24'd0, irq_status_q};
      REG_IRQ_ENABLE: read_data = {24'd0, irq_enable_q};
      REG_FRAME_SIZE: read_data = {4'd0, frame_height_q, 3'd0, frame_width_q};
      REG_FRAME_FMT: read_data = {22'd0, frame_mode_q, 3'd0, frame_bits_q};
      REG_SRC_BASE_LO: read_data = src_base_wide[31:0];
      REG_SRC_BASE_HI: read_data = src_base_wide[63:32];
      REG_SRC_STRIDE: read_data = {src_stride_q, {BASE_ALIGN_BITS{1'b0}}};
      REG_SRC_FMT: read_data = {30'd0, src_fmt_q};
      REG_DST_BASE_LO: read_data = dst_base_wide[31:0];
      REG_DST_BASE_HI: read_data = dst_base_wide[63:32];
      REG_DST_STRIDE: read_data = {dst_stride_q, {BASE_ALIGN_BITS{1'b0}}};
      REG_DST_FMT: read_data = {30'd0, dst_fmt_q};
      REG_NEAR: read_data = {16'd0, near_lock_q, 4'd0, near_ceiling_q};
      REG_BUDGET: read_data = {8'd0, restart_q, budget_bits_q};
      REG_RATE: read_data = {16'd0, watermark_q, 7'd0, rate_en_q};
      REG_RATE_THRESH: read_data = {rate_upper_q, rate_lower_q};
      REG_THRESH_A: read_data = {t2_q, t1_q};
      REG_THRESH_B: read_data = {16'd0, t3_q};
      REG_ENC_LINES: read_data = counter_values[CNT_ENC_LINES*32+:32];
      REG_DEC_LINES: read_data = counter_values[CNT_DEC_LINES*32+:32];
      REG_ENC_FRAMES: read_data = counter_values[CNT_ENC_FRAMES*32+:32];
      REG_DEC_FRAMES: read_data = counter_values[CNT_DEC_FRAMES*32+:32];
      REG_RAW_LINES: read_data = counter_values[CNT_RAW_LINES*32+:32];
      REG_CRC_ERRORS: read_data = counter_values[CNT_CRC_ERRORS*32+:32];
      REG_HDR_ERRORS: read_data = counter_values[CNT_HDR_ERRORS*32+:32];
      REG_LOST_LINES: read_data = counter_values[CNT_LOST_LINES*32+:32];
      REG_CONCEALED_LINES: read_data = counter_values[CNT_CONCEALED_LINES*32+:32];
      REG_RD_ERRORS: read_data = counter_values[CNT_RD_ERRORS*32+:32];
      REG_WR_ERRORS: read_data = counter_values[CNT_WR_ERRORS*32+:32];
      REG_SYNC_ERRORS: read_data = counter_values[CNT_SYNC_ERRORS*32+:32];
      REG_NEAR_MAX_SEEN: read_data = {28'd0, near_max_q};
      REG_SRC_BASE1_LO, REG_SRC_BASE2_LO, REG_DST_BASE1_LO, REG_DST_BASE2_LO: begin
        mapped = BUILD_COLOR;
        read_data = plane_base_wide[31:0];
      end
      REG_SRC_BASE1_HI, REG_SRC_BASE2_HI, REG_DST_BASE1_HI, REG_DST_BASE2_HI: begin
        mapped = BUILD_COLOR;
        read_data = plane_base_wide[63:32];
      end
      default: mapped = 1'b0;
    endcase
  end

endmodule
