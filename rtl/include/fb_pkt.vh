// every unit includes all of these, so most names are unused in any one module
// verilator lint_off UNUSEDPARAM
`include "fb_bus.vh"
// header beat 0
localparam [15:0] PKT_SYNC = 16'hFB5A;
localparam [3:0] PKT_VERSION = 4'd1;
localparam [3:0] PKT_VERSION_COLOR = 4'd2;
localparam integer H0_SYNC_LSB = 0;
localparam integer H0_SYNC_W = 16;
localparam integer H0_VERSION_LSB = 16;
localparam integer H0_VERSION_W = 4;
localparam integer H0_NEAR_LSB = 20;
localparam integer H0_FRAME_LSB = 24;
localparam integer H0_LINE_LSB = 40;
localparam integer H0_STRIPE_LSB = 52;
localparam integer H0_RAW_BIT = 55;
localparam integer H0_BAND_BIT = 56;
localparam integer H0_CTXRST_BIT = 57;
localparam integer H0_COMP_LSB = 58;
localparam integer H0_COMP_W = 2;
localparam integer H0_MODE_LSB = 60;
localparam integer H0_MODE_W = 2;
localparam integer H0_LEN_LSB = 64;

// header beat 1
localparam integer H1_WIDTH_LSB = 0;
localparam integer H1_HEIGHT_LSB = 16;
localparam integer H1_BITS_LSB = 32;
localparam integer H1_LANES_LSB = 40;
localparam integer H1_LANES_W = 4;
localparam integer H1_T1_LSB = 48;
localparam integer H1_T2_LSB = 64;
localparam integer H1_T3_LSB = 80;
localparam integer H1_P0_LSB = 96;
localparam integer H1_P0_W = 16;

// trailer beat
localparam integer TR_CRC_LSB = 0;
localparam integer CRC_W = 32;
localparam [31:0] CRC_POLY_REFLECTED = 32'hEDB88320;
localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
localparam [31:0] CRC_XOR_OUT = 32'hFFFFFFFF;

// parsed packet descriptor, receive parser to decoder lane
localparam integer PD_FRAME_LSB = 0;
localparam integer PD_LINE_LSB = PD_FRAME_LSB + FRAME_W;
localparam integer PD_NEAR_LSB = PD_LINE_LSB + LINE_W;
localparam integer PD_RAW_BIT = PD_NEAR_LSB + NEAR_W;
localparam integer PD_BAND_BIT = PD_RAW_BIT + 1;
localparam integer PD_CTXRST_BIT = PD_BAND_BIT + 1;
localparam integer PD_LEN_LSB = PD_CTXRST_BIT + 1;
localparam integer PD_WIDTH_LSB = PD_LEN_LSB + PKT_LEN_W;
localparam integer PD_HEIGHT_LSB = PD_WIDTH_LSB + WIDTH_W;
localparam integer PD_BITS_LSB = PD_HEIGHT_LSB + HEIGHT_W;
localparam integer PD_T1_LSB = PD_BITS_LSB + BITS_W;
localparam integer PD_T2_LSB = PD_T1_LSB + THRESH_W;
localparam integer PD_T3_LSB = PD_T2_LSB + THRESH_W;
localparam integer PD_P0_LSB = PD_T3_LSB + THRESH_W;
localparam integer PD_COMP_LSB = PD_P0_LSB + H1_P0_W;
localparam integer PD_MODE_LSB = PD_COMP_LSB + COMP_W;
localparam integer PD_TAG_LSB = PD_MODE_LSB + MODE_W;
localparam integer PKT_DESC_W = `FB_PKT_DESC_W;
// verilator lint_on UNUSEDPARAM
