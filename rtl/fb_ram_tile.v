module fb_ram_tile #(
    parameter integer ROWS = 256,
    parameter integer WIDTH = 32,
    parameter integer ROW_BITS = $clog2(ROWS)
) (
    input wire clk_i,

    input wire wr_en_i,
    input wire wr_read_i,
    input wire [ROW_BITS-1:0] wr_addr_i,
    input wire [WIDTH-1:0] wr_data_i,
    input wire [WIDTH-1:0] wr_mask_i,
    output wire [WIDTH-1:0] wr_data_o,

    input wire rd_en_i,
    input wire [ROW_BITS-1:0] rd_addr_i,
    output wire [WIDTH-1:0] rd_data_o
);

  // port A writes, and reads only as a write-through; port B reads
  // narrowest macro that holds the column
  localparam integer MACRO_W = (ROWS == 64) ? 32 :
                               (ROWS == 1024) ? ((WIDTH <= 16) ? 16 : 32) :
                               (WIDTH <= 8) ? 8 : (WIDTH <= 16) ? 16 : 32;

  wire [MACRO_W-1:0] write_data;
  // the padding bits of the outputs, and the mask of a macro without one, are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MACRO_W-1:0] write_mask;
  wire [MACRO_W-1:0] write_port_data;
  wire [MACRO_W-1:0] read_port_data;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (MACRO_W > WIDTH) begin : g_pad
      assign write_data = {{(MACRO_W - WIDTH) {1'b0}}, wr_data_i};
      assign write_mask = {{(MACRO_W - WIDTH) {1'b0}}, wr_mask_i};
    end else begin : g_full
      assign write_data = wr_data_i;
      assign write_mask = wr_mask_i;
    end
  endgenerate

  assign wr_data_o = write_port_data[WIDTH-1:0];
  assign rd_data_o = read_port_data[WIDTH-1:0];

  generate
    if ((ROWS == 64) && (MACRO_W == 32)) begin : g_64x32
      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk_i),
          .A_MEN (wr_en_i),
          .A_WEN (wr_en_i),
          .A_REN (wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN (write_data),
          .A_DLY (1'b1),
          .A_DOUT(write_port_data),
          .B_CLK (clk_i),
          .B_MEN (rd_en_i),
          .B_WEN (1'b0),
          .B_REN (rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN ({MACRO_W{1'b0}}),
          .B_DLY (1'b1),
          .B_DOUT(read_port_data)
      );
    end else if ((ROWS == 256) && (MACRO_W == 8)) begin : g_256x8
      RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 256) && (MACRO_W == 16)) begin : g_256x16
      RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 256) && (MACRO_W == 32)) begin : g_256x32
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 512) && (MACRO_W == 8)) begin : g_512x8
      RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 512) && (MACRO_W == 16)) begin : g_512x16
      RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 512) && (MACRO_W == 32)) begin : g_512x32
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 1024) && (MACRO_W == 16)) begin : g_1024x16
      RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end else if ((ROWS == 1024) && (MACRO_W == 32)) begin : g_1024x32
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk_i),
          .A_MEN(wr_en_i),
          .A_WEN(wr_en_i),
          .A_REN(wr_read_i),
          .A_ADDR(wr_addr_i),
          .A_DIN(write_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(write_mask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ROW_BITS{1'b0}}),
          .A_BIST_DIN({MACRO_W{1'b0}}),
          .A_BIST_BM({MACRO_W{1'b0}}),
          .B_CLK(clk_i),
          .B_MEN(rd_en_i),
          .B_WEN(1'b0),
          .B_REN(rd_en_i),
          .B_ADDR(rd_addr_i),
          .B_DIN({MACRO_W{1'b0}}),
          .B_DLY(1'b1),
          .B_DOUT(read_port_data),
          .B_BM({MACRO_W{1'b0}}),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR({ROW_BITS{1'b0}}),
          .B_BIST_DIN({MACRO_W{1'b0}}),
          .B_BIST_BM({MACRO_W{1'b0}})
      );
    end
  endgenerate

endmodule
