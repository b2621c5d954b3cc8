module fb_range #(
    parameter integer MAX_BITS = 16
) (
    bits_i,
    near_i,
    maxval_o,
    mod_o,
    range_o,
    range_half_o,
    range_scaled_o,
    half_scaled_o,
    qbpp_o,
    limit_o,
    init_a_o,
    inverse_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer QBPP_W = GOLOMB_K_W;
  localparam integer LIMIT_W = TOKEN_LEN_W;
  localparam integer DEPTHS = 16;
  localparam integer NEARS = NEAR_MAX + 1;
  localparam integer ENTRIES = DEPTHS * NEARS;
  localparam integer INDEX_W = 8;
  localparam [BITS_W-1:0] BITS_LOW = BITS_MIN[BITS_W-1:0];
  localparam [BITS_W-1:0] BITS_HIGH = MAX_BITS[BITS_W-1:0];

  input wire [BITS_W-1:0] bits_i;
  input wire [NEAR_W-1:0] near_i;
  output wire [PX_W-1:0] maxval_o;
  output wire [MOD_W-1:0] mod_o;
  output wire [RANGE_W-1:0] range_o;
  output wire [RANGE_W-1:0] range_half_o;
  output wire [SCALED_W-1:0] range_scaled_o;
  output wire [SCALED_W-1:0] half_scaled_o;
  output wire [QBPP_W-1:0] qbpp_o;
  output wire [LIMIT_W-1:0] limit_o;
  output wire [CTX_A_W-1:0] init_a_o;
  output wire [SCALED_W-1:0] inverse_o;

  // inverse of an odd value modulo 2^SCALED_W, for exact division of multiples
  function integer odd_inverse;
    input integer value;
    integer inverse;
    integer bit_index;
    begin
      inverse = 1;
      for (bit_index = 1; bit_index < SCALED_W; bit_index = bit_index + 1) begin
        if ((((value * inverse) >> bit_index) & 1) != 0) begin
          inverse = inverse + (1 << bit_index);
        end
      end
      odd_inverse = inverse;
    end
  endfunction

  wire [ ENTRIES*RANGE_W-1:0] range_table;
  wire [ ENTRIES*RANGE_W-1:0] half_table;
  wire [ENTRIES*SCALED_W-1:0] range_scaled_table;
  wire [ENTRIES*SCALED_W-1:0] half_scaled_table;
  wire [  ENTRIES*QBPP_W-1:0] qbpp_table;
  wire [ ENTRIES*CTX_A_W-1:0] init_a_table;

  // constant table over every depth and NEAR
  genvar depth_index;
  genvar near_index;
  generate
    for (depth_index = 0; depth_index < DEPTHS; depth_index = depth_index + 1) begin : g_depth
      for (near_index = 0; near_index < NEARS; near_index = near_index + 1) begin : g_near
        localparam integer ENTRY = depth_index * NEARS + near_index;
        localparam integer DEPTH_BITS = (depth_index + BITS_MIN > MAX_BITS) ? MAX_BITS :
            (depth_index + BITS_MIN);
        localparam integer MAXVAL = (1 << DEPTH_BITS) - 1;
        localparam integer MODULUS = 2 * near_index + 1;
        localparam integer RANGE = (MAXVAL + 2 * near_index) / MODULUS + 1;
        localparam integer HALF = (RANGE + 1) / 2;
        localparam integer INIT_A = ((RANGE + 32) >> 6) > 2 ? ((RANGE + 32) >> 6) : 2;
        localparam integer RANGE_SCALED = RANGE * MODULUS;
        localparam integer HALF_SCALED = HALF * MODULUS;
        localparam integer QBPP = $clog2(RANGE);
        assign range_table[ENTRY*RANGE_W+:RANGE_W] = RANGE[RANGE_W-1:0];
        assign half_table[ENTRY*RANGE_W+:RANGE_W] = HALF[RANGE_W-1:0];
        assign range_scaled_table[ENTRY*SCALED_W+:SCALED_W] = RANGE_SCALED[SCALED_W-1:0];
        assign half_scaled_table[ENTRY*SCALED_W+:SCALED_W] = HALF_SCALED[SCALED_W-1:0];
        assign qbpp_table[ENTRY*QBPP_W+:QBPP_W] = QBPP[QBPP_W-1:0];
        assign init_a_table[ENTRY*CTX_A_W+:CTX_A_W] = INIT_A[CTX_A_W-1:0];
      end
    end
  endgenerate

  wire [  NEAR_W-1:0] near_index_sel;
  wire [SCALED_W-1:0] inverse_table  [0:NEARS-1];

  generate
    for (near_index = 0; near_index < NEARS; near_index = near_index + 1) begin : g_inverse
      localparam integer INVERSE = odd_inverse(2 * near_index + 1);
      assign inverse_table[near_index] = INVERSE[SCALED_W-1:0];
    end
  endgenerate

  reg [BITS_W-1:0] depth_sel;
  wire [INDEX_W-1:0] entry_sel;
  wire [3:0] depth_offset;

  // depths outside the build's range read the nearest entry
  always @(*) begin
    if (bits_i < BITS_LOW) begin
      depth_sel = BITS_LOW;
    end else if (bits_i > BITS_HIGH) begin
      depth_sel = BITS_HIGH;
    end else begin
      depth_sel = bits_i;
    end
  end

  assign near_index_sel = near_i;
  assign depth_offset = depth_sel[3:0] - BITS_LOW[3:0];
  assign entry_sel = {depth_offset, near_index_sel};

  assign range_o = range_table[entry_sel*RANGE_W+:RANGE_W];
  assign range_half_o = half_table[entry_sel*RANGE_W+:RANGE_W];
  assign range_scaled_o = range_scaled_table[entry_sel*SCALED_W+:SCALED_W];
  assign half_scaled_o = half_scaled_table[entry_sel*SCALED_W+:SCALED_W];
  assign qbpp_o = qbpp_table[entry_sel*QBPP_W+:QBPP_W];
  assign init_a_o = init_a_table[entry_sel*CTX_A_W+:CTX_A_W];
  assign inverse_o = inverse_table[near_index_sel];
  assign mod_o = {near_i, 1'b1};
  assign maxval_o = ~({PX_W{1'b1}} << depth_sel);
  assign limit_o = {depth_sel, 2'b00};

endmodule
