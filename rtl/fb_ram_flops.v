module fb_ram_flops #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64,
    parameter integer ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk_i,

    input wire wr_en_i,
    input wire [ADDR_BITS-1:0] wr_addr_i,
    input wire [WIDTH-1:0] wr_data_i,
    input wire [WIDTH-1:0] wr_mask_i,

    input wire rd_en_i,
    input wire [ADDR_BITS-1:0] rd_addr_i,
    output reg [WIDTH-1:0] rd_data_o
);

  localparam integer ROWS = 1 << ADDR_BITS;
  localparam integer LAST = DEPTH - 1;
  localparam [ADDR_BITS-1:0] LAST_ROW = LAST[ADDR_BITS-1:0];

  // every address has a row; rows from DEPTH on are never written, so synthesis drops them
  reg [WIDTH-1:0] mem_q[0:ROWS-1];

  wire row_exists;

  generate
    if (DEPTH < ROWS) begin : g_rows_cut
      assign row_exists = (wr_addr_i <= LAST_ROW);
    end else begin : g_rows_all
      assign row_exists = 1'b1;
    end
  endgenerate

  // data array, no reset
  always @(posedge clk_i) begin
    if (wr_en_i && row_exists) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  always @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end

endmodule
