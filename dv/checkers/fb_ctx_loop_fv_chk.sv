module fb_ctx_loop_fv_chk #(
    parameter int MAX_BITS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [4:0] clear_bits_i,
    input logic [3:0] clear_near_i,
    input logic [3:0] near_i,
    input logic advance_i,
    input logic loop_busy_i,
    input logic w_valid_i,
    input logic l_regular_i,
    input logic [7:0] c_now_i,
    input logic u_valid_i,
    input logic [3:0] u_bank_i,
    input logic [5:0] u_row_i,
    input logic [43:0] u_ctx_i,
    input logic [4:0] u_c_res_i,
    input logic [16:0] u_err_i,
    input logic [MAX_BITS+1:0] u_err_scaled_i
);

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int A_W = 21;
  localparam int C_LSB = 29;

  function automatic logic [A_W-1:0] init_a_of(input int bits, input int near);
    int maxval;
    int range;
    maxval = (1 << bits) - 1;
    range  = (maxval + 2 * near) / (2 * near + 1) + 1;
    return ((range + 32) >> 6) > 2 ? A_W'((range + 32) >> 6) : A_W'(2);
  endfunction

  // reference: every regular pixel updates its context in program order, at once
  logic [CTX_W-1:0] contexts[BANKS][ROWS];
  logic valid[BANKS][ROWS];
  logic [A_W-1:0] init_a;
  logic [CTX_W-1:0] reference;
  logic [CTX_W-1:0] reference_next;
  logic [7:0] c_used;
  int modulus;
  int c_value;
  logic [4:0] c_residue;

  always_comb begin
    if (u_bank_i < BANKS && u_row_i < ROWS && valid[u_bank_i][u_row_i]) begin
      reference = contexts[u_bank_i][u_row_i];
    end else begin
      reference = {7'd1, 8'd0, 8'd0, init_a};
    end
    modulus   = 2 * near_i + 1;
    c_value   = $signed(reference[C_LSB+:8]);
    c_residue = 5'(((c_value % modulus) + modulus) % modulus);
  end

  fb_ctxupd #(
      .MAX_BITS(MAX_BITS)
  ) u_reference_update (
      .ctx_i(reference),
      .err_i(u_err_i),
      .err_scaled_i(u_err_scaled_i),
      .ctx_o(reference_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (valid[bank, row]) valid[bank][row] <= 1'b0;
      init_a <= A_W'(2);
    end else if (clear_i) begin
      foreach (valid[bank, row]) valid[bank][row] <= 1'b0;
      init_a <= init_a_of(clear_bits_i, clear_near_i);
    end else if (advance_i && u_valid_i && u_bank_i < BANKS && u_row_i < ROWS) begin
      valid[u_bank_i][u_row_i] <= 1'b1;
      contexts[u_bank_i][u_row_i] <= reference_next;
    end
  end

  // the C that predicted the pixel
  always_ff @(posedge clk_i) begin
    if (advance_i && l_regular_i) c_used <= c_now_i;
  end

  // the write stage may still write in the clear cycle, where the store drops it, but not after
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !loop_busy_i && !(w_valid_i && !advance_i))
  else $error("ctx loop: contexts cleared with pixels in flight");

  a_context_sequential :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_valid_i |-> u_ctx_i == reference)
  else $error("ctx loop: context %0d/%0d differs from the sequential update", u_bank_i, u_row_i);

  a_prediction_c_sequential :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_valid_i |-> c_used == reference[C_LSB+:8])
  else
    $error(
        "ctx loop: prediction used C %0d, the sequential C is %0d",
        $signed(
            c_used
        ),
        $signed(
            reference[C_LSB+:8]
        )
    );

  a_c_residue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_valid_i |-> u_c_res_i == c_residue)
  else $error("ctx loop: residue of C is %0d, expected %0d", u_c_res_i, c_residue);

endmodule

bind fb_ctx fb_ctx_loop_fv_chk #(
    .MAX_BITS(MAX_BITS)
) u_ctx_loop_fv_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(ctx_clear),
    .clear_bits_i(clear_bits),
    .clear_near_i(clear_near),
    .near_i(line_near),
    .advance_i(advance),
    .loop_busy_i(loop_busy),
    .w_valid_i(u_loop.w_valid_q),
    .l_regular_i(u_loop.l_regular),
    .c_now_i(u_loop.c_now),
    .u_valid_i(u_loop.u_valid_q),
    .u_bank_i(u_loop.u_bank_q),
    .u_row_i(u_loop.u_row_q),
    .u_ctx_i(u_loop.u_ctx_q),
    .u_c_res_i(u_loop.u_c_res_q),
    .u_err_i(u_loop.u_err),
    .u_err_scaled_i(u_loop.u_fwd.err_reduced)
);
