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

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];

  // an array of 2^n rows is indexed directly; a shorter one is reached row by row, so an
  // address past its end writes nothing and reads zero
  generate
    if (DEPTH == (1 << ADDR_BITS)) begin : g_full
      always @(posedge clk_i) begin
        if (wr_en_i) begin
          mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
        end
      end

      always @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_data_o <= mem_q[rd_addr_i];
        end
      end
    end else begin : g_short
      reg [WIDTH-1:0] rd_word;
      integer row;

      always @(posedge clk_i) begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          if (wr_en_i && (wr_addr_i == row[ADDR_BITS-1:0])) begin
            mem_q[row] <= (mem_q[row] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
          end
        end
      end

      always @(*) begin
        rd_word = {WIDTH{1'b0}};
        for (row = 0; row < DEPTH; row = row + 1) begin
          if (rd_addr_i == row[ADDR_BITS-1:0]) begin
            rd_word = mem_q[row];
          end
        end
      end

      always @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_data_o <= rd_word;
        end
      end
    end
  endgenerate

endmodule
