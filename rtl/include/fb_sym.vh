// every unit includes all of these, so most names are unused in any one module
// verilator lint_off UNUSEDPARAM
`include "fb_bus.vh"
// symbol stream, loop unit to Golomb encoder
localparam integer SYM_TYPE_W = 3;
localparam [2:0] SYM_LINE = 3'd0;
localparam [2:0] SYM_REGULAR = 3'd1;
localparam [2:0] SYM_RUN_ONES = 3'd2;
localparam [2:0] SYM_RUN_END = 3'd3;
localparam [2:0] SYM_INTERRUPT = 3'd4;
localparam [2:0] SYM_EOL = 3'd5;
// a run end of remainder zero and its interruption pixel in one symbol, laid out as SYM_INTERRUPT
localparam [2:0] SYM_END_INTERRUPT = 3'd6;
localparam integer SYM_PAYLOAD_W = 57;
localparam integer SYM_TYPE_LSB = SYM_PAYLOAD_W;
localparam integer SYM_W = `FB_SYM_W;

// regular and interruption pixels
localparam integer SYM_ERR_LSB = 0;
localparam integer SYM_A_LSB = SYM_ERR_LSB + ERR_W;
localparam integer SYM_N_LSB = SYM_A_LSB + CTX_A_W;
localparam integer SYM_B_LSB = SYM_N_LSB + CTX_N_W;
localparam integer SYM_NN_LSB = SYM_B_LSB;
localparam integer SYM_RITYPE_BIT = SYM_NN_LSB + CTX_N_W;
localparam integer SYM_J_LSB = SYM_B_LSB + CTX_B_W;

// run segments and run end
localparam integer SYM_ONES_LSB = 0;
localparam integer SYM_ONES_W = 4;
localparam integer SYM_REM_LSB = 0;
localparam integer SYM_REM_W = 15;

// line start
localparam integer SYM_FRAME_LSB = 0;
localparam integer SYM_LINE_LSB = SYM_FRAME_LSB + FRAME_W;
localparam integer SYM_NEAR_LSB = SYM_LINE_LSB + LINE_W;
localparam integer SYM_BAND_BIT = SYM_NEAR_LSB + NEAR_W;
localparam integer SYM_CTXRST_BIT = SYM_BAND_BIT + 1;
localparam integer SYM_P0_LSB = SYM_CTXRST_BIT + 1;
localparam integer SYM_LAST_BIT = SYM_P0_LSB + 16;
localparam integer SYM_COMP_LSB = SYM_LAST_BIT + 1;
localparam integer SYM_MODE_LSB = SYM_COMP_LSB + COMP_W;
// verilator lint_on UNUSEDPARAM
