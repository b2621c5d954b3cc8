// every unit includes all of these, so most names are unused in any one module
// verilator lint_off UNUSEDPARAM
// widths derived from the LANES, MAX_BITS and ADDR_W parameters
localparam integer PX_W = MAX_BITS;
localparam integer WORD_W = PX_PER_WORD * MAX_BITS;
localparam integer LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;
// verilator lint_on UNUSEDPARAM
