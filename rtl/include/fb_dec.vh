// verilator lint_off UNUSEDPARAM
`include "fb_bus.vh"
// decoder reconstructed slots; up to two of them are held as concealment copies
localparam integer DEC_SLOTS = 4;
localparam integer DEC_SLOT_W = 2;
// decoder frame tags, one destination copy and one frame-end mask each
localparam integer DEC_TAG_W = `FB_DEC_TAG_W;
localparam integer DEC_COPIES = `FB_DEC_COPIES;
// concealment runs a lane keeps, and their line count
localparam integer OWE_RUNS = 2;
localparam integer OWE_COUNT_W = HEIGHT_W + 2;
// lost lines a lane has still to report, as wide as LOST_LINES
localparam integer LOST_W = 32;
// write-back reads: two words a cycle
localparam integer WB_WORD_ADDR_W = WORD_ADDR_W - 1;
// write-back descriptor fields
localparam integer DL_TAG_LSB = 0;
localparam integer DL_LINE_LSB = DEC_TAG_W;
localparam integer DL_WIDTH_LSB = DEC_TAG_W + LINE_W;
localparam integer DL_CONCEALED_BIT = DEC_TAG_W + LINE_W + WIDTH_W;
localparam integer DL_COMP_LSB = DL_CONCEALED_BIT + 1;
localparam integer DL_COLOR_BIT = DL_COMP_LSB + COMP_W;
// verilator lint_on UNUSEDPARAM
