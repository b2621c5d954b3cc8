// verilator lint_off UNUSEDPARAM
// decoder reconstructed slots; up to two of them are held as concealment copies
localparam integer DEC_SLOTS = 4;
localparam integer DEC_SLOT_W = 2;
// concealment runs a lane keeps, and their line count
localparam integer OWE_RUNS = 2;
localparam integer OWE_COUNT_W = HEIGHT_W + 2;
// write-back reads: two words a cycle
localparam integer WB_WORD_ADDR_W = WORD_ADDR_W - 1;
// write-back descriptor fields
localparam integer DL_LINE_LSB = FRAME_W;
localparam integer DL_WIDTH_LSB = FRAME_W + LINE_W;
localparam integer DL_CONCEALED_BIT = FRAME_W + LINE_W + WIDTH_W;
localparam integer DL_COMP_LSB = DL_CONCEALED_BIT + 1;
localparam integer DL_COLOR_BIT = DL_COMP_LSB + COMP_W;
// verilator lint_on UNUSEDPARAM
