// every unit includes all of these, so most names are unused in any one module
// verilator lint_off UNUSEDPARAM
// register offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_BUILD = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_STATUS = 12'h00C;
localparam [11:0] REG_IRQ_STATUS = 12'h010;
localparam [11:0] REG_IRQ_ENABLE = 12'h014;
localparam [11:0] REG_FRAME_SIZE = 12'h020;
localparam [11:0] REG_FRAME_FMT = 12'h024;
localparam [11:0] REG_SRC_BASE_LO = 12'h030;
localparam [11:0] REG_SRC_BASE_HI = 12'h034;
localparam [11:0] REG_SRC_STRIDE = 12'h038;
localparam [11:0] REG_SRC_FMT = 12'h03C;
localparam [11:0] REG_DST_BASE_LO = 12'h040;
localparam [11:0] REG_DST_BASE_HI = 12'h044;
localparam [11:0] REG_DST_STRIDE = 12'h048;
localparam [11:0] REG_DST_FMT = 12'h04C;
localparam [11:0] REG_NEAR = 12'h050;
localparam [11:0] REG_BUDGET = 12'h054;
localparam [11:0] REG_RATE = 12'h058;
localparam [11:0] REG_RATE_THRESH = 12'h05C;
localparam [11:0] REG_THRESH_A = 12'h060;
localparam [11:0] REG_THRESH_B = 12'h064;
localparam [11:0] REG_SRC_BASE1_LO = 12'h0C0;
localparam [11:0] REG_SRC_BASE1_HI = 12'h0C4;
localparam [11:0] REG_SRC_BASE2_LO = 12'h0C8;
localparam [11:0] REG_SRC_BASE2_HI = 12'h0CC;
localparam [11:0] REG_DST_BASE1_LO = 12'h0D0;
localparam [11:0] REG_DST_BASE1_HI = 12'h0D4;
localparam [11:0] REG_DST_BASE2_LO = 12'h0D8;
localparam [11:0] REG_DST_BASE2_HI = 12'h0DC;
localparam [11:0] REG_ENC_LINES = 12'h080;
localparam [11:0] REG_DEC_LINES = 12'h084;
localparam [11:0] REG_ENC_FRAMES = 12'h088;
localparam [11:0] REG_DEC_FRAMES = 12'h08C;
localparam [11:0] REG_RAW_LINES = 12'h090;
localparam [11:0] REG_CRC_ERRORS = 12'h094;
localparam [11:0] REG_HDR_ERRORS = 12'h098;
localparam [11:0] REG_LOST_LINES = 12'h09C;
localparam [11:0] REG_CONCEALED_LINES = 12'h0A0;
localparam [11:0] REG_RD_ERRORS = 12'h0A4;
localparam [11:0] REG_WR_ERRORS = 12'h0A8;
localparam [11:0] REG_SYNC_ERRORS = 12'h0AC;
localparam [11:0] REG_NEAR_MAX_SEEN = 12'h0B0;

// counters, in offset order from REG_ENC_LINES
localparam integer COUNTERS = 12;
localparam integer CNT_ENC_LINES = 0;
localparam integer CNT_DEC_LINES = 1;
localparam integer CNT_ENC_FRAMES = 2;
localparam integer CNT_DEC_FRAMES = 3;
localparam integer CNT_RAW_LINES = 4;
localparam integer CNT_CRC_ERRORS = 5;
localparam integer CNT_HDR_ERRORS = 6;
localparam integer CNT_LOST_LINES = 7;
localparam integer CNT_CONCEALED_LINES = 8;
localparam integer CNT_RD_ERRORS = 9;
localparam integer CNT_WR_ERRORS = 10;
localparam integer CNT_SYNC_ERRORS = 11;

// fixed values
localparam [31:0] REG_ID_VALUE = 32'h46424C53;
localparam [7:0] FORMAT_VERSION = 8'd1;

// BUILD
localparam integer BUILD_LANES_LSB = 0;
localparam integer BUILD_COLOR_BIT = 4;
localparam integer BUILD_MAX_BITS_LSB = 8;
localparam integer BUILD_ADDR_W_LSB = 16;
localparam integer BUILD_VERSION_LSB = 24;

// CTRL
localparam integer CTRL_ENC_EN_BIT = 0;
localparam integer CTRL_DEC_EN_BIT = 1;

// STATUS
localparam integer STATUS_ENC_BUSY_BIT = 0;
localparam integer STATUS_DEC_BUSY_BIT = 1;
localparam integer STATUS_ENC_IDLE_BIT = 2;
localparam integer STATUS_DEC_IDLE_BIT = 3;
localparam integer STATUS_ENC_CFG_ERR_BIT = 4;

// IRQ_STATUS and IRQ_ENABLE
localparam integer IRQS = 8;
localparam integer IRQ_ENC_FRAME_BIT = 0;
localparam integer IRQ_DEC_FRAME_BIT = 1;
localparam integer IRQ_CRC_ERR_BIT = 2;
localparam integer IRQ_LOST_BIT = 3;
localparam integer IRQ_AXI_ERR_BIT = 4;
localparam integer IRQ_CFG_ERR_BIT = 5;
localparam integer IRQ_SYNC_ERR_BIT = 6;
localparam integer IRQ_HDR_ERR_BIT = 7;

// FRAME_SIZE, FRAME_FMT
localparam integer FRAME_WIDTH_LSB = 0;
localparam integer FRAME_HEIGHT_LSB = 16;
localparam integer FRAME_BITS_LSB = 0;
localparam integer FRAME_MODE_LSB = 8;

// base, stride and format of SRC and DST
localparam integer BASE_ALIGN_BITS = 5;
localparam integer FMT_CONTAINER_LSB = 0;

// NEAR
localparam integer NEAR_CEILING_LSB = 0;
localparam integer NEAR_LOCK_LSB = 8;
localparam integer NEAR_LOCK_W = 8;

// BUDGET
localparam integer BUDGET_BITS_LSB = 0;
localparam integer BUDGET_BITS_W = 16;
localparam integer BUDGET_RESTART_LSB = 16;

// RATE, RATE_THRESH
localparam integer RATE_ENABLE_BIT = 0;
localparam integer RATE_WATERMARK_LSB = 8;
localparam integer RATE_WATERMARK_W = 8;
localparam integer RATE_LOWER_LSB = 0;
localparam integer RATE_UPPER_LSB = 16;
localparam integer RATE_THRESH_W = 16;

// THRESH_A, THRESH_B
localparam integer THRESH_T1_LSB = 0;
localparam integer THRESH_T2_LSB = 16;
localparam integer THRESH_T3_LSB = 0;

// NEAR_MAX_SEEN
localparam integer NEAR_MAX_SEEN_LSB = 0;
// verilator lint_on UNUSEDPARAM
