// every unit includes all of these, so most names are unused in any one module
// verilator lint_off UNUSEDPARAM
`include "fb_bus.vh"
// frame geometry
localparam integer SW_MAX = 480;
localparam integer PX_PER_WORD = 8;
localparam integer WORDS_MAX = SW_MAX / PX_PER_WORD;
localparam integer WORD_ADDR_W = 6;
localparam integer PX_X_W = 9;
localparam integer WIDTH_W = 13;
localparam integer HEIGHT_W = `FB_HEIGHT_W;
localparam integer LINE_W = 12;
localparam integer FRAME_W = 16;
localparam integer BITS_W = 5;
localparam integer NEAR_W = 4;
localparam integer NEAR_MAX = 15;
localparam integer LANE_W = 3;
localparam integer RESTART_W = 8;
localparam integer BITS_MIN = 8;

// buses
localparam integer BEAT_W = 128;
localparam integer BEAT_BYTES = BEAT_W / 8;
localparam integer AXI_DATA_W = 256;
localparam integer AXI_STRB_W = AXI_DATA_W / 8;
localparam integer AXI_ID_W = 4;
localparam integer AXI_LEN_W = 8;
localparam integer AXI_BURST_MAX = 16;
localparam integer STRIDE_W = 32;
localparam integer APB_ADDR_W = 12;
localparam integer APB_DATA_W = 32;
localparam integer BEAT_OFFSET_W = 5;

// frame modes
localparam integer MODE_W = 2;
localparam integer COMPONENTS = 3;
localparam integer COMP_W = 2;
localparam [1:0] MODE_GRAY = 2'd0;
localparam [1:0] MODE_COMP3 = 2'd1;
localparam [1:0] MODE_XFORM = 2'd2;

// axi encodings
localparam [1:0] AXI_BURST_INCR = 2'b01;
localparam [2:0] AXI_SIZE_32B = 3'b101;
localparam [1:0] AXI_RESP_OKAY = 2'b00;

// line buffer slots and packet store
localparam integer SLOT_ROW_W = 5;
localparam integer STORE_BEATS_W = 8;

// read sequencer idle limit in cycles
localparam integer IDLE_TIMEOUT = 65536;

// source and destination containers
localparam integer CONTAINER_W = 2;
localparam [1:0] CONTAINER_8 = 2'd0;
localparam [1:0] CONTAINER_10 = 2'd1;
localparam [1:0] CONTAINER_12 = 2'd2;
localparam [1:0] CONTAINER_16 = 2'd3;

// packets
localparam integer PKT_LEN_W = 13;
localparam integer PKT_BEATS_MAX = 63;
localparam integer PKT_PAYLOAD_BEATS_MAX = 60;
localparam integer PKT_BEAT_ADDR_W = 6;

// context store
localparam integer CTX_BANKS = 9;
localparam integer CTX_ROWS = 41;
localparam integer CTX_ROW_W = 6;
localparam integer CTX_BANK_W = 4;
localparam integer CTX_A_W = 21;
localparam integer CTX_B_W = 8;
localparam integer CTX_C_W = 8;
localparam integer CTX_N_W = 7;
localparam integer CTX_W = CTX_A_W + CTX_B_W + CTX_C_W + CTX_N_W;
localparam integer CTX_A_LSB = 0;
localparam integer CTX_B_LSB = CTX_A_LSB + CTX_A_W;
localparam integer CTX_C_LSB = CTX_B_LSB + CTX_B_W;
localparam integer CTX_N_LSB = CTX_C_LSB + CTX_C_W;
localparam integer CTX_RESET = 64;
localparam integer RUN_INDEX_W = 5;
localparam integer RUN_J_W = 4;

// coding values
localparam integer ERR_W = 17;
localparam integer GOLOMB_K_W = 5;
localparam integer TOKEN_W = 64;
localparam integer TOKEN_LEN_W = 7;
localparam integer THRESH_W = 16;
localparam integer PX_COUNT_W = 4;
// verilator lint_on UNUSEDPARAM
