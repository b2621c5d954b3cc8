module fb_linebuf_banks #(
    parameter integer MAX_BITS = 16,
    parameter integer DECODER  = 0,
    parameter integer COLOR    = 0
) (
    clk_i,
    rst_ni,
    src_wr_en_i,
    src_wr_slot_i,
    src_wr_row_i,
    src_wr_data_i,
    src_rd_en_i,
    src_rd_slot_i,
    src_even_row_i,
    src_odd_row_i,
    src_even_data_o,
    src_odd_data_o,
    rec_wr_en_i,
    rec_wr_word_i,
    rec_wr_mask_i,
    rec_wr_data_i,
    rec_write_slot_i,
    rec_comp_i,
    rec_above_slot_i,
    rec_g_slot_i,
    rec_svc_slot_i,
    rec_issue_i,
    rec_issued_i,
    rec_odd_i,
    rec_data_o,
    rec_cur0_o,
    rec_above0_o,
    wb_rd_en_i,
    wb_rd_word_i,
    wb_data_o
);

  `include "fb_defs.vh"
  `include "fb_dec.vh"

  localparam integer WORD_W = PX_PER_WORD * MAX_BITS;
  localparam integer SLOT_ROWS = 32;
  localparam integer HALF_W = AXI_DATA_W / 2;
  localparam integer WB_WORD_W = 2 * WORD_W;
  localparam integer SRC_BANK_DEPTH = 2 * SLOT_ROWS;
  localparam integer REC_SLOT_W = (DECODER != 0) ? DEC_SLOT_W : 1;
  localparam integer REC_DEPTH = (1 << REC_SLOT_W) * (1 << WORD_ADDR_W);
  localparam integer REC_ADDR_W = WORD_ADDR_W + REC_SLOT_W;

  input wire clk_i;
  input wire rst_ni;

  // source slots, encoder
  input wire src_wr_en_i;
  input wire src_wr_slot_i;
  input wire [SLOT_ROW_W-1:0] src_wr_row_i;
  input wire [AXI_DATA_W-1:0] src_wr_data_i;
  input wire src_rd_en_i;
  input wire src_rd_slot_i;
  input wire [SLOT_ROW_W-1:0] src_even_row_i;
  input wire [SLOT_ROW_W-1:0] src_odd_row_i;
  output wire [HALF_W-1:0] src_even_data_o;
  output wire [HALF_W-1:0] src_odd_data_o;

  // reconstructed slots
  input wire rec_wr_en_i;
  input wire [WORD_ADDR_W-1:0] rec_wr_word_i;
  input wire [PX_PER_WORD-1:0] rec_wr_mask_i;
  input wire [WORD_W-1:0] rec_wr_data_i;
  input wire [REC_SLOT_W-1:0] rec_write_slot_i;
  input wire [COMP_W-1:0] rec_comp_i;
  input wire [REC_SLOT_W-1:0] rec_above_slot_i;
  input wire rec_g_slot_i;
  input wire [REC_SLOT_W-1:0] rec_svc_slot_i;
  input wire rec_issue_i;
  input wire [WORD_ADDR_W-1:0] rec_issued_i;
  input wire rec_odd_i;
  output wire [WORD_W-1:0] rec_data_o;
  output wire [WORD_W-1:0] rec_cur0_o;
  output wire [WORD_W-1:0] rec_above0_o;

  // write-back reads, decoder
  input wire wb_rd_en_i;
  input wire [WB_WORD_ADDR_W-1:0] wb_rd_word_i;
  output wire [WB_WORD_W-1:0] wb_data_o;

  genvar g;
  wire [WORD_W-1:0] rec_wr_mask;

  generate
    if (DECODER == 0) begin : g_source
      fb_ram_1r1w #(
          .WIDTH  (HALF_W),
          .DEPTH  (SRC_BANK_DEPTH),
          .MASK_EN(0)
      ) u_even (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(src_wr_en_i),
          .wr_addr_i({src_wr_slot_i, src_wr_row_i}),
          .wr_data_i(src_wr_data_i[HALF_W-1:0]),
          .wr_mask_i({HALF_W{1'b1}}),
          .rd_en_i(src_rd_en_i),
          .rd_addr_i({src_rd_slot_i, src_even_row_i}),
          .rd_data_o(src_even_data_o)
      );

      fb_ram_1r1w #(
          .WIDTH  (HALF_W),
          .DEPTH  (SRC_BANK_DEPTH),
          .MASK_EN(0)
      ) u_odd (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(src_wr_en_i),
          .wr_addr_i({src_wr_slot_i, src_wr_row_i}),
          .wr_data_i(src_wr_data_i[AXI_DATA_W-1:HALF_W]),
          .wr_mask_i({HALF_W{1'b1}}),
          .rd_en_i(src_rd_en_i),
          .rd_addr_i({src_rd_slot_i, src_odd_row_i}),
          .rd_data_o(src_odd_data_o)
      );
    end else begin : g_no_source
      // a decoder lane has no source slots
      /* verilator lint_off UNUSEDSIGNAL */
      wire source_unused;
      assign source_unused = ^{src_wr_en_i, src_wr_slot_i, src_wr_row_i, src_wr_data_i, src_rd_en_i,
                               src_rd_slot_i, src_even_row_i, src_odd_row_i};
      /* verilator lint_on UNUSEDSIGNAL */
      assign src_even_data_o = {HALF_W{1'b0}};
      assign src_odd_data_o = {HALF_W{1'b0}};
    end
  endgenerate

  // pixel mask
  generate
    for (g = 0; g < PX_PER_WORD; g = g + 1) begin : g_mask
      assign rec_wr_mask[g*MAX_BITS+:MAX_BITS] = {MAX_BITS{rec_wr_mask_i[g]}};
    end
  endgenerate

  generate
    if (DECODER != 0) begin : g_rec_banks
      // even and odd words in two banks, so the write dma reads 16 pixels a cycle
      localparam integer BANK_DEPTH = REC_DEPTH / 2;
      localparam integer BANK_ADDR_W = REC_ADDR_W - 1;
      wire [BANK_ADDR_W-1:0] wr_row;
      wire [BANK_ADDR_W-1:0] issue_row;
      wire [BANK_ADDR_W-1:0] wb_row;
      wire [BANK_ADDR_W-1:0] rd_row;
      wire [WORD_W-1:0] even_word;
      wire [WORD_W-1:0] odd_word;

      assign wr_row = {rec_write_slot_i, rec_wr_word_i[WORD_ADDR_W-1:1]};
      assign issue_row = {rec_above_slot_i, rec_issued_i[WORD_ADDR_W-1:1]};
      assign wb_row = {rec_svc_slot_i, wb_rd_word_i};
      assign rd_row = rec_issue_i ? issue_row : wb_row;

      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (BANK_DEPTH),
          .MASK_EN(1)
      ) u_rec_even (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i && !rec_wr_word_i[0]),
          .wr_addr_i(wr_row),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i((rec_issue_i && !rec_issued_i[0]) || wb_rd_en_i),
          .rd_addr_i(rd_row),
          .rd_data_o(even_word)
      );

      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (BANK_DEPTH),
          .MASK_EN(1)
      ) u_rec_odd (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i && rec_wr_word_i[0]),
          .wr_addr_i(wr_row),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i((rec_issue_i && rec_issued_i[0]) || wb_rd_en_i),
          .rd_addr_i(rd_row),
          .rd_data_o(odd_word)
      );

      assign rec_data_o = rec_odd_i ? odd_word : even_word;
      assign wb_data_o  = {odd_word, even_word};
      assign rec_cur0_o = {WORD_W{1'b0}};
      assign rec_above0_o = {WORD_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire color_unused;
      assign color_unused = ^{rec_comp_i, rec_g_slot_i};
      /* verilator lint_on UNUSEDSIGNAL */
    end else if (COLOR != 0) begin : g_rec_color
      // component 0 keeps each of its two rows in a memory of its own, so that a line of
      // component 1 or 2 reads both of them beside its own row above
      localparam integer ROW_DEPTH = 1 << WORD_ADDR_W;
      wire [WORD_W-1:0] comp0_row0;
      wire [WORD_W-1:0] comp0_row1;
      wire [WORD_W-1:0] comp1_word;
      wire [WORD_W-1:0] comp2_word;
      reg [COMP_W-1:0] read_comp_q;
      reg g_slot_q;

      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (ROW_DEPTH),
          .MASK_EN(1)
      ) u_comp0_row0 (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i && (rec_comp_i == 2'd0) && !rec_write_slot_i),
          .wr_addr_i(rec_wr_word_i),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i(rec_issue_i),
          .rd_addr_i(rec_issued_i),
          .rd_data_o(comp0_row0)
      );

      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (ROW_DEPTH),
          .MASK_EN(1)
      ) u_comp0_row1 (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i && (rec_comp_i == 2'd0) && rec_write_slot_i),
          .wr_addr_i(rec_wr_word_i),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i(rec_issue_i),
          .rd_addr_i(rec_issued_i),
          .rd_data_o(comp0_row1)
      );

      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (REC_DEPTH),
          .MASK_EN(1)
      ) u_comp1 (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i && (rec_comp_i == 2'd1)),
          .wr_addr_i({rec_write_slot_i, rec_wr_word_i}),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i(rec_issue_i && (rec_comp_i == 2'd1)),
          .rd_addr_i({rec_above_slot_i, rec_issued_i}),
          .rd_data_o(comp1_word)
      );

      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (REC_DEPTH),
          .MASK_EN(1)
      ) u_comp2 (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i && (rec_comp_i == 2'd2)),
          .wr_addr_i({rec_write_slot_i, rec_wr_word_i}),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i(rec_issue_i && (rec_comp_i == 2'd2)),
          .rd_addr_i({rec_above_slot_i, rec_issued_i}),
          .rd_data_o(comp2_word)
      );

      // selects of the read data, taken with the read
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_comp_q <= {COMP_W{1'b0}};
          g_slot_q <= 1'b0;
        end else if (rec_issue_i) begin
          read_comp_q <= rec_comp_i;
          g_slot_q <= rec_g_slot_i;
        end
      end

      assign rec_cur0_o = g_slot_q ? comp0_row1 : comp0_row0;
      assign rec_above0_o = g_slot_q ? comp0_row0 : comp0_row1;
      assign rec_data_o = (read_comp_q == 2'd1) ? comp1_word :
          ((read_comp_q == 2'd2) ? comp2_word : rec_cur0_o);

      // an encoder lane has no write-back
      /* verilator lint_off UNUSEDSIGNAL */
      wire write_back_unused;
      assign write_back_unused = ^{rec_svc_slot_i, wb_rd_en_i, wb_rd_word_i, rec_odd_i};
      /* verilator lint_on UNUSEDSIGNAL */
      assign wb_data_o = {WB_WORD_W{1'b0}};
    end else begin : g_rec_single
      fb_ram_1r1w #(
          .WIDTH  (WORD_W),
          .DEPTH  (REC_DEPTH),
          .MASK_EN(1)
      ) u_reconstructed (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(rec_wr_en_i),
          .wr_addr_i({rec_write_slot_i, rec_wr_word_i}),
          .wr_data_i(rec_wr_data_i),
          .wr_mask_i(rec_wr_mask),
          .rd_en_i(rec_issue_i),
          .rd_addr_i({rec_above_slot_i, rec_issued_i}),
          .rd_data_o(rec_data_o)
      );

      // an encoder lane has no write-back
      /* verilator lint_off UNUSEDSIGNAL */
      wire write_back_unused;
      assign write_back_unused = ^{rec_svc_slot_i, wb_rd_en_i, wb_rd_word_i, rec_odd_i, rec_comp_i,
                                   rec_g_slot_i};
      /* verilator lint_on UNUSEDSIGNAL */
      assign wb_data_o = {WB_WORD_W{1'b0}};
      assign rec_cur0_o = {WORD_W{1'b0}};
      assign rec_above0_o = {WORD_W{1'b0}};
    end
  endgenerate

endmodule
