module fb_ctxcolor_fv #(
    parameter int MAX_BITS = 8,
    parameter int LANES = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] watch_bank,
    input logic [5:0] watch_row,
    input logic [2*(191+3*32)-1:0] enc_cfg_i,
    input logic lb_line_valid_i,
    input logic [15:0] lb_line_frame_i,
    input logic [11:0] lb_line_num_i,
    input logic lb_line_last_i,
    input logic [1:0] lb_line_comp_i,
    input logic lb_word_valid_i,
    input logic [8*MAX_BITS-1:0] lb_word_src_i,
    input logic [8*MAX_BITS-1:0] lb_word_above_i,
    input logic [8*MAX_BITS-1:0] lb_word_cur0_i,
    input logic [8*MAX_BITS-1:0] lb_word_above0_i,
    input logic lb_word_last_i,
    input logic genc_sym_ready_i,
    input logic pack_px_ready_i,
    input logic pack_half_free_i,
    input logic pack_line_done_i,
    input logic pack_line_raw_i,
    input logic rate_near_ack_i,
    input logic [3:0] rate_near_i
);

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int ADDR_W = 32;

  // the lane's context stage with the sequencer, the loop and the run unit cut off: the signals they
  // drive into the store and the RUNindex swap are made free by the sby script, and the ports are
  // free so that nothing behind the cut folds to a constant first
  fb_ctx #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(1)
  ) u_ctx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_cfg_i(enc_cfg_i),
      .lb_line_valid_i(lb_line_valid_i),
      .lb_line_frame_i(lb_line_frame_i),
      .lb_line_num_i(lb_line_num_i),
      .lb_line_last_i(lb_line_last_i),
      .lb_line_comp_i(lb_line_comp_i),
      .lb_line_start_o(),
      .lb_line_xform_o(),
      .lb_line_start_comp_o(),
      .lb_line_words_o(),
      .lb_word_valid_i(lb_word_valid_i),
      .lb_word_ready_o(),
      .lb_word_src_i(lb_word_src_i),
      .lb_word_above_i(lb_word_above_i),
      .lb_word_cur0_i(lb_word_cur0_i),
      .lb_word_above0_i(lb_word_above0_i),
      .lb_word_last_i(lb_word_last_i),
      .lb_wr_en_o(),
      .lb_wr_word_o(),
      .lb_wr_mask_o(),
      .lb_wr_data_o(),
      .lb_line_done_o(),
      .ctx_sym_valid_o(),
      .genc_sym_ready_i(genc_sym_ready_i),
      .ctx_sym_o(),
      .ctx_px_valid_o(),
      .pack_px_ready_i(pack_px_ready_i),
      .ctx_px_count_o(),
      .ctx_px_data_o(),
      .pack_half_free_i(pack_half_free_i),
      .ctx_half_claim_o(),
      .pack_line_done_i(pack_line_done_i),
      .pack_line_raw_i(pack_line_raw_i),
      .rate_near_req_o(),
      .rate_near_parity_o(),
      .rate_near_ack_i(rate_near_ack_i),
      .rate_near_i(rate_near_i),
      .ctx_busy_o()
  );

  // free signals inside the stage
  logic line_start;
  logic [1:0] line_comp;
  logic clear;
  logic [4:0] clear_bits;
  logic [3:0] clear_near;
  logic rd_en;
  logic [5:0] rd_row;
  logic wr_en;
  logic [3:0] wr_bank;
  logic [5:0] wr_row;
  logic [CTX_W-1:0] wr_ctx;
  logic ri_wr_en;
  logic ri_wr_type;
  logic [20:0] ri_wr_a;
  logic [6:0] ri_wr_n;
  logic [6:0] ri_wr_nn;
  logic run_index_wr_en;
  logic [4:0] run_index_wr;

  assign line_start = u_ctx.line_start;
  assign line_comp = u_ctx.line_comp;
  assign clear = u_ctx.ctx_clear;
  assign clear_bits = u_ctx.clear_bits;
  assign clear_near = u_ctx.clear_near;
  assign rd_en = u_ctx.ctx_rd_en;
  assign rd_row = u_ctx.ctx_rd_row;
  assign wr_en = u_ctx.ctx_wr_en;
  assign wr_bank = u_ctx.ctx_wr_bank;
  assign wr_row = u_ctx.ctx_wr_row;
  assign wr_ctx = u_ctx.ctx_wr_ctx;
  assign ri_wr_en = u_ctx.ri_wr_en;
  assign ri_wr_type = u_ctx.ri_wr_type;
  assign ri_wr_a = u_ctx.ri_wr_a;
  assign ri_wr_n = u_ctx.ri_wr_n;
  assign ri_wr_nn = u_ctx.ri_wr_nn;
  assign run_index_wr_en = u_ctx.run_index_wr_en;
  assign run_index_wr = u_ctx.run_index_wr;

  // what the stage shows the loop and the run unit
  logic [BANKS*CTX_W-1:0] rd_ctx;
  logic [41:0] ri_a;
  logic [13:0] ri_n;
  logic [13:0] ri_nn;
  logic [4:0] run_index;

  assign rd_ctx = u_ctx.ctx_row;
  assign ri_a = u_ctx.ri_a;
  assign ri_n = u_ctx.ri_n;
  assign ri_nn = u_ctx.ri_nn;
  assign run_index = u_ctx.run_index;

  // line history: the cycles one and two after a line start, when the RUNindex is swapped
  logic first_cycle = 1'b1;
  logic [3:0] watch_bank_q;
  logic [5:0] watch_row_q;
  logic [1:0] comp_q;
  logic start_q;
  logic after_start;
  logic swap_window;
  logic lined;

  always @(posedge clk_i) begin
    first_cycle <= 1'b0;
    watch_bank_q <= watch_bank;
    watch_row_q <= watch_row;
    comp_q <= line_comp;
    start_q <= line_start;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_start <= 1'b0;
      swap_window <= 1'b0;
      lined <= 1'b0;
    end else begin
      after_start <= line_start;
      swap_window <= after_start;
      if (line_start) lined <= 1'b1;
    end
  end

  // the sequencer and the run unit, as fb_ctxcolor_fv_chk asserts them in simulation: the component
  // changes only with a line start, lines start at least three cycles apart, and the RUNindex is
  // written only after a line has started and never in the two cycles after a start
  always @(*) begin
    if (first_cycle) assume (!rst_ni);
    if (!first_cycle) assume (watch_bank == watch_bank_q && watch_row == watch_row_q);
    assume (watch_bank < BANKS && watch_row < ROWS);
    assume (rd_row < ROWS);
    assume (wr_row < ROWS && wr_bank < BANKS);
    assume (clear_bits >= 8 && clear_bits <= MAX_BITS);
    if (rst_ni) begin
      if (lined) assume (line_comp <= 2'd2);
      if (lined && !start_q) assume (line_comp == comp_q);
      if (after_start || swap_window) assume (!line_start && !run_index_wr_en);
      if (!lined) assume (!run_index_wr_en);
    end
  end

  // references: one RUNindex a component, and one context set that every component shares
  fb_ctxcolor_ref u_run_ref (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear),
      .comp_i(line_comp),
      .run_index_wr_en_i(run_index_wr_en),
      .run_index_i(run_index_wr)
  );

  fb_ctxmem_ref #(
      .MAX_BITS(MAX_BITS)
  ) u_ref (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear),
      .clear_bits_i(clear_bits),
      .clear_near_i(clear_near),
      .rd_en_i(rd_en),
      .rd_row_i(rd_row),
      .wr_en_i(wr_en),
      .wr_bank_i(wr_bank),
      .wr_row_i(wr_row),
      .wr_ctx_i(wr_ctx),
      .ri_wr_en_i(ri_wr_en),
      .ri_wr_type_i(ri_wr_type),
      .ri_wr_a_i(ri_wr_a),
      .ri_wr_n_i(ri_wr_n),
      .ri_wr_nn_i(ri_wr_nn),
      .run_index_wr_en_i(1'b0),
      .run_index_i(5'd0),
      .watch_bank_i(watch_bank),
      .watch_row_i(watch_row)
  );

  logic [CTX_W-1:0] seen;
  always @(*) begin
    seen = rd_ctx[0+:CTX_W];
    for (int bank = 1; bank < BANKS; bank++) begin
      if (watch_bank == bank) seen = rd_ctx[bank*CTX_W+:CTX_W];
    end
  end

  // from the third cycle of a line on, the store holds the line's component's own RUNindex, and the
  // shared contexts follow their writes whatever component wrote them
  always @(*) begin
    if (rst_ni) begin
      if (!after_start && !swap_window) assert (run_index == u_run_ref.current);
      if (u_ref.view_row == watch_row) assert (seen == u_ref.view_ctx);
      assert (ri_a == u_ref.ri_a && ri_n == u_ref.ri_n && ri_nn == u_ref.ri_nn);
    end
  end

  // reachability: a nonzero RUNindex swapped in over another, a clear while a waiting component
  // holds a nonzero RUNindex, three different RUNindex values at once, and a context written by
  // one component and read by another
  logic [4:0] saved[3];
  logic [1:0] owner;
  logic swap;
  logic [1:0] written_comp;

  assign saved[0] = u_ctx.g_run_saved.saved_q[0];
  assign saved[1] = u_ctx.g_run_saved.saved_q[1];
  assign saved[2] = u_ctx.g_run_saved.saved_q[2];
  assign owner = u_ctx.g_run_saved.owner_q;
  assign swap = u_ctx.g_run_saved.swap_q;

  always @(posedge clk_i) begin
    if (wr_en && !clear && wr_bank == watch_bank && wr_row == watch_row) written_comp <= line_comp;
  end

  always @(*) begin
    if (rst_ni) begin
      cover (swap && saved[owner] != 5'd0 && saved[owner] != u_ctx.u_ctxmem.run_index_q && !clear);
      cover (clear && lined && !swap_window && ((owner != 2'd0 && saved[0] != 5'd0) ||
             (owner != 2'd1 && saved[1] != 5'd0) || (owner != 2'd2 && saved[2] != 5'd0)));
      cover (!after_start && !swap_window && u_run_ref.run_index[0] != 5'd0 &&
             u_run_ref.run_index[1] != 5'd0 && u_run_ref.run_index[2] != 5'd0 &&
             u_run_ref.run_index[0] != u_run_ref.run_index[1] &&
             u_run_ref.run_index[0] != u_run_ref.run_index[2] &&
             u_run_ref.run_index[1] != u_run_ref.run_index[2]);
      cover (u_ref.view_row == watch_row && u_ref.valid && written_comp != line_comp && !wr_en);
    end
  end

  // inductive strengthening: the waiting RUNindex values and the one in the store against the
  // reference, and the store's registers behind the watched context, as in the store's own proof
  logic [CTX_W-1:0] stored[BANKS];
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_stored
    assign stored[bank] = u_ctx.u_ctxmem.g_bank[bank].u_ram.g_flops.u_flops.mem_q[watch_row];
  end

  always @(*) begin
    if (rst_ni) begin
      assert (owner <= 2'd2);
      assert (u_ctx.g_run_saved.started_q == after_start);
      if (swap) assert (swap_window);
      if (!lined) begin
        assert (owner == 2'd0 && !after_start && !swap_window);
        assert (u_run_ref.run_index[0] == 5'd0 && u_run_ref.run_index[1] == 5'd0 &&
                u_run_ref.run_index[2] == 5'd0);
      end
      if (lined && !after_start) assert (owner == line_comp);
      for (int comp = 0; comp < 3; comp++) begin
        if (owner != 2'(comp) || swap) assert (saved[comp] == u_run_ref.run_index[comp]);
      end
      if (!swap) begin
        assert (u_ctx.u_ctxmem.run_index_q == ((owner == 2'd1) ? u_run_ref.run_index[1] :
            ((owner == 2'd2) ? u_run_ref.run_index[2] : u_run_ref.run_index[0])));
      end
      assert (u_ctx.u_ctxmem.init_a_q == u_ref.init_a);
      assert (u_ctx.u_ctxmem.view_row_q == u_ref.view_row);
      assert (u_ctx.u_ctxmem.valid_q[watch_row*BANKS+watch_bank] == u_ref.valid);
      if (u_ref.valid) assert (stored[watch_bank] == u_ref.ctx);
      if (u_ref.view_row == watch_row && u_ctx.u_ctxmem.override_valid_q[watch_bank]) begin
        assert (u_ref.valid && u_ctx.u_ctxmem.override_q[watch_bank*CTX_W+:CTX_W] == u_ref.ctx);
      end
      if (u_ref.view_row == watch_row && !u_ctx.u_ctxmem.override_valid_q[watch_bank] && u_ref.valid) begin
        assert (u_ctx.u_ctxmem.ram_row[watch_bank*CTX_W+:CTX_W] == u_ref.ctx);
      end
    end
  end

endmodule
