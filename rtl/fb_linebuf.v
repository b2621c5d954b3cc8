module fb_linebuf #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer DECODER = 0,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    lb_line_valid_o,
    lb_line_frame_o,
    lb_line_num_o,
    lb_line_last_o,
    lb_line_comp_o,
    lb_line_start_i,
    lb_line_words_i,
    lb_line_comp_i,
    lb_line_xform_i,
    lb_word_valid_o,
    lb_word_ready_i,
    lb_word_src_o,
    lb_word_above_o,
    lb_word_cur0_o,
    lb_word_above0_o,
    lb_word_last_o,
    lb_wr_en_i,
    lb_wr_word_i,
    lb_wr_mask_i,
    lb_wr_data_i,
    lb_line_done_i,
    lb_line_abort_i,
    lb_done_desc_i,
    lb_done_height_i,
    lb_above_slot_o,
    pin_mask_i,
    cw_valid_i,
    cw_desc_i,
    cw_height_i,
    cw_slot_i,
    cw_zero_i,
    cw_take_o,
    lb_src_free_o,
    lb_src_slot_o,
    lb_src_busy_o,
    rdma_alloc_i,
    rdma_alloc_frame_i,
    rdma_alloc_line_i,
    rdma_alloc_last_i,
    rdma_alloc_comp_i,
    rdma_alloc_offset_i,
    rdma_alloc_container_i,
    rdma_alloc_bits_i,
    rdma_wr_en_i,
    rdma_wr_slot_i,
    rdma_wr_row_i,
    rdma_wr_data_i,
    lb_wb_valid_o,
    lb_wb_desc_o,
    lb_wb_height_o,
    wdma_wb_take_i,
    wdma_rd_req_i,
    wdma_rd_word_i,
    lb_rd_gnt_o,
    lb_rd_valid_o,
    lb_rd_data_o,
    wdma_wb_done_i
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_bus.vh"
  `include "fb_dec.vh"

  // beat and slot geometry of the read dma
  localparam integer SLOT_ROWS = 32;
  localparam integer HALF_W = AXI_DATA_W / 2;
  localparam integer HALF_OFFSET_W = BEAT_OFFSET_W - 1;
  localparam integer SLOT_BYTE_W = 10;
  localparam integer HALF_INDEX_W = SLOT_BYTE_W - HALF_OFFSET_W;
  localparam integer WORD_BYTES_MAX = 16;
  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer WB_WORD_W = 2 * WORD_W;
  // a decoder with color keeps a group of slots for each component, slot = {component, index}
  localparam integer DEC_COLOR = ((COLOR != 0) && (DECODER != 0)) ? 1 : 0;
  localparam integer LB_SLOT_W = DEC_SLOT_W + DEC_COLOR * COMP_W;
  localparam integer LB_SLOTS = 1 << LB_SLOT_W;
  // each component starts with the first slot of its group as its row above
  localparam [COMPONENTS*LB_SLOT_W-1:0] ABOVE_RESET = (DEC_COLOR != 0) ?
      ((2 << (2 * LB_SLOT_W + DEC_SLOT_W)) | (1 << (LB_SLOT_W + DEC_SLOT_W))) : 0;

  input wire clk_i;
  input wire rst_ni;

  // lane side
  output wire lb_line_valid_o;
  output wire [FRAME_W-1:0] lb_line_frame_o;
  output wire [LINE_W-1:0] lb_line_num_o;
  output wire lb_line_last_o;
  output wire [COMP_W-1:0] lb_line_comp_o;
  input wire lb_line_start_i;
  input wire [WORD_ADDR_W:0] lb_line_words_i;
  input wire [COMP_W-1:0] lb_line_comp_i;
  input wire lb_line_xform_i;
  output wire lb_word_valid_o;
  input wire lb_word_ready_i;
  output wire [WORD_W-1:0] lb_word_src_o;
  output wire [WORD_W-1:0] lb_word_above_o;
  output wire [WORD_W-1:0] lb_word_cur0_o;
  output wire [WORD_W-1:0] lb_word_above0_o;
  output wire lb_word_last_o;
  input wire lb_wr_en_i;
  input wire [WORD_ADDR_W-1:0] lb_wr_word_i;
  input wire [PX_PER_WORD-1:0] lb_wr_mask_i;
  input wire [WORD_W-1:0] lb_wr_data_i;
  input wire lb_line_done_i;
  input wire lb_line_abort_i;
  input wire [DLINE_W-1:0] lb_done_desc_i;
  input wire [HEIGHT_W-1:0] lb_done_height_i;

  // concealment copies, decoder
  output wire [COMPONENTS*LB_SLOT_W-1:0] lb_above_slot_o;
  input wire [LB_SLOTS-1:0] pin_mask_i;
  input wire cw_valid_i;
  input wire [DLINE_W-1:0] cw_desc_i;
  input wire [HEIGHT_W-1:0] cw_height_i;
  input wire [LB_SLOT_W-1:0] cw_slot_i;
  input wire cw_zero_i;
  output wire cw_take_o;

  // read dma side, encoder
  output wire lb_src_free_o;
  output wire lb_src_slot_o;
  output wire lb_src_busy_o;
  input wire rdma_alloc_i;
  input wire [FRAME_W-1:0] rdma_alloc_frame_i;
  input wire [LINE_W-1:0] rdma_alloc_line_i;
  input wire rdma_alloc_last_i;
  input wire [COMP_W-1:0] rdma_alloc_comp_i;
  input wire [BEAT_OFFSET_W-1:0] rdma_alloc_offset_i;
  input wire [CONTAINER_W-1:0] rdma_alloc_container_i;
  input wire [BITS_W-1:0] rdma_alloc_bits_i;
  input wire rdma_wr_en_i;
  input wire rdma_wr_slot_i;
  input wire [SLOT_ROW_W-1:0] rdma_wr_row_i;
  input wire [AXI_DATA_W-1:0] rdma_wr_data_i;

  // write dma side, decoder
  output wire lb_wb_valid_o;
  output wire [DLINE_W-1:0] lb_wb_desc_o;
  output wire [HEIGHT_W-1:0] lb_wb_height_o;
  input wire wdma_wb_take_i;
  input wire wdma_rd_req_i;
  input wire [WB_WORD_ADDR_W-1:0] wdma_rd_word_i;
  output wire lb_rd_gnt_o;
  output reg lb_rd_valid_o;
  output reg [WB_WORD_W-1:0] lb_rd_data_o;
  input wire wdma_wb_done_i;

  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_URGENT = 2;
  localparam integer OUT_PTR_W = 2;
  localparam integer OUT_COUNT_W = 3;
  // component 0's words travel beside the others only in a build with color
  localparam integer XFORM_EN = (COLOR != 0) ? 1 : 0;
  localparam integer OUT_W = (XFORM_EN != 0) ? (4 * WORD_W + 1) : (2 * WORD_W + 1);
  localparam integer REC_SLOT_W = (DECODER != 0) ? LB_SLOT_W : 1;
  localparam integer PX_FIELD_W = 16;

  integer i;
  // only the component bits of the slot's group are compared
  /* verilator lint_off UNUSEDSIGNAL */
  integer group_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // slot state
  reg [1:0] src_valid_q;
  reg alloc_slot_q;
  reg head_q;
  reg active_q;
  reg above_q;
  reg [FRAME_W-1:0] tag_frame_q[0:1];
  reg [LINE_W-1:0] tag_line_q[0:1];
  reg [1:0] tag_last_q;
  reg [COMP_W-1:0] tag_comp_q[0:1];
  reg [BEAT_OFFSET_W-1:0] tag_offset_q[0:1];
  reg [CONTAINER_W-1:0] tag_container_q[0:1];
  reg [BITS_W-1:0] tag_bits_q[0:1];
  reg [SLOT_ROWS-1:0] landed_q[0:1];

  // decoder slots: the line being written, the row above, lines queued for write-back, and the
  // line the write dma is reading
  reg [LB_SLOT_W-1:0] wr_slot_q;
  reg [COMPONENTS*LB_SLOT_W-1:0] above_slots_q;
  reg [LB_SLOT_W-1:0] prev0_slot_q;
  reg prev0_valid_q;
  reg [LB_SLOTS-1:0] queued_q;
  reg [LB_SLOT_W-1:0] wbq_q[0:LB_SLOTS-1];
  reg [LB_SLOT_W-1:0] wbq_head_q;
  reg [LB_SLOT_W-1:0] wbq_tail_q;
  reg [LB_SLOT_W:0] wbq_count_q;
  reg [DLINE_W-1:0] wb_desc_q[0:LB_SLOTS-1];
  reg [HEIGHT_W-1:0] wb_height_q[0:LB_SLOTS-1];
  reg svc_valid_q;
  reg svc_conceal_q;
  reg svc_zero_q;
  reg [LB_SLOT_W-1:0] svc_slot_q;
  reg [LB_SLOTS-1:0] slot_busy;
  reg free_valid;
  reg [LB_SLOT_W-1:0] free_slot;
  wire wb_decoded;
  wire [LB_SLOT_W-1:0] wb_slot;
  wire [LB_SLOT_W-1:0] above_slot;
  wire [LB_SLOT_W-1:0] above0_slot;
  wire [COMP_W-1:0] dec_comp;
  wire dec_parity;
  wire [REC_SLOT_W-1:0] above_sel;
  wire [REC_SLOT_W-1:0] write_sel;
  wire [REC_SLOT_W-1:0] svc_sel;
  wire [REC_SLOT_W-1:0] g_sel;
  wire [REC_SLOT_W-1:0] ga_sel;
  wire line_above;
  reg wdma_s1_zero_q;

  // word stream
  reg [WORD_ADDR_W:0] words_q;
  reg [WORD_ADDR_W:0] issued_q;
  reg [SLOT_BYTE_W-1:0] byte_pos_q;
  reg s1_valid_q;
  reg s1_last_q;
  reg s1_odd_first_q;
  reg [HALF_OFFSET_W-1:0] s1_offset_q;
  reg s2_valid_q;
  reg s2_last_q;
  reg s2_odd_first_q;
  reg [HALF_OFFSET_W-1:0] s2_offset_q;
  reg [HALF_W-1:0] s2_even_q;
  reg [HALF_W-1:0] s2_odd_q;
  reg [WORD_W-1:0] s2_above_q;
  reg [OUT_W-1:0] out_mem_q[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] out_wr_ptr_q;
  reg [OUT_PTR_W-1:0] out_rd_ptr_q;
  reg [OUT_COUNT_W-1:0] out_count_q;
  reg wdma_s1_q;
  reg live_q;

  wire start;
  wire done;
  wire finish;
  wire [4:0] word_bytes;
  // only the beat index of the last byte and the low 16 bytes of the window are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_BYTE_W-1:0] word_end;
  wire [AXI_DATA_W-1:0] window_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_ROW_W-1:0] row_first;
  wire [SLOT_ROW_W-1:0] row_last;
  wire landed_ok;
  wire [OUT_COUNT_W:0] in_flight;
  wire issue;
  wire from_pair;
  wire rec_issue;
  reg s1_pair_q;
  reg [WORD_W-1:0] pair_q;
  wire [WORD_W-1:0] rec_pair;
  wire lane_urgent;
  wire [HALF_INDEX_W-1:0] half_first;
  wire [SLOT_ROW_W-1:0] even_row;
  wire [SLOT_ROW_W-1:0] odd_row;
  wire [HALF_W-1:0] even_data;
  wire [HALF_W-1:0] odd_data;
  wire [WORD_W-1:0] rec_data;
  wire [WORD_W-1:0] rec_cur0;
  wire [WORD_W-1:0] rec_above0;
  reg [WORD_W-1:0] s2_cur0_q;
  reg [WORD_W-1:0] s2_above0_q;
  wire [WB_WORD_W-1:0] wb_data;
  reg s1_odd_q;
  wire wdma_gnt;
  wire wdma_read;
  wire [AXI_DATA_W-1:0] window;
  wire [8*WORD_BYTES_MAX-1:0] word_bytes_le;
  reg [WORD_W-1:0] src_word;
  reg [PX_FIELD_W-1:0] px;
  wire [PX_FIELD_W-1:0] bits_mask;
  wire out_push;
  wire out_pop;
  wire [OUT_W-1:0] out_head;

  assign start  = lb_line_start_i;
  assign done   = lb_line_done_i;
  assign finish = lb_line_done_i || lb_line_abort_i;

  // lane side
  generate
    if (DECODER != 0) begin : g_dec_valid
      assign lb_line_valid_o = live_q && !active_q && free_valid;
      assign lb_line_frame_o = {FRAME_W{1'b0}};
      assign lb_line_num_o   = {LINE_W{1'b0}};
      assign lb_line_last_o  = 1'b0;
      assign lb_line_comp_o  = {COMP_W{1'b0}};
      assign lb_src_free_o   = 1'b0;
      assign lb_src_busy_o   = 1'b0;
    end else begin : g_enc_valid
      assign lb_line_valid_o = live_q && !active_q && src_valid_q[head_q];
      assign lb_line_frame_o = tag_frame_q[head_q];
      assign lb_line_num_o   = tag_line_q[head_q];
      assign lb_line_last_o  = tag_last_q[head_q];
      assign lb_line_comp_o  = (COLOR != 0) ? tag_comp_q[head_q] : {COMP_W{1'b0}};
      assign lb_src_free_o   = live_q && !src_valid_q[alloc_slot_q];
      assign lb_src_busy_o   = |src_valid_q;
      // an encoder lane takes every line in its own slot order
      /* verilator lint_off UNUSEDSIGNAL */
      wire free_unused;
      assign free_unused = free_valid;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign lb_src_slot_o = alloc_slot_q;

  // a slot is free when it is none of: row above, line being written, queued or read for
  // write-back, or held as a concealment copy
  // with color the slot is taken from the group of the next line's component; under the transform
  // a row of component 0 goes to the memory that does not hold its row above, so that components 1
  // and 2 read both beside each other
  assign above0_slot = above_slots_q[0+:LB_SLOT_W];
  assign dec_comp = (DEC_COLOR != 0) ? lb_line_comp_i : {COMP_W{1'b0}};
  assign dec_parity = (DEC_COLOR != 0) && lb_line_xform_i && (dec_comp == {COMP_W{1'b0}});


  always @* begin
    free_valid = 1'b0;
    free_slot  = {LB_SLOT_W{1'b0}};
    for (i = LB_SLOTS - 1; i >= 0; i = i - 1) begin
      slot_busy[i] = (above0_slot == i[LB_SLOT_W-1:0]) || queued_q[i] || pin_mask_i[i] ||
          (active_q && (wr_slot_q == i[LB_SLOT_W-1:0])) ||
          (svc_valid_q && (svc_slot_q == i[LB_SLOT_W-1:0]));
      group_index = i / DEC_SLOTS;
      if (DEC_COLOR != 0) begin
        slot_busy[i] = slot_busy[i] || (above_slots_q[LB_SLOT_W+:LB_SLOT_W] == i[LB_SLOT_W-1:0]) ||
            (above_slots_q[2*LB_SLOT_W+:LB_SLOT_W] == i[LB_SLOT_W-1:0]) ||
            (prev0_valid_q && (prev0_slot_q == i[LB_SLOT_W-1:0])) ||
            (group_index[COMP_W-1:0] != dec_comp) || (dec_parity && (i[0] == above0_slot[0]));
      end
      if (!slot_busy[i]) begin
        free_valid = 1'b1;
        free_slot  = i[LB_SLOT_W-1:0];
      end
    end
  end

  // write-back: decoded lines first, then the next concealed line
  assign wb_decoded = wbq_count_q != {(LB_SLOT_W + 1) {1'b0}};
  assign wb_slot = wbq_q[wbq_head_q];
  assign lb_wb_valid_o = (DECODER != 0) && (wb_decoded || cw_valid_i);
  assign lb_wb_desc_o = wb_decoded ? wb_desc_q[wb_slot] : cw_desc_i;
  assign lb_wb_height_o = wb_decoded ? wb_height_q[wb_slot] : cw_height_i;
  assign cw_take_o = wdma_wb_take_i && !wb_decoded;
  assign lb_above_slot_o = above_slots_q;

  generate
    if (DECODER != 0) begin : g_dec_slots
      assign above_sel = above_slot;
      assign write_sel = wr_slot_q;
      assign svc_sel   = svc_slot_q;
      assign g_sel     = above0_slot;
      assign ga_sel    = prev0_slot_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire rows_unused;
      assign rows_unused = line_above;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_enc_slots
      assign above_sel = line_above;
      assign write_sel = !line_above;
      assign svc_sel   = 1'b0;
      assign g_sel     = above_q;
      assign ga_sel    = !above_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire slots_unused;
      assign slots_unused = ^{above_slot, prev0_valid_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // rows of each component in the encoder: above_q is component 0's row above, above_rows_q
  // those of components 1 and 2
  reg [COMPONENTS-1:1] above_rows_q;
  reg [COMP_W-1:0] line_comp_q;
  reg line_xform_q;
  wire [COMP_W-1:0] line_comp;
  wire line_shift;

  assign line_comp = (XFORM_EN != 0) ? line_comp_q : {COMP_W{1'b0}};
  assign line_shift = line_xform_q && (line_comp != {COMP_W{1'b0}});
  assign above_slot = (line_comp == 2'd1) ? above_slots_q[LB_SLOT_W+:LB_SLOT_W] :
      ((line_comp == 2'd2) ? above_slots_q[2*LB_SLOT_W+:LB_SLOT_W] : above0_slot);
  assign line_above = (line_comp == 2'd1) ? above_rows_q[1] :
      ((line_comp == 2'd2) ? above_rows_q[2] : above_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_rows_q <= {(COMPONENTS - 1) {1'b1}};
      line_comp_q <= {COMP_W{1'b0}};
      line_xform_q <= 1'b0;
    end else begin
      if (start) begin
        line_comp_q  <= lb_line_comp_i;
        line_xform_q <= lb_line_xform_i && (XFORM_EN != 0);
      end
      if (done && (line_comp == 2'd1)) begin
        above_rows_q[1] <= !above_rows_q[1];
      end
      if (done && (line_comp == 2'd2)) begin
        above_rows_q[2] <= !above_rows_q[2];
      end
    end
  end

  // slot bookkeeping
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      src_valid_q <= 2'b00;
      alloc_slot_q <= 1'b0;
      head_q <= 1'b0;
      active_q <= 1'b0;
      above_q <= 1'b1;
      wr_slot_q <= {LB_SLOT_W{1'b0}};
      above_slots_q <= ABOVE_RESET;
      prev0_slot_q <= {LB_SLOT_W{1'b0}};
      prev0_valid_q <= 1'b0;
      queued_q <= {LB_SLOTS{1'b0}};
      wbq_head_q <= {LB_SLOT_W{1'b0}};
      wbq_tail_q <= {LB_SLOT_W{1'b0}};
      wbq_count_q <= {(LB_SLOT_W + 1) {1'b0}};
      svc_valid_q <= 1'b0;
      svc_conceal_q <= 1'b0;
      svc_zero_q <= 1'b0;
      svc_slot_q <= {LB_SLOT_W{1'b0}};
    end else begin
      live_q <= 1'b1;
      if (rdma_alloc_i && (DECODER == 0)) begin
        src_valid_q[alloc_slot_q] <= 1'b1;
        alloc_slot_q <= !alloc_slot_q;
      end
      if (finish) begin
        active_q <= 1'b0;
      end
      if (done && (line_comp == {COMP_W{1'b0}})) begin
        above_q <= !above_q;
      end
      if (done) begin
        if (DECODER == 0) begin
          src_valid_q[head_q] <= 1'b0;
          head_q <= !head_q;
        end
      end
      if (start) begin
        active_q <= 1'b1;
      end

      // decoder slots
      if (DECODER != 0) begin
        if (start) begin
          wr_slot_q <= free_slot;
        end
        if (wdma_wb_done_i) begin
          svc_valid_q <= 1'b0;
          if (!svc_conceal_q) begin
            queued_q[svc_slot_q] <= 1'b0;
          end
        end
        if (done) begin
          for (i = 0; i < COMPONENTS; i = i + 1) begin
            if (line_comp == i[COMP_W-1:0]) begin
              above_slots_q[i*LB_SLOT_W+:LB_SLOT_W] <= wr_slot_q;
            end
          end
          // component 0's previous row serves components 1 and 2 of the same line
          if (DEC_COLOR != 0) begin
            if (line_comp == {COMP_W{1'b0}}) begin
              prev0_slot_q  <= above0_slot;
              prev0_valid_q <= line_xform_q;
            end else if (line_comp == 2'd2) begin
              prev0_valid_q <= 1'b0;
            end
          end
          queued_q[wr_slot_q] <= 1'b1;
          wbq_tail_q <= wbq_tail_q + 1'b1;
        end
        if (wdma_wb_take_i) begin
          svc_valid_q <= 1'b1;
          svc_conceal_q <= !wb_decoded;
          svc_zero_q <= !wb_decoded && cw_zero_i;
          svc_slot_q <= wb_decoded ? wb_slot : cw_slot_i;
          if (wb_decoded) begin
            wbq_head_q <= wbq_head_q + 1'b1;
          end
        end
        if (done && !(wdma_wb_take_i && wb_decoded)) begin
          wbq_count_q <= wbq_count_q + 1'b1;
        end else if (!done && wdma_wb_take_i && wb_decoded) begin
          wbq_count_q <= wbq_count_q - 1'b1;
        end
      end
    end
  end

  // slot tags
  always @(posedge clk_i) begin
    if (rdma_alloc_i) begin
      tag_frame_q[alloc_slot_q] <= rdma_alloc_frame_i;
      tag_line_q[alloc_slot_q] <= rdma_alloc_line_i;
      tag_last_q[alloc_slot_q] <= rdma_alloc_last_i;
      tag_comp_q[alloc_slot_q] <= rdma_alloc_comp_i;
      tag_offset_q[alloc_slot_q] <= rdma_alloc_offset_i;
      tag_container_q[alloc_slot_q] <= rdma_alloc_container_i;
      tag_bits_q[alloc_slot_q] <= rdma_alloc_bits_i;
    end
    if (done) begin
      wbq_q[wbq_tail_q] <= wr_slot_q;
      wb_desc_q[wr_slot_q] <= lb_done_desc_i;
      wb_height_q[wr_slot_q] <= lb_done_height_i;
    end
  end

  // landed beats
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q[0] <= {SLOT_ROWS{1'b0}};
      landed_q[1] <= {SLOT_ROWS{1'b0}};
    end else begin
      if (rdma_alloc_i) begin
        landed_q[alloc_slot_q] <= {SLOT_ROWS{1'b0}};
      end
      if (rdma_wr_en_i) begin
        landed_q[rdma_wr_slot_i][rdma_wr_row_i] <= 1'b1;
      end
    end
  end

  // word issue
  assign word_bytes = (tag_container_q[head_q] == CONTAINER_8) ? 5'd8 :
                      (tag_container_q[head_q] == CONTAINER_10) ? 5'd10 :
                      (tag_container_q[head_q] == CONTAINER_12) ? 5'd12 : 5'd16;
  assign word_end = byte_pos_q + {{(SLOT_BYTE_W - 5) {1'b0}}, word_bytes} - 1'b1;
  assign row_first = byte_pos_q[SLOT_BYTE_W-1:BEAT_OFFSET_W];
  assign row_last = word_end[SLOT_BYTE_W-1:BEAT_OFFSET_W];
  assign landed_ok = (DECODER != 0) || (landed_q[head_q][row_first] && landed_q[head_q][row_last]);
  assign in_flight = {1'b0, out_count_q} + {3'b000, s1_valid_q} + {3'b000, s2_valid_q};
  // the write dma goes first on a decoded line, so a lane waits at most one stripe-line write;
  // on a concealed line, which has no deadline, it goes first only while the lane holds two words.
  // A decoder lane reads its row above in pairs of words outside the transform, and takes each odd
  // word from the pair without the read port
  assign lane_urgent = in_flight < OUT_URGENT[OUT_COUNT_W:0];
  assign from_pair = (DECODER != 0) && issued_q[0] && !line_shift;
  assign issue = active_q && !finish && (issued_q != words_q) && landed_ok &&
                 (in_flight < OUT_DEPTH[OUT_COUNT_W:0]) &&
                 (!wdma_rd_req_i || (DECODER == 0) || (svc_conceal_q && lane_urgent) || from_pair);
  assign rec_issue = issue && !from_pair;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= {(WORD_ADDR_W + 1) {1'b0}};
      issued_q <= {(WORD_ADDR_W + 1) {1'b0}};
      byte_pos_q <= {SLOT_BYTE_W{1'b0}};
    end else if (start) begin
      words_q <= lb_line_words_i;
      issued_q <= {(WORD_ADDR_W + 1) {1'b0}};
      byte_pos_q <= {{(SLOT_BYTE_W - BEAT_OFFSET_W) {1'b0}}, tag_offset_q[head_q]};
    end else if (issue) begin
      issued_q   <= issued_q + 1'b1;
      byte_pos_q <= byte_pos_q + {{(SLOT_BYTE_W - 5) {1'b0}}, word_bytes};
    end
  end

  // a word of up to 16 bytes spans two half beats, one from each bank
  assign half_first = byte_pos_q[SLOT_BYTE_W-1:HALF_OFFSET_W];
  assign even_row = half_first[0] ? half_first[HALF_INDEX_W-1:1] + 1'b1 :
                                    half_first[HALF_INDEX_W-1:1];
  assign odd_row = half_first[HALF_INDEX_W-1:1];

  // a decoder lane has no source slots
  generate
    if (DECODER != 0) begin : g_no_source
      /* verilator lint_off UNUSEDSIGNAL */
      wire source_unused;
      assign source_unused = ^{src_valid_q, tag_comp_q[0], tag_comp_q[1], tag_frame_q[0], tag_frame_q[1],
                               tag_line_q[0],
                               tag_line_q[1], tag_last_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // a line concealed as zeros needs no read, so it is never refused
  assign wdma_gnt = (DECODER != 0) && live_q && wdma_rd_req_i && (svc_zero_q || !rec_issue);
  assign lb_rd_gnt_o = wdma_gnt;
  assign wdma_read = wdma_gnt && !svc_zero_q;

  fb_linebuf_banks #(
      .MAX_BITS(MAX_BITS),
      .DECODER (DECODER),
      .COLOR   (COLOR)
  ) u_banks (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .src_wr_en_i(rdma_wr_en_i),
      .src_wr_slot_i(rdma_wr_slot_i),
      .src_wr_row_i(rdma_wr_row_i),
      .src_wr_data_i(rdma_wr_data_i),
      .src_rd_en_i(issue),
      .src_rd_slot_i(head_q),
      .src_even_row_i(even_row),
      .src_odd_row_i(odd_row),
      .src_even_data_o(even_data),
      .src_odd_data_o(odd_data),
      .rec_wr_en_i(lb_wr_en_i),
      .rec_wr_word_i(lb_wr_word_i),
      .rec_wr_mask_i(lb_wr_mask_i),
      .rec_wr_data_i(lb_wr_data_i),
      .rec_write_slot_i(write_sel),
      .rec_comp_i(line_comp),
      .rec_above_slot_i(above_sel),
      .rec_g_slot_i(g_sel),
      .rec_ga_slot_i(ga_sel),
      .rec_xform_i(line_shift),
      .rec_svc_slot_i(svc_sel),
      .rec_issue_i(rec_issue),
      .rec_issued_i(issued_q[WORD_ADDR_W-1:0]),
      .rec_odd_i(s1_odd_q),
      .rec_data_o(rec_data),
      .rec_cur0_o(rec_cur0),
      .rec_above0_o(rec_above0),
      .rec_pair_o(rec_pair),
      .wb_rd_en_i(wdma_read),
      .wb_rd_word_i(wdma_rd_word_i),
      .wb_data_o(wb_data)
  );

  // read pipeline
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_pair_q <= 1'b0;
      s2_valid_q <= 1'b0;
      wdma_s1_q <= 1'b0;
      lb_rd_valid_o <= 1'b0;
      pair_q <= {WORD_W{1'b0}};
    end else begin
      s1_valid_q <= issue;
      if (issue) begin
        s1_pair_q <= from_pair;
      end
      s2_valid_q <= s1_valid_q && !finish;
      wdma_s1_q <= wdma_gnt;
      lb_rd_valid_o <= wdma_s1_q;
      if (s1_valid_q && !s1_pair_q) begin
        pair_q <= rec_pair;
      end
    end
  end

  always @(posedge clk_i) begin
    if (issue) begin
      s1_odd_q <= issued_q[0];
      s1_last_q <= (issued_q + 1'b1) == words_q;
      s1_odd_first_q <= half_first[0];
      s1_offset_q <= byte_pos_q[HALF_OFFSET_W-1:0];
    end
    if (s1_valid_q) begin
      s2_last_q <= s1_last_q;
      s2_odd_first_q <= s1_odd_first_q;
      s2_offset_q <= s1_offset_q;
      s2_even_q <= even_data;
      s2_odd_q <= odd_data;
      s2_above_q <= s1_pair_q ? pair_q : rec_data;
      s2_cur0_q <= line_shift ? rec_cur0 : {WORD_W{1'b0}};
      s2_above0_q <= line_shift ? rec_above0 : {WORD_W{1'b0}};
    end
    wdma_s1_zero_q <= svc_zero_q;
    if (wdma_s1_q) begin
      lb_rd_data_o <= wdma_s1_zero_q ? {WB_WORD_W{1'b0}} : wb_data;
    end
  end

  // byte alignment and container unpacking
  assign window = s2_odd_first_q ? {s2_even_q, s2_odd_q} : {s2_odd_q, s2_even_q};
  assign window_shifted = window >> {s2_offset_q, 3'b000};
  assign word_bytes_le = window_shifted[8*WORD_BYTES_MAX-1:0];
  assign bits_mask = ~({PX_FIELD_W{1'b1}} << tag_bits_q[head_q]);

  always @* begin
    src_word = {WORD_W{1'b0}};
    for (i = 0; i < PX_PER_WORD; i = i + 1) begin
      case (tag_container_q[head_q])
        CONTAINER_8: px = {8'h00, word_bytes_le[i*8+:8]};
        CONTAINER_10: px = {6'h00, word_bytes_le[i*10+:10]};
        CONTAINER_12: px = {4'h0, word_bytes_le[i*12+:12]};
        default: px = word_bytes_le[i*16+:16];
      endcase
      px = px & bits_mask;
      src_word[i*MAX_BITS+:MAX_BITS] = px[MAX_BITS-1:0];
    end
  end

  // output buffer, flushed when the line is done
  assign out_push = s2_valid_q && !finish;
  assign out_pop = lb_word_valid_o && lb_word_ready_i;
  assign out_head = out_mem_q[out_rd_ptr_q];
  assign lb_word_valid_o = (out_count_q != {OUT_COUNT_W{1'b0}});
  assign lb_word_src_o = out_head[WORD_W-1:0];
  assign lb_word_above_o = out_head[2*WORD_W-1:WORD_W];
  assign lb_word_last_o = out_head[2*WORD_W];

  generate
    if (XFORM_EN != 0) begin : g_out_color
      assign lb_word_cur0_o   = out_head[2*WORD_W+1+:WORD_W];
      assign lb_word_above0_o = out_head[3*WORD_W+1+:WORD_W];
    end else begin : g_out_gray
      assign lb_word_cur0_o   = {WORD_W{1'b0}};
      assign lb_word_above0_o = {WORD_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire color_unused;
      assign color_unused = ^{s2_cur0_q, s2_above0_q, lb_line_comp_i, tag_comp_q[0], tag_comp_q[1],
                              line_comp_q, line_xform_q};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_q <= {OUT_PTR_W{1'b0}};
      out_count_q  <= {OUT_COUNT_W{1'b0}};
    end else if (finish) begin
      out_wr_ptr_q <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_q <= {OUT_PTR_W{1'b0}};
      out_count_q  <= {OUT_COUNT_W{1'b0}};
    end else begin
      if (out_push) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
      if (out_push && !out_pop) begin
        out_count_q <= out_count_q + 1'b1;
      end else if (out_pop && !out_push) begin
        out_count_q <= out_count_q - 1'b1;
      end
    end
  end

  wire [OUT_W-1:0] out_entry;

  generate
    if (XFORM_EN != 0) begin : g_entry_color
      assign out_entry = {s2_above0_q, s2_cur0_q, s2_last_q, s2_above_q, src_word};
    end else begin : g_entry_gray
      assign out_entry = {s2_last_q, s2_above_q, src_word};
    end
  endgenerate

  always @(posedge clk_i) begin
    if (out_push) begin
      out_mem_q[out_wr_ptr_q] <= out_entry;
    end
  end

endmodule
