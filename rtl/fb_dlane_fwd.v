module fb_dlane_fwd #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    clear_i,
    bits_i,
    near_i,
    init_a_i,
    rd_en_i,
    rd_row_i,
    view_o,
    view_k_o,
    view_c_o,
    view_invert_o,
    d_row_i,
    upd_en_i,
    upd_bank_i,
    upd_ctx_i,
    upd_err_i,
    upd_scaled_i,
    upd_magnitude_i,
    upd_k_i,
    upd_below_i,
    upd_sum_i,
    forward_hit_o,
    forward_ctx_o,
    forward_slot_o,
    forward_invert_o,
    ri_a_o,
    ri_n_o,
    ri_nn_o,
    ri_wr_en_i,
    ri_wr_type_i,
    ri_wr_a_i,
    ri_wr_n_i,
    ri_wr_nn_i,
    run_index_o,
    run_j_o,
    run_j_after_o,
    run_index_wr_en_i,
    run_index_i
);

  `include "fb_defs.vh"

  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer BIAS_W = MAX_BITS + 4;
  localparam integer K_MAX = 16;

  input wire clk_i;
  input wire rst_ni;

  input wire clear_i;
  input wire [BITS_W-1:0] bits_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [CTX_A_W-1:0] init_a_i;

  input wire rd_en_i;
  input wire [CTX_ROW_W-1:0] rd_row_i;
  output wire [CTX_BANKS*CTX_W-1:0] view_o;
  output wire [CTX_BANKS*(K_MAX+1)-1:0] view_k_o;
  output wire [CTX_BANKS*CTX_C_W-1:0] view_c_o;
  output wire [CTX_BANKS-1:0] view_invert_o;
  input wire [CTX_ROW_W-1:0] d_row_i;

  input wire upd_en_i;
  input wire [CTX_BANK_W-1:0] upd_bank_i;
  input wire [CTX_W-1:0] upd_ctx_i;
  input wire [ERR_W-1:0] upd_err_i;
  input wire [SCALED_W-1:0] upd_scaled_i;
  input wire [ERR_W-1:0] upd_magnitude_i;
  input wire [GOLOMB_K_W-1:0] upd_k_i;
  input wire [5:0] upd_below_i;
  input wire [BIAS_W-1:0] upd_sum_i;

  output wire [CTX_BANKS-1:0] forward_hit_o;
  output wire [CTX_W-1:0] forward_ctx_o;
  output wire [K_MAX:0] forward_slot_o;
  output wire forward_invert_o;

  output wire [2*CTX_A_W-1:0] ri_a_o;
  output wire [2*CTX_N_W-1:0] ri_n_o;
  output wire [2*CTX_N_W-1:0] ri_nn_o;
  input wire ri_wr_en_i;
  input wire ri_wr_type_i;
  input wire [CTX_A_W-1:0] ri_wr_a_i;
  input wire [CTX_N_W-1:0] ri_wr_n_i;
  input wire [CTX_N_W-1:0] ri_wr_nn_i;

  output wire [RUN_INDEX_W-1:0] run_index_o;
  output wire [RUN_J_W-1:0] run_j_o;
  output wire [RUN_J_W-1:0] run_j_after_o;
  input wire run_index_wr_en_i;
  input wire [RUN_INDEX_W-1:0] run_index_i;

  // line constants, copied beside the store and its clear
  (* keep *) reg [BITS_W-1:0] bits_q;
  (* keep *) reg [NEAR_W-1:0] near_q;
  (* keep *) reg [CTX_A_W-1:0] init_a_q;
  (* keep *) reg near_zero_q;

  always @(posedge clk_i) begin
    bits_q <= bits_i;
    near_q <= near_i;
    init_a_q <= init_a_i;
    near_zero_q <= near_i == {NEAR_W{1'b0}};
  end

  // pending update of the last decoded pixel
  reg pend_valid_q;
  reg [CTX_BANK_W-1:0] pend_bank_q;
  reg [CTX_ROW_W-1:0] pend_row_q;
  reg [CTX_W-1:0] pend_ctx_q;
  reg [CTX_C_W-1:0] pend_c_down_q;
  reg [CTX_C_W-1:0] pend_c_up_q;
  wire signed [CTX_C_W-1:0] upd_c;
  reg [ERR_W-1:0] pend_err_q;
  reg [SCALED_W-1:0] pend_scaled_q;
  reg [ERR_W-1:0] pend_magnitude_q;
  reg [GOLOMB_K_W-1:0] pend_k_q;
  reg [K_MAX:0] pend_slot_q;
  reg [5:0] pend_below_q;
  reg [BIAS_W-1:0] pend_sum_q;
  reg written_valid_q;
  reg [CTX_BANK_W-1:0] written_bank_q;
  reg [CTX_ROW_W-1:0] written_row_q;
  reg [CTX_W-1:0] written_ctx_q;
  reg [GOLOMB_K_W-1:0] written_k_q;
  wire [5:0] pend_below;
  wire pend_down;
  wire pend_up;
  wire pend_invert;
  wire [CTX_A_W:0] forward_a_sum;
  wire [CTX_N_W-1:0] pend_n;
  wire pend_halve;
  wire [CTX_N_W-1:0] forward_n;
  wire signed [BIAS_W-1:0] forward_n_wide;
  wire signed [BIAS_W-1:0] forward_b_sum;
  wire signed [BIAS_W-1:0] forward_b_kept;
  wire signed [BIAS_W-1:0] forward_b;
  wire signed [CTX_C_W-1:0] pend_c;
  wire [GOLOMB_K_W-1:0] init_k;
  wire [CTX_W-1:0] pend_updated;
  wire [GOLOMB_K_W-1:0] forward_k;
  wire [CTX_C_W-1:0] forward_c;
  wire forward_invert;
  wire [CTX_W-1:0] forward_ctx;

  // k as one slot of K_MAX + 1, every k past K_MAX in the last
  function automatic [K_MAX:0] k_slot;
    input [GOLOMB_K_W-1:0] k;
    integer f;
    begin
      for (f = 0; f < K_MAX; f = f + 1) begin
        k_slot[f] = k == f[GOLOMB_K_W-1:0];
      end
      k_slot[K_MAX] = k >= K_MAX[GOLOMB_K_W-1:0];
    end
  endfunction

  // C one step down and one step up, saturated, ahead of the step flags
  assign upd_c = upd_ctx_i[CTX_C_LSB+:CTX_C_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= upd_en_i;
      written_valid_q <= pend_valid_q;
    end
  end

  always @(posedge clk_i) begin
    pend_bank_q <= upd_bank_i;
    pend_row_q <= d_row_i;
    pend_ctx_q <= upd_ctx_i;
    pend_c_down_q <= (upd_c != -128) ? upd_c - 1'b1 : upd_c;
    pend_c_up_q <= (upd_c != 127) ? upd_c + 1'b1 : upd_c;
    pend_err_q <= upd_err_i;
    pend_scaled_q <= upd_scaled_i;
    pend_magnitude_q <= upd_magnitude_i;
    pend_k_q <= upd_k_i;
    pend_slot_q <= k_slot(upd_k_i);
    pend_below_q <= upd_below_i;
    pend_sum_q <= upd_sum_i;
    written_bank_q <= pend_bank_q;
    written_row_q <= pend_row_q;
    written_ctx_q <= pend_updated;
    written_k_q <= forward_k;
  end

  genvar fb;

  // bias C and map inversion of the last pixel's update, from the flags S' <= bound that the loop
  // registered with it (S' the sum B + scaled error, halved with N): the step is down when
  // S' <= -N' and up when S' > 0; 2 B' <= -N' after the step when S' <= -2 N' or 2 S' <= -3 N'
  // stepping down, 2 S' <= N' stepping up, else 2 S' <= -N'
  assign pend_below = pend_below_q;
  assign pend_down = pend_below[0];
  assign pend_up = !pend_below[1];
  assign pend_invert = pend_down ? (pend_below[2] || pend_below[3]) :
      (pend_up ? pend_below[4] : pend_below[5]);
  assign pend_c = pend_ctx_q[CTX_C_LSB+:CTX_C_W];
  assign forward_c = pend_down ? pend_c_down_q : (pend_up ? pend_c_up_q : pend_c);

  assign forward_invert = near_zero_q && (forward_k == {GOLOMB_K_W{1'b0}}) && pend_invert;

  // the updated context for the next pixel, formed from the registered error and the step flags
  // above; the context update leaf forms the same value for the store a cycle later
  assign pend_n = pend_ctx_q[CTX_N_LSB+:CTX_N_W];
  assign pend_halve = pend_n == CTX_RESET[CTX_N_W-1:0];
  assign forward_n = (pend_halve ? (pend_n >> 1) : pend_n) + 1'b1;
  assign forward_n_wide = {{(BIAS_W - CTX_N_W) {1'b0}}, forward_n};
  assign forward_a_sum = {1'b0, pend_ctx_q[CTX_A_LSB+:CTX_A_W]} +
      {{(CTX_A_W + 1 - ERR_W) {1'b0}}, pend_magnitude_q};
  assign forward_b_sum = pend_sum_q;
  assign forward_b_kept = pend_halve ? (forward_b_sum >>> 1) : forward_b_sum;
  assign forward_b = pend_down ? (pend_below[2] ? (1 - forward_n_wide) : (forward_b_kept + forward_n_wide)) :
      pend_up ? ((forward_b_kept > forward_n_wide) ? {BIAS_W{1'b0}} : (forward_b_kept - forward_n_wide)) :
      forward_b_kept;
  assign forward_ctx[CTX_A_LSB+:CTX_A_W] = pend_halve ? forward_a_sum[CTX_A_W:1] : forward_a_sum[CTX_A_W-1:0];
  assign forward_ctx[CTX_B_LSB+:CTX_B_W] = forward_b[CTX_B_W-1:0];
  assign forward_ctx[CTX_C_LSB+:CTX_C_W] = forward_c;
  assign forward_ctx[CTX_N_LSB+:CTX_N_W] = forward_n;

  // the last pixel's update reaches the next pixel here, and the store a cycle later; the hit is
  // registered a cycle ahead, because the decode row only moves to the read row when a read is taken
  reg [CTX_BANKS-1:0] hit_q;
  wire row_held;

  assign row_held = !rd_en_i || (rd_row_i == d_row_i);

  generate
    for (fb = 0; fb < CTX_BANKS; fb = fb + 1) begin : g_forward
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hit_q[fb] <= 1'b0;
        end else begin
          hit_q[fb] <= upd_en_i && (upd_bank_i == fb) && row_held;
        end
      end
      assign forward_hit_o[fb] = hit_q[fb];
    end
  endgenerate

  // k of the update, found by the loop as it selected the context
  assign forward_k = pend_k_q;

  fb_ctxupd #(
      .MAX_BITS(MAX_BITS)
  ) u_ctxupd (
      .ctx_i(pend_ctx_q),
      .err_i(pend_err_q),
      .err_scaled_i(pend_scaled_q),
      .ctx_o(pend_updated)
  );

  // the inversion test of the written context, kept with its k
  wire signed [CTX_B_W+1:0] written_twice_b;
  wire signed [CTX_B_W+1:0] written_minus_n;
  wire written_invert;

  assign written_twice_b = {
    written_ctx_q[CTX_B_LSB+CTX_B_W-1], written_ctx_q[CTX_B_LSB+:CTX_B_W], 1'b0
  };
  assign written_minus_n = -$signed({3'b000, written_ctx_q[CTX_N_LSB+:CTX_N_W]});
  assign written_invert = written_twice_b <= written_minus_n;

  fb_ksel u_init_k (
      .a_i({1'b0, init_a_q}),
      .n_i({{(CTX_N_W - 1) {1'b0}}, 1'b1}),
      .k_o(init_k)
  );

  fb_dlane_kmem u_kmem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .init_k_i(init_k),
      .next_wr_en_i(pend_valid_q),
      .next_wr_bank_i(pend_bank_q),
      .next_wr_row_i(pend_row_q),
      .next_wr_k_i(forward_k),
      .rd_en_i(rd_en_i),
      .rd_row_i(rd_row_i),
      .rd_k_o(view_k_o),
      .rd_c_o(view_c_o),
      .rd_invert_o(view_invert_o),
      .wr_en_i(written_valid_q),
      .wr_bank_i(written_bank_q),
      .wr_row_i(written_row_q),
      .wr_k_i(written_k_q),
      .wr_c_i(written_ctx_q[CTX_C_LSB+:CTX_C_W]),
      .wr_invert_i(written_invert)
  );

  fb_ctxmem #(
      .MAX_BITS(MAX_BITS)
  ) u_ctxmem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .clear_bits_i(bits_q),
      .clear_near_i(near_q),
      .rd_en_i(rd_en_i),
      .rd_row_i(rd_row_i),
      .rd_ctx_o(view_o),
      .wr_en_i(written_valid_q),
      .wr_bank_i(written_bank_q),
      .wr_row_i(written_row_q),
      .wr_ctx_i(written_ctx_q),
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

  assign forward_ctx_o = forward_ctx;

  // J of the run index and of the index one step on, registered beside the index as it is written,
  // so the bit fetch takes the run steps from registers
  reg [RUN_J_W-1:0] run_j_q;
  reg [RUN_J_W-1:0] run_j_after_q;
  wire [RUN_INDEX_W-1:0] index_after;
  wire [RUN_J_W-1:0] j_written;
  wire [RUN_J_W-1:0] j_after_written;

  assign index_after = (run_index_i == 5'd31) ? run_index_i : run_index_i + 1'b1;

  fb_jtab u_jtab (
      .index_i(run_index_i),
      .j_o(j_written)
  );

  fb_jtab u_jtab_after (
      .index_i(index_after),
      .j_o(j_after_written)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_j_q <= {RUN_J_W{1'b0}};
      run_j_after_q <= {RUN_J_W{1'b0}};
    end else if (clear_i) begin
      run_j_q <= {RUN_J_W{1'b0}};
      run_j_after_q <= {RUN_J_W{1'b0}};
    end else if (run_index_wr_en_i) begin
      run_j_q <= j_written;
      run_j_after_q <= j_after_written;
    end
  end

  assign run_j_o = run_j_q;
  assign run_j_after_o = run_j_after_q;

  wire unused_b;
  assign unused_b = ^forward_b[BIAS_W-1:CTX_B_W];
  assign forward_slot_o = pend_slot_q;
  assign forward_invert_o = forward_invert;

endmodule
