module fb_ctxmem_fv #(
    parameter int MAX_BITS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [4:0] clear_bits_i,
    input logic [3:0] clear_near_i,
    input logic rd_en_i,
    input logic [5:0] rd_row_i,
    input logic wr_en_i,
    input logic [3:0] wr_bank_i,
    input logic [5:0] wr_row_i,
    input logic [43:0] wr_ctx_i,
    input logic ri_wr_en_i,
    input logic ri_wr_type_i,
    input logic [20:0] ri_wr_a_i,
    input logic [6:0] ri_wr_n_i,
    input logic [6:0] ri_wr_nn_i,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_i,
    input logic [3:0] watch_bank,
    input logic [5:0] watch_row
);

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int A_W = 21;
  localparam int N_W = 7;

  logic [BANKS*CTX_W-1:0] rd_ctx_o;
  logic [2*A_W-1:0] ri_a_o;
  logic [2*N_W-1:0] ri_n_o;
  logic [2*N_W-1:0] ri_nn_o;
  logic [4:0] run_index_o;

  fb_ctxmem #(
      .MAX_BITS(MAX_BITS)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .clear_bits_i(clear_bits_i),
      .clear_near_i(clear_near_i),
      .rd_en_i(rd_en_i),
      .rd_row_i(rd_row_i),
      .rd_ctx_o(rd_ctx_o),
      .wr_en_i(wr_en_i),
      .wr_bank_i(wr_bank_i),
      .wr_row_i(wr_row_i),
      .wr_ctx_i(wr_ctx_i),
      .ri_a_o(ri_a_o),
      .ri_n_o(ri_n_o),
      .ri_nn_o(ri_nn_o),
      .ri_wr_en_i(ri_wr_en_i),
      .ri_wr_type_i(ri_wr_type_i),
      .ri_wr_a_i(ri_wr_a_i),
      .ri_wr_n_i(ri_wr_n_i),
      .ri_wr_nn_i(ri_wr_nn_i),
      .run_index_o(run_index_o),
      .run_index_wr_en_i(run_index_wr_en_i),
      .run_index_i(run_index_i)
  );

  // one context, anywhere in the store, stands for all of them
  logic first_cycle = 1'b1;
  logic [3:0] watch_bank_q;
  logic [5:0] watch_row_q;
  always @(posedge clk_i) begin
    first_cycle  <= 1'b0;
    watch_bank_q <= watch_bank;
    watch_row_q  <= watch_row;
  end

  // legal use of the ports
  always @(*) begin
    if (first_cycle) assume (!rst_ni);
    if (!first_cycle) assume (watch_bank == watch_bank_q && watch_row == watch_row_q);
    assume (watch_bank < BANKS && watch_row < ROWS);
    assume (rd_row_i < ROWS);
    assume (wr_row_i < ROWS && wr_bank_i < BANKS);
    assume (clear_bits_i >= 8 && clear_bits_i <= MAX_BITS);
  end

  // reference: the store as a plain array, every write applied at once
  fb_ctxmem_ref #(
      .MAX_BITS(MAX_BITS)
  ) u_ref (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .clear_bits_i(clear_bits_i),
      .clear_near_i(clear_near_i),
      .rd_en_i(rd_en_i),
      .rd_row_i(rd_row_i),
      .wr_en_i(wr_en_i),
      .wr_bank_i(wr_bank_i),
      .wr_row_i(wr_row_i),
      .wr_ctx_i(wr_ctx_i),
      .ri_wr_en_i(ri_wr_en_i),
      .ri_wr_type_i(ri_wr_type_i),
      .ri_wr_a_i(ri_wr_a_i),
      .ri_wr_n_i(ri_wr_n_i),
      .ri_wr_nn_i(ri_wr_nn_i),
      .run_index_wr_en_i(run_index_wr_en_i),
      .run_index_i(run_index_i),
      .watch_bank_i(watch_bank),
      .watch_row_i(watch_row)
  );

  logic [CTX_W-1:0] seen;
  always @(*) begin
    seen = rd_ctx_o[0+:CTX_W];
    for (int bank = 1; bank < BANKS; bank++) begin
      if (watch_bank == bank) seen = rd_ctx_o[bank*CTX_W+:CTX_W];
    end
  end

  // the row in view shows the reference store, with this cycle's write
  always @(*) begin
    if (rst_ni) begin
      if (u_ref.view_row == watch_row) assert (seen == u_ref.view_ctx);
      assert (ri_a_o == u_ref.ri_a && ri_n_o == u_ref.ri_n && ri_nn_o == u_ref.ri_nn);
      assert (run_index_o == u_ref.run_index);
    end
  end

  // reachability: a write forwarded beside a read of its row, after a clear
  logic cleared;
  always @(posedge clk_i) begin
    if (!rst_ni) cleared <= 1'b0;
    else if (clear_i) cleared <= 1'b1;
  end

  always @(*) begin
    if (rst_ni) begin
      cover (cleared && u_ref.view_row == watch_row && u_dut.override_valid_q[watch_bank] && !wr_en_i &&
             seen != u_dut.ram_row[watch_bank*CTX_W+:CTX_W]);
    end
  end

  // inductive strengthening: the flops behind the view agree with the reference
  logic [CTX_W-1:0] stored[BANKS];
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_stored
    assign stored[bank] = u_dut.g_bank[bank].u_ram.g_flops.u_flops.mem_q[watch_row];
  end

  always @(*) begin
    if (rst_ni) begin
      assert (u_dut.init_a_q == u_ref.init_a);
      assert (u_dut.view_row_q == u_ref.view_row);
      assert (u_dut.valid_q[watch_row*BANKS+watch_bank] == u_ref.valid);
      if (u_ref.valid) assert (stored[watch_bank] == u_ref.ctx);
      if (u_ref.view_row == watch_row && u_dut.override_valid_q[watch_bank]) begin
        assert (u_ref.valid && u_dut.override_q[watch_bank*CTX_W+:CTX_W] == u_ref.ctx);
      end
      if (u_ref.view_row == watch_row && !u_dut.override_valid_q[watch_bank] && u_ref.valid) begin
        assert (u_dut.ram_row[watch_bank*CTX_W+:CTX_W] == u_ref.ctx);
      end
    end
  end

endmodule
