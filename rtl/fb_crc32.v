module fb_crc32 (
    crc_i,
    data_i,
    crc_o
);

  `include "fb_defs.vh"
  `include "fb_pkt.vh"

  localparam integer TERMS = BEAT_W + CRC_W;

  input wire [CRC_W-1:0] crc_i;
  input wire [BEAT_W-1:0] data_i;
  output wire [CRC_W-1:0] crc_o;

  // input terms of each output bit, data bit j entering j-th and crc bit i as term BEAT_W + i
  function [CRC_W*TERMS-1:0] term_masks;
    input [CRC_W-1:0] poly;
    reg [CRC_W*TERMS-1:0] state;
    reg [CRC_W*TERMS-1:0] poly_rows;
    reg [TERMS-1:0] feedback;
    integer data_bit;
    integer crc_bit;
    begin
      state = {CRC_W * TERMS{1'b0}};
      poly_rows = {CRC_W * TERMS{1'b0}};
      for (crc_bit = 0; crc_bit < CRC_W; crc_bit = crc_bit + 1) begin
        state[crc_bit*TERMS+BEAT_W+crc_bit] = 1'b1;
        if (poly[crc_bit]) begin
          poly_rows[crc_bit*TERMS+:TERMS] = {TERMS{1'b1}};
        end
      end
      for (data_bit = 0; data_bit < BEAT_W; data_bit = data_bit + 1) begin
        feedback = state[0+:TERMS];
        feedback[data_bit] = ~feedback[data_bit];
        state = (state >> TERMS) ^ ({CRC_W{feedback}} & poly_rows);
      end
      term_masks = state;
    end
  endfunction

  localparam [CRC_W*TERMS-1:0] MASKS = term_masks(CRC_POLY_REFLECTED);

  wire [TERMS-1:0] terms;

  assign terms = {crc_i, data_i};

  genvar out_index;
  generate
    for (out_index = 0; out_index < CRC_W; out_index = out_index + 1) begin : g_out
      assign crc_o[out_index] = ^(terms & MASKS[out_index*TERMS+:TERMS]);
    end
  endgenerate

endmodule
