module fb_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64,
    parameter integer ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer MASK_EN = 1,
    parameter integer FLOP_BITS_MAX = 4096
) (
    input wire clk_i,
    // only the macro arrays have control state
    /* verilator lint_off UNUSEDSIGNAL */
    input wire rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire wr_en_i,
    input wire [ADDR_BITS-1:0] wr_addr_i,
    input wire [WIDTH-1:0] wr_data_i,
    input wire [WIDTH-1:0] wr_mask_i,

    input wire rd_en_i,
    input wire [ADDR_BITS-1:0] rd_addr_i,
    output wire [WIDTH-1:0] rd_data_o
);

  wire [WIDTH-1:0] write_mask;

  assign write_mask = (MASK_EN != 0) ? wr_mask_i : {WIDTH{1'b1}};

  // a read and a write of one address in the same cycle return the old data
  // macro outputs arrive about 7.2 ns after the clock at the slow corner, so
  // rd_data_o must be registered before any logic
  generate
    if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
      fb_ram_flops #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_flops (
          .clk_i(clk_i),
          .wr_en_i(wr_en_i),
          .wr_addr_i(wr_addr_i),
          .wr_data_i(wr_data_i),
          .wr_mask_i(write_mask),
          .rd_en_i(rd_en_i),
          .rd_addr_i(rd_addr_i),
          .rd_data_o(rd_data_o)
      );
    end else begin : g_macros
      fb_ram_macros #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .MASK_EN(MASK_EN)
      ) u_macros (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(wr_en_i),
          .wr_addr_i(wr_addr_i),
          .wr_data_i(wr_data_i),
          .wr_mask_i(write_mask),
          .rd_en_i(rd_en_i),
          .rd_addr_i(rd_addr_i),
          .rd_data_o(rd_data_o)
      );
    end
  endgenerate

endmodule
