module fb_ctxmem_ref #(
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
    input logic [3:0] watch_bank_i,
    input logic [5:0] watch_row_i
);

  localparam int CTX_W = 44;
  localparam int A_W = 21;
  localparam int N_W = 7;

  // initial A from the specification: max(2, (RANGE + 32) >> 6), tabled over B and NEAR
  function automatic logic [A_W-1:0] init_a_of(input int bits, input int near);
    int maxval;
    int range;
    maxval = (1 << bits) - 1;
    range  = (maxval + 2 * near) / (2 * near + 1) + 1;
    return ((range + 32) >> 6) > 2 ? A_W'((range + 32) >> 6) : A_W'(2);
  endfunction

  logic [A_W-1:0] init_a_table[32][16];
  logic [A_W-1:0] init_a_now;

  always_comb begin
    for (int bits = 0; bits < 32; bits++) begin
      for (int near = 0; near < 16; near++) begin
        init_a_table[bits][near] = (bits >= 8 && bits <= MAX_BITS) ? init_a_of(bits, near) :
            A_W'(0);
      end
    end
  end

  assign init_a_now = init_a_table[clear_bits_i][clear_near_i];

  logic valid;
  logic [CTX_W-1:0] ctx;
  logic [A_W-1:0] init_a;
  logic [5:0] view_row;
  logic [A_W-1:0] ri_a_q[2];
  logic [N_W-1:0] ri_n_q[2];
  logic [N_W-1:0] ri_nn_q[2];
  logic [4:0] run_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid <= 1'b0;
      ctx <= '0;
      init_a <= A_W'(2);
      view_row <= '0;
      for (int t = 0; t < 2; t++) begin
        ri_a_q[t]  <= A_W'(2);
        ri_n_q[t]  <= N_W'(1);
        ri_nn_q[t] <= '0;
      end
      run_index <= '0;
    end else begin
      if (rd_en_i) view_row <= rd_row_i;
      if (clear_i) begin
        valid  <= 1'b0;
        init_a <= init_a_now;
        for (int t = 0; t < 2; t++) begin
          ri_a_q[t]  <= init_a_now;
          ri_n_q[t]  <= N_W'(1);
          ri_nn_q[t] <= '0;
        end
        run_index <= '0;
      end else begin
        if (wr_en_i && wr_bank_i == watch_bank_i && wr_row_i == watch_row_i) begin
          valid <= 1'b1;
          ctx   <= wr_ctx_i;
        end
        if (ri_wr_en_i) begin
          ri_a_q[ri_wr_type_i]  <= ri_wr_a_i;
          ri_n_q[ri_wr_type_i]  <= ri_wr_n_i;
          ri_nn_q[ri_wr_type_i] <= ri_wr_nn_i;
        end
        if (run_index_wr_en_i) run_index <= run_index_i;
      end
    end
  end

  // field order N, C, B, A from the top
  logic [CTX_W-1:0] initial_ctx;
  logic [CTX_W-1:0] view_ctx;
  logic [2*A_W-1:0] ri_a;
  logic [2*N_W-1:0] ri_n;
  logic [2*N_W-1:0] ri_nn;
  assign initial_ctx = {N_W'(1), 8'd0, 8'd0, init_a};
  assign view_ctx = (wr_en_i && !clear_i && wr_bank_i == watch_bank_i && wr_row_i == view_row) ?
      wr_ctx_i : (valid ? ctx : initial_ctx);
  assign ri_a = {ri_a_q[1], ri_a_q[0]};
  assign ri_n = {ri_n_q[1], ri_n_q[0]};
  assign ri_nn = {ri_nn_q[1], ri_nn_q[0]};

endmodule
