// every unit includes all of these, so most names are unused in any one module
// verilator lint_off UNUSEDPARAM
`include "fb_bus.vh"
// encoder configuration copy, applied at an encoder frame start
localparam integer EC_WIDTH_LSB = 0;
localparam integer EC_HEIGHT_LSB = EC_WIDTH_LSB + WIDTH_W;
localparam integer EC_BITS_LSB = EC_HEIGHT_LSB + HEIGHT_W;
localparam integer EC_CONTAINER_LSB = EC_BITS_LSB + BITS_W;
localparam integer EC_T1_LSB = EC_CONTAINER_LSB + CONTAINER_W;
localparam integer EC_T2_LSB = EC_T1_LSB + THRESH_W;
localparam integer EC_T3_LSB = EC_T2_LSB + THRESH_W;
localparam integer EC_CEIL_LSB = EC_T3_LSB + THRESH_W;
localparam integer EC_LOCK_LSB = EC_CEIL_LSB + NEAR_W;
localparam integer EC_LOCK_W = 8;
localparam integer EC_RESTART_LSB = EC_LOCK_LSB + EC_LOCK_W;
localparam integer EC_BUDGET_LSB = EC_RESTART_LSB + RESTART_W;
localparam integer EC_BUDGET_W = 16;
localparam integer EC_RATE_EN_BIT = EC_BUDGET_LSB + EC_BUDGET_W;
localparam integer EC_RATE_LO_LSB = EC_RATE_EN_BIT + 1;
localparam integer EC_RATE_HI_LSB = EC_RATE_LO_LSB + 16;
localparam integer EC_RATE_THRESH_W = 16;
localparam integer EC_WATERMARK_LSB = EC_RATE_HI_LSB + EC_RATE_THRESH_W;
localparam integer EC_WATERMARK_W = 8;
localparam integer EC_STRIDE_LSB = EC_WATERMARK_LSB + EC_WATERMARK_W;
localparam integer EC_BASE_LSB = EC_STRIDE_LSB + STRIDE_W;
localparam integer EC_MODE_LSB = EC_BASE_LSB + ADDR_W;
localparam integer EC_BASE1_LSB = EC_MODE_LSB + MODE_W;
localparam integer EC_BASE2_LSB = EC_BASE1_LSB + ADDR_W;
localparam integer ENC_CFG_W = `FB_ENC_CFG_W(ADDR_W);

// decoder configuration copy, applied at a decoder frame start
localparam integer DC_CONTAINER_LSB = 0;
localparam integer DC_STRIDE_LSB = DC_CONTAINER_LSB + CONTAINER_W;
localparam integer DC_BASE_LSB = DC_STRIDE_LSB + STRIDE_W;
localparam integer DC_BASE1_LSB = DC_BASE_LSB + ADDR_W;
localparam integer DC_BASE2_LSB = DC_BASE1_LSB + ADDR_W;
localparam integer DEC_CFG_W = `FB_DEC_CFG_W(ADDR_W);
// verilator lint_on UNUSEDPARAM
