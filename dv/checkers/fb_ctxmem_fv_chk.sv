module fb_ctxmem_fv_chk #(
    parameter int MAX_BITS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [4:0] clear_bits_i,
    input logic [3:0] clear_near_i,
    input logic rd_en_i,
    input logic [5:0] rd_row_i,
    input logic [9*44-1:0] rd_ctx_o,
    input logic wr_en_i,
    input logic [3:0] wr_bank_i,
    input logic [5:0] wr_row_i,
    input logic [43:0] wr_ctx_i,
    input logic [41:0] ri_a_o,
    input logic [13:0] ri_n_o,
    input logic [13:0] ri_nn_o,
    input logic ri_wr_en_i,
    input logic ri_wr_type_i,
    input logic [20:0] ri_wr_a_i,
    input logic [6:0] ri_wr_n_i,
    input logic [6:0] ri_wr_nn_i,
    input logic [4:0] run_index_o,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_i
);

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int A_W = 21;
  localparam int N_W = 7;

  // initial A from the specification: max(2, (RANGE + 32) >> 6)
  function automatic logic [A_W-1:0] init_a_of(input int bits, input int near);
    int maxval;
    int range;
    maxval = (1 << bits) - 1;
    range  = (maxval + 2 * near) / (2 * near + 1) + 1;
    return ((range + 32) >> 6) > 2 ? A_W'((range + 32) >> 6) : A_W'(2);
  endfunction

  // reference: the store as a plain array, every write applied at once
  logic [CTX_W-1:0] stored[BANKS][ROWS];
  logic valid[BANKS][ROWS];
  logic [A_W-1:0] init_a;
  logic [5:0] view_row;
  logic [A_W-1:0] ri_a[2];
  logic [N_W-1:0] ri_n[2];
  logic [N_W-1:0] ri_nn[2];
  logic [4:0] run_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (valid[bank, row]) valid[bank][row] <= 1'b0;
      init_a   <= A_W'(2);
      view_row <= '0;
      for (int t = 0; t < 2; t++) begin
        ri_a[t]  <= A_W'(2);
        ri_n[t]  <= N_W'(1);
        ri_nn[t] <= '0;
      end
      run_index <= '0;
    end else begin
      if (rd_en_i) view_row <= rd_row_i;
      if (clear_i) begin
        foreach (valid[bank, row]) valid[bank][row] <= 1'b0;
        init_a <= init_a_of(clear_bits_i, clear_near_i);
        for (int t = 0; t < 2; t++) begin
          ri_a[t]  <= init_a_of(clear_bits_i, clear_near_i);
          ri_n[t]  <= N_W'(1);
          ri_nn[t] <= '0;
        end
        run_index <= '0;
      end else begin
        if (wr_en_i && wr_bank_i < BANKS && wr_row_i < ROWS) begin
          valid[wr_bank_i][wr_row_i]  <= 1'b1;
          stored[wr_bank_i][wr_row_i] <= wr_ctx_i;
        end
        if (ri_wr_en_i) begin
          ri_a[ri_wr_type_i]  <= ri_wr_a_i;
          ri_n[ri_wr_type_i]  <= ri_wr_n_i;
          ri_nn[ri_wr_type_i] <= ri_wr_nn_i;
        end
        if (run_index_wr_en_i) run_index <= run_index_i;
      end
    end
  end

  // the row in view as the reference holds it, with this cycle's write
  logic [BANKS*CTX_W-1:0] expected_view;
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (wr_en_i && !clear_i && wr_bank_i == bank && wr_row_i == view_row) begin
        expected_view[bank*CTX_W+:CTX_W] = wr_ctx_i;
      end else if (view_row < ROWS && valid[bank][view_row]) begin
        expected_view[bank*CTX_W+:CTX_W] = stored[bank][view_row];
      end else begin
        expected_view[bank*CTX_W+:CTX_W] = {N_W'(1), 8'd0, 8'd0, init_a};
      end
    end
  end

  a_view_sequential :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ctx_o == expected_view)
  else $error("ctxmem: row %0d in view differs from the sequential store", view_row);

  a_interruption_sequential :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ri_a_o == {ri_a[1], ri_a[0]} && ri_n_o == {ri_n[1], ri_n[0]} && ri_nn_o == {ri_nn[1], ri_nn[0]})
  else $error("ctxmem: run interruption contexts differ from the sequential store");

  a_run_index_sequential :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_index_o == run_index)
  else $error("ctxmem: run index differs from the sequential store");

endmodule

bind fb_ctxmem fb_ctxmem_fv_chk #(
    .MAX_BITS(MAX_BITS)
) u_ctxmem_fv_chk (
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
