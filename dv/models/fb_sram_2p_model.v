module fb_sram_2p_model #(
    parameter integer DATA_W = 32,
    parameter integer ADDR_BITS = 8
) (
    input wire a_clk,
    input wire a_men,
    input wire a_wen,
    input wire a_ren,
    input wire [ADDR_BITS-1:0] a_addr,
    input wire [DATA_W-1:0] a_din,
    input wire [DATA_W-1:0] a_bm,
    input wire a_dly,
    input wire a_bist_en,
    output reg [DATA_W-1:0] a_dout,

    input wire b_clk,
    input wire b_men,
    input wire b_wen,
    input wire b_ren,
    input wire [ADDR_BITS-1:0] b_addr,
    input wire [DATA_W-1:0] b_din,
    input wire [DATA_W-1:0] b_bm,
    input wire b_dly,
    input wire b_bist_en,
    output reg [DATA_W-1:0] b_dout
);

  // Each port reads, writes or writes through (reads the new data). A port
  // that reads a word the other port writes in the same cycle returns X, and
  // two writes of one word leave X where both masks are set. Both port clocks
  // must be the same clock.
  localparam integer WORDS = 1 << ADDR_BITS;

  reg [DATA_W-1:0] mem[0:WORDS-1];

  wire a_write = a_men && a_wen;
  wire a_read = a_men && a_ren;
  wire b_write = b_men && b_wen;
  wire b_read = b_men && b_ren;
  wire same_word = (a_addr === b_addr);

  function [DATA_W-1:0] merged;
    input [DATA_W-1:0] old_word;
    input a_hit;
    input b_hit;
    reg [DATA_W-1:0] a_mask;
    reg [DATA_W-1:0] b_mask;
    begin
      a_mask = a_hit ? a_bm : {DATA_W{1'b0}};
      b_mask = b_hit ? b_bm : {DATA_W{1'b0}};
      merged = (old_word & ~(a_mask | b_mask)) | (a_din & a_mask & ~b_mask) |
               (b_din & b_mask & ~a_mask) | ({DATA_W{1'bx}} & a_mask & b_mask);
    end
  endfunction

  integer i;

  // port a, and every write when both ports write one word
  always @(posedge a_clk) begin
    if (a_men === 1'b1 && a_dly !== 1'b1) $error("%m: A_DLY must be tied to 1");
    if (a_bist_en !== 1'b0) $error("%m: BIST mode is not modelled");
    if (a_write) begin
      if ((^a_addr) === 1'bx) begin
        for (i = 0; i < WORDS; i = i + 1) mem[i] <= {DATA_W{1'bx}};
      end else begin
        mem[a_addr] <= merged(mem[a_addr], 1'b1, b_write && same_word);
      end
    end
    if (a_read) begin
      if ((^a_addr) === 1'bx) a_dout <= {DATA_W{1'bx}};
      else if (b_write && same_word) a_dout <= {DATA_W{1'bx}};
      else if (a_write) a_dout <= merged(mem[a_addr], 1'b1, 1'b0);
      else a_dout <= mem[a_addr];
    end
  end

  always @(posedge b_clk) begin
    if (b_men === 1'b1 && b_dly !== 1'b1) $error("%m: B_DLY must be tied to 1");
    if (b_bist_en !== 1'b0) $error("%m: BIST mode is not modelled");
    if (b_write && !(a_write && same_word)) begin
      if ((^b_addr) === 1'bx) begin
        for (i = 0; i < WORDS; i = i + 1) mem[i] <= {DATA_W{1'bx}};
      end else begin
        mem[b_addr] <= merged(mem[b_addr], 1'b0, 1'b1);
      end
    end
    if (b_read) begin
      if ((^b_addr) === 1'bx) b_dout <= {DATA_W{1'bx}};
      else if (a_write && same_word) b_dout <= {DATA_W{1'bx}};
      else if (b_write) b_dout <= merged(mem[b_addr], 1'b0, 1'b1);
      else b_dout <= mem[b_addr];
    end
  end

endmodule
