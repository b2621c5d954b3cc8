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
    rec_ga_slot_i,
    rec_xform_i,
    rec_svc_slot_i,
    rec_issue_i,
    rec_issued_i,
    rec_odd_i,
    rec_data_o,
    rec_cur0_o,
    rec_above0_o,
    rec_pair_o,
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
  localparam integer REC_SLOT_W = (DECODER != 0) ? (DEC_SLOT_W + ((COLOR != 0) ? COMP_W : 0)) : 1;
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
  input wire [REC_SLOT_W-1:0] rec_g_slot_i;
  input wire [REC_SLOT_W-1:0] rec_ga_slot_i;
  input wire rec_xform_i;
  input wire [REC_SLOT_W-1:0] rec_svc_slot_i;
  input wire rec_issue_i;
  input wire [WORD_ADDR_W-1:0] rec_issued_i;
  input wire rec_odd_i;
  output wire [WORD_W-1:0] rec_data_o;
  output wire [WORD_W-1:0] rec_cur0_o;
  output wire [WORD_W-1:0] rec_above0_o;
  output wire [WORD_W-1:0] rec_pair_o;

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
    if ((DECODER != 0) && (COLOR != 0)) begin : g_rec_color_banks
      // four groups of two banks (even and odd words): component 0's slots of even index, of odd
      // index, component 1's and component 2's. A line of component 1 or 2 reads its row above
      // and component 0's two rows, which lie in three different groups
      localparam integer GROUPS = 4;
      localparam integer ROW_W = WORD_ADDR_W - 1;
      localparam integer IDX_W = DEC_SLOT_W;
      localparam integer GROUP_W = 2;
      wire [WORD_W-1:0] even_word[0:GROUPS-1];
      wire [WORD_W-1:0] odd_word[0:GROUPS-1];
      wire [GROUP_W-1:0] write_group;
      wire [GROUP_W-1:0] above_group;
      wire [GROUP_W-1:0] base_group;
      wire [GROUP_W-1:0] base_above_group;
      wire [GROUP_W-1:0] svc_group;
      reg [GROUP_W-1:0] above_group_q;
      reg [GROUP_W-1:0] base_group_q;
      reg [GROUP_W-1:0] base_above_group_q;
      reg [GROUP_W-1:0] svc_group_q;

      // the group of component 0's slots is the low bit of the index
      /* verilator lint_off UNUSEDSIGNAL */
      function [GROUP_W-1:0] group_of;
        input [REC_SLOT_W-1:0] slot;
        begin
          if (slot[REC_SLOT_W-1:IDX_W] == {COMP_W{1'b0}}) begin
            group_of = {1'b0, slot[0]};
          end else begin
            group_of = slot[REC_SLOT_W-1:IDX_W] + 1'b1;
          end
        end
      endfunction
      /* verilator lint_on UNUSEDSIGNAL */

      // row of a slot inside its group: component 0's groups hold two slots, the others four
      function [IDX_W-1:0] row_of;
        input [REC_SLOT_W-1:0] slot;
        begin
          if (slot[REC_SLOT_W-1:IDX_W] == {COMP_W{1'b0}}) begin
            row_of = {1'b0, slot[IDX_W-1:1]};
          end else begin
            row_of = slot[IDX_W-1:0];
          end
        end
      endfunction

      assign write_group = group_of(rec_write_slot_i);
      assign above_group = group_of(rec_above_slot_i);
      assign base_group = group_of(rec_g_slot_i);
      assign base_above_group = group_of(rec_ga_slot_i);
      assign svc_group = group_of(rec_svc_slot_i);

      genvar group;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        localparam integer GROUP_ADDR_W = (group < 2) ? (IDX_W - 1 + ROW_W) : (IDX_W + ROW_W);
        wire above_here;
        wire base_here;
        wire base_above_here;
        wire wb_here;
        wire [IDX_W-1:0] issue_slot_row;
        // component 0's groups hold two slots, so their top row bit is zero
        /* verilator lint_off UNUSEDSIGNAL */
        wire [IDX_W+ROW_W-1:0] wr_row;
        wire [IDX_W+ROW_W-1:0] rd_row;
        /* verilator lint_on UNUSEDSIGNAL */
        wire write_here;

        assign above_here = (above_group == group);
        assign base_here = rec_xform_i && (base_group == group);
        assign base_above_here = rec_xform_i && (base_above_group == group);
        assign wb_here = wb_rd_en_i && (svc_group == group);
        assign write_here = rec_wr_en_i && (write_group == group);
        assign issue_slot_row = above_here ? row_of(rec_above_slot_i) :
            (base_here ? row_of(rec_g_slot_i) : row_of(rec_ga_slot_i));
        assign wr_row = {row_of(rec_write_slot_i), rec_wr_word_i[WORD_ADDR_W-1:1]};
        assign rd_row = rec_issue_i ? {issue_slot_row, rec_issued_i[WORD_ADDR_W-1:1]} :
            {row_of(rec_svc_slot_i), wb_rd_word_i};

        fb_ram_1r1w #(
            .WIDTH  (WORD_W),
            .DEPTH  (1 << GROUP_ADDR_W),
            .MASK_EN(1)
        ) u_even (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .wr_en_i(write_here && !rec_wr_word_i[0]),
            .wr_addr_i(wr_row[GROUP_ADDR_W-1:0]),
            .wr_data_i(rec_wr_data_i),
            .wr_mask_i(rec_wr_mask),
            .rd_en_i((rec_issue_i && !rec_issued_i[0] && (above_here || base_here || base_above_here)) || wb_here),
            .rd_addr_i(rd_row[GROUP_ADDR_W-1:0]),
            .rd_data_o(even_word[group])
        );

        fb_ram_1r1w #(
            .WIDTH  (WORD_W),
            .DEPTH  (1 << GROUP_ADDR_W),
            .MASK_EN(1)
        ) u_odd (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .wr_en_i(write_here && rec_wr_word_i[0]),
            .wr_addr_i(wr_row[GROUP_ADDR_W-1:0]),
            .wr_data_i(rec_wr_data_i),
            .wr_mask_i(rec_wr_mask),
            .rd_en_i((rec_issue_i && (rec_issued_i[0] || !rec_xform_i) &&
                      (above_here || base_here || base_above_here)) || wb_here),
            .rd_addr_i(rd_row[GROUP_ADDR_W-1:0]),
            .rd_data_o(odd_word[group])
        );
      end

      // selects of the read data, taken with the read
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          above_group_q <= {GROUP_W{1'b0}};
          base_group_q <= {GROUP_W{1'b0}};
          base_above_group_q <= {GROUP_W{1'b0}};
          svc_group_q <= {GROUP_W{1'b0}};
        end else begin
          if (rec_issue_i) begin
            above_group_q <= above_group;
            base_group_q <= base_group;
            base_above_group_q <= base_above_group;
          end
          if (wb_rd_en_i) begin
            svc_group_q <= svc_group;
          end
        end
      end

      assign rec_data_o = rec_odd_i ? odd_word[above_group_q] : even_word[above_group_q];
      assign rec_cur0_o = rec_odd_i ? odd_word[base_group_q] : even_word[base_group_q];
      assign rec_above0_o = rec_odd_i ? odd_word[base_above_group_q] : even_word[base_above_group_q];
      assign rec_pair_o = odd_word[above_group_q];
      assign wb_data_o = {odd_word[svc_group_q], even_word[svc_group_q]};
      /* verilator lint_off UNUSEDSIGNAL */
      wire comp_unused;
      assign comp_unused = ^rec_comp_i;
      /* verilator lint_on UNUSEDSIGNAL */
    end else if (DECODER != 0) begin : g_rec_banks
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
          .rd_en_i(rec_issue_i || wb_rd_en_i),
          .rd_addr_i(rd_row),
          .rd_data_o(odd_word)
      );

      assign rec_data_o = rec_odd_i ? odd_word : even_word;
      assign rec_pair_o = odd_word;
      assign wb_data_o  = {odd_word, even_word};
      assign rec_cur0_o = {WORD_W{1'b0}};
      assign rec_above0_o = {WORD_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire color_unused;
      assign color_unused = ^{rec_comp_i, rec_g_slot_i, rec_ga_slot_i, rec_xform_i};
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
      assign write_back_unused = ^{rec_svc_slot_i, wb_rd_en_i, wb_rd_word_i, rec_odd_i, rec_ga_slot_i,
                                   rec_xform_i};
      /* verilator lint_on UNUSEDSIGNAL */
      assign wb_data_o = {WB_WORD_W{1'b0}};
      assign rec_pair_o = {WORD_W{1'b0}};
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
                                   rec_g_slot_i, rec_ga_slot_i, rec_xform_i};
      /* verilator lint_on UNUSEDSIGNAL */
      assign wb_data_o = {WB_WORD_W{1'b0}};
      assign rec_pair_o = {WORD_W{1'b0}};
      assign rec_cur0_o = {WORD_W{1'b0}};
      assign rec_above0_o = {WORD_W{1'b0}};
    end
  endgenerate

endmodule
