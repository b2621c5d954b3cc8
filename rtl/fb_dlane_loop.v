module fb_dlane_loop #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    ra_i,
    rb_i,
    rc_i,
    threshold_i,
    row_i,
    negative_i,
    view_i,
    view_k_i,
    view_c_i,
    view_invert_i,
    forward_hit_i,
    forward_ctx_i,
    forward_k_i,
    forward_c_i,
    forward_invert_i,
    window_i,
    zeros_i,
    tail_i,
    pos_i,
    near_i,
    maxval_i,
    range_scaled_i,
    qbpp_i,
    limit_i,
    escape_zeros_i,
    escape_shift_i,
    run_o,
    rx_o,
    next_pos_o,
    next_base_o,
    next_step_o,
    error_o,
    bank_o,
    ctx_o,
    err_o,
    scaled_o,
    magnitude_o,
    k_next_o,
    bias_below_o,
    bias_sum_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2;
  localparam integer WIN_W = 64;
  localparam integer ZEROS_W = 7;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer K_MAX = 16;
  localparam integer BOUND_W = CTX_A_W + CTX_N_W + 3;
  localparam integer POS_W = 7;
  localparam integer POS_SUM_W = POS_W + 1;
  localparam integer BIAS_W = MAX_BITS + 4;
  localparam integer INDEX_W = 5;

  input wire clk_i;
  input wire [PX_W-1:0] ra_i;
  input wire [PX_W-1:0] rb_i;
  input wire [PX_W-1:0] rc_i;
  input wire [8*CMP_W-1:0] threshold_i;
  input wire [CTX_ROW_W-1:0] row_i;
  input wire negative_i;
  input wire [CTX_BANKS*CTX_W-1:0] view_i;
  input wire [CTX_BANKS*GOLOMB_K_W-1:0] view_k_i;
  input wire [CTX_BANKS*CTX_C_W-1:0] view_c_i;
  input wire [CTX_BANKS-1:0] view_invert_i;
  input wire [CTX_BANKS-1:0] forward_hit_i;
  input wire [CTX_W-1:0] forward_ctx_i;
  input wire [GOLOMB_K_W-1:0] forward_k_i;
  input wire [CTX_C_W-1:0] forward_c_i;
  input wire forward_invert_i;
  input wire [WIN_W-1:0] window_i;
  input wire [ZEROS_W-1:0] zeros_i;
  input wire [K_MAX-1:0] tail_i;
  input wire [POS_W-1:0] pos_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [GOLOMB_K_W-1:0] qbpp_i;
  input wire [ZEROS_W-1:0] limit_i;
  input wire [ZEROS_W-1:0] escape_zeros_i;
  input wire [ZEROS_W-1:0] escape_shift_i;

  output wire run_o;
  output reg [PX_W-1:0] rx_o;
  output reg [POS_SUM_W-1:0] next_pos_o;
  output wire [POS_SUM_W-1:0] next_base_o;
  output reg [INDEX_W-1:0] next_step_o;
  output wire error_o;
  output reg [CTX_BANK_W-1:0] bank_o;
  output reg [CTX_W-1:0] ctx_o;
  output reg [ERR_W-1:0] err_o;
  output reg [SCALED_W-1:0] scaled_o;
  output reg [ERR_W-1:0] magnitude_o;
  output reg [GOLOMB_K_W-1:0] k_next_o;
  output reg [5:0] bias_below_o;
  output reg [BIAS_W-1:0] bias_sum_o;

  localparam integer ESCAPE_INDEX = K_MAX + 1;
  localparam integer SLOTS = 1 << INDEX_W;
  localparam integer HALF_W = ERR_W - 1;

  // line constants, copied beside the code fields
  (* keep *) reg [GOLOMB_K_W-1:0] qbpp_q;
  (* keep *) reg [ZEROS_W-1:0] limit_q;
  (* keep *) reg [ZEROS_W-1:0] escape_zeros_q;
  (* keep *) reg [ZEROS_W-1:0] escape_shift_q;
  (* keep *) reg near_zero_q;

  always @(posedge clk_i) begin
    qbpp_q <= qbpp_i;
    limit_q <= limit_i;
    escape_zeros_q <= escape_zeros_i;
    escape_shift_q <= escape_shift_i;
    near_zero_q <= near_i == {NEAR_W{1'b0}};
  end

  wire [K_MAX-1:0] qbpp_mask;
  wire [WIN_W-1:0] escape_window;
  wire [ERR_W-1:0] escape_value;
  wire [K_MAX-1:0] escape_raw;
  wire escape;
  wire [8:0] q3_sel;
  wire row_zero;
  wire [PX_W-1:0] med;
  integer j;

  // code fields shared by every candidate
  assign escape = zeros_i >= escape_zeros_q;
  assign qbpp_mask = ~({K_MAX{1'b1}} << qbpp_q);
  assign escape_window = window_i >> escape_shift_q;
  assign escape_raw = escape_window[K_MAX-1:0] & qbpp_mask;
  assign escape_value = {1'b0, escape_raw} + 1'b1;
  assign error_o = !run_o && (zeros_i > escape_zeros_q);
  assign row_zero = row_i == {CTX_ROW_W{1'b0}};

  // bits of the windows past the code
  wire unused_bits;
  assign unused_bits = ^escape_window[WIN_W-1:K_MAX];

  // every value the code can have, one per k and the escape, in as many slots as the index reaches
  wire [SLOTS*ERR_W-1:0] value;
  wire [SLOTS-1:0] value_odd;

  genvar g;
  genvar h;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_value
      wire [ERR_W+K_MAX-1:0] regular;
      wire [ERR_W-1:0] code;

      if (g == 0) begin : g_k0
        assign regular = {{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i};
      end else if (g <= K_MAX) begin : g_k
        assign regular = ({{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i} << g) |
            {{(ERR_W + K_MAX - g) {1'b0}}, tail_i[K_MAX-1-:g]};
      end else if (g == ESCAPE_INDEX) begin : g_escape
        assign regular = {{K_MAX{1'b0}}, escape_value};
      end else begin : g_spare
        assign regular = {(ERR_W + K_MAX) {1'b0}};
      end
      assign code = regular[ERR_W-1:0];
      wire unused_regular;
      assign unused_regular = ^regular[ERR_W+K_MAX-1:ERR_W];
      assign value[g*ERR_W+:ERR_W] = code;
      assign value_odd[g] = code[0];
    end
  endgenerate

  // next bit position for every k and for the escape, ahead of the late select
  wire [POS_SUM_W-1:0] pos_base;
  wire [POS_SUM_W-1:0] pos_limit;
  wire [SLOTS*POS_SUM_W-1:0] pos_by_k;

  assign pos_base = {1'b0, pos_i} + {1'b0, zeros_i} + 1'b1;
  assign pos_limit = {1'b0, pos_i} + {1'b0, limit_q};

  // the same position as a part known early and the late step of k, for the bit fetch
  assign next_base_o = escape ? pos_limit : pos_base;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_pos
      if (g <= K_MAX) begin : g_k
        assign pos_by_k[g*POS_SUM_W+:POS_SUM_W] = pos_base + g[POS_SUM_W-1:0];
      end else begin : g_spare
        assign pos_by_k[g*POS_SUM_W+:POS_SUM_W] = {POS_SUM_W{1'b0}};
      end
    end
  endgenerate

  // per bank: k picks the value; unmapped, the error is -(half + 1) or half; the context update that
  // follows (k, bias flags and sum) is formed here for every bank, so Ra only picks among them
  wire [CTX_BANKS*CTX_W-1:0] bank_ctx;
  wire [CTX_BANKS*POS_SUM_W-1:0] bank_pos;
  wire [CTX_BANKS*INDEX_W-1:0] bank_step;
  wire [CTX_BANKS*ERR_W-1:0] bank_err;
  wire [CTX_BANKS*HALF_W-1:0] bank_half;
  wire [CTX_BANKS-1:0] bank_negative;
  wire [CTX_BANKS*SCALED_W-1:0] bank_scaled;
  wire [CTX_BANKS*ERR_W-1:0] bank_abs;
  wire [CTX_BANKS*CTX_C_W-1:0] bank_c;
  wire [CTX_BANKS*GOLOMB_K_W-1:0] bank_k_next;
  wire [CTX_BANKS*6-1:0] bank_below;
  wire [CTX_BANKS*BIAS_W-1:0] bank_sum;

  // first k whose bound holds, K_MAX if none
  function automatic [GOLOMB_K_W-1:0] first_fit;
    input [K_MAX-1:0] fits;
    integer f;
    begin
      first_fit = K_MAX[GOLOMB_K_W-1:0];
      for (f = K_MAX - 1; f >= 0; f = f - 1) begin
        if (fits[f]) begin
          first_fit = f[GOLOMB_K_W-1:0];
        end
      end
    end
  endfunction

  generate
    for (g = 0; g < CTX_BANKS; g = g + 1) begin : g_bank
      (* keep *) reg [NEAR_W-1:0] near_q;
      wire [CTX_W-1:0] ctx;
      wire [GOLOMB_K_W-1:0] k;
      wire [GOLOMB_K_W-1:0] k_used;
      wire [INDEX_W-1:0] index;
      wire [ERR_W-1:0] code;
      wire k_zero;
      wire invert;
      wire negative;
      wire [HALF_W-1:0] half;
      wire [SCALED_W-1:0] half_wide;
      wire [SCALED_W-1:0] flip;
      wire [SCALED_W-1:0] step;
      wire [SCALED_W-1:0] scaled;
      wire [ERR_W-1:0] magnitude;

      always @(posedge clk_i) begin
        near_q <= near_i;
      end

      // the context updated by the previous pixel replaces the stored one
      assign ctx = forward_hit_i[g] ? forward_ctx_i : view_i[g*CTX_W+:CTX_W];
      assign bank_ctx[g*CTX_W+:CTX_W] = ctx;
      assign k = forward_hit_i[g] ? forward_k_i : view_k_i[g*GOLOMB_K_W+:GOLOMB_K_W];

      assign k_used = (k > K_MAX[GOLOMB_K_W-1:0]) ? K_MAX[GOLOMB_K_W-1:0] : k;
      assign index = escape ? ESCAPE_INDEX[INDEX_W-1:0] : k_used;
      assign code = value[index*ERR_W+:ERR_W];
      assign bank_pos[g*POS_SUM_W+:POS_SUM_W] = escape ? pos_limit :
          pos_by_k[k_used*POS_SUM_W+:POS_SUM_W];
      assign bank_step[g*INDEX_W+:INDEX_W] = escape ? {INDEX_W{1'b0}} : k_used;

      // map inversion of the regular mode, as the error mapping defines it
      assign k_zero = view_k_i[g*GOLOMB_K_W+:GOLOMB_K_W] == {GOLOMB_K_W{1'b0}};
      assign invert = forward_hit_i[g] ? forward_invert_i : (near_zero_q && k_zero && view_invert_i[g]);
      assign negative = value_odd[index] ^ invert;
      assign half = code[ERR_W-1:1];
      wire unused_code;
      assign unused_code = code[0];

      if (SCALED_W > HALF_W) begin : g_half_wide
        assign half_wide = {{(SCALED_W - HALF_W) {1'b0}}, half};
      end else begin : g_half_narrow
        assign half_wide = half[SCALED_W-1:0];
      end

      // the error times 2 NEAR + 1, negated as rows inverted plus six
      assign step = {{(SCALED_W - NEAR_W - 1) {1'b0}}, near_q, 1'b1};
      assign flip = {SCALED_W{negative}};
      assign scaled = (half_wide ^ flip) +
          ((near_q[0] ? (half_wide << 1) : {SCALED_W{1'b0}}) ^ flip) +
          ((near_q[1] ? (half_wide << 2) : {SCALED_W{1'b0}}) ^ flip) +
          ((near_q[2] ? (half_wide << 3) : {SCALED_W{1'b0}}) ^ flip) +
          ((near_q[3] ? (half_wide << 4) : {SCALED_W{1'b0}}) ^ flip) +
          ((negative ? step : {SCALED_W{1'b0}}) ^ flip) +
          {{(SCALED_W - 3) {1'b0}}, negative, negative, 1'b0};
      assign magnitude = {1'b0, half} + {{(ERR_W - 1) {1'b0}}, negative};

      assign bank_negative[g] = negative;
      assign bank_half[g*HALF_W+:HALF_W] = half;
      assign bank_err[g*ERR_W+:ERR_W] = negative ? ~{1'b0, half} : {1'b0, half};
      assign bank_abs[g*ERR_W+:ERR_W] = magnitude;
      assign bank_scaled[g*SCALED_W+:SCALED_W] = scaled;
      assign bank_c[g*CTX_C_W+:CTX_C_W] = forward_hit_i[g] ? forward_c_i : view_c_i[g*CTX_C_W+:CTX_C_W];

      // k of the context after its update, the smallest with |Errval| <= (N' << k) - A, or
      // (N' << (k + 1)) + 1 - A when N is halved; past K_MAX every k codes alike. |Errval| is half,
      // or half + 1 when negative, so the sign enters the test as a borrow
      wire [CTX_A_W-1:0] a;
      wire [CTX_N_W-1:0] n;
      wire halve;
      wire [CTX_N_W-1:0] n_next;
      wire [K_MAX-1:0] k_fits;

      assign a = ctx[CTX_A_LSB+:CTX_A_W];
      assign n = ctx[CTX_N_LSB+:CTX_N_W];
      assign halve = n == CTX_RESET[CTX_N_W-1:0];
      assign n_next = (halve ? (n >> 1) : n) + 1'b1;

      for (h = 0; h < K_MAX; h = h + 1) begin : g_k_bound
        wire [BOUND_W-1:0] reach;
        wire [BOUND_W-1:0] bound;
        assign reach = halve ? (({{(BOUND_W - CTX_N_W) {1'b0}}, n_next} << (h + 1)) + 1'b1) :
            ({{(BOUND_W - CTX_N_W) {1'b0}}, n_next} << h);
        assign bound = reach - {{(BOUND_W - CTX_A_W) {1'b0}}, a};
        wire [BOUND_W:0] room;
        assign room = {bound[BOUND_W-1], bound} - {{(BOUND_W + 1 - HALF_W) {1'b0}}, half} -
            {{BOUND_W{1'b0}}, negative};
        assign k_fits[h] = !room[BOUND_W];
      end

      assign bank_k_next[g*GOLOMB_K_W+:GOLOMB_K_W] = first_fit(k_fits);

      // bias step as flags S' <= bound, S' the sum B + scaled error halved with N, each a compare
      // of the scaled error against the bound less B; the sum and the flags are registered so the
      // next pixel's forwarding starts from them
      wire signed [BIAS_W-1:0] n_wide;
      wire signed [BIAS_W-1:0] b_wide;
      wire signed [BIAS_W-1:0] scaled_wide;
      wire signed [BIAS_W-1:0] bias_bound  [0:5];

      assign n_wide = {{(BIAS_W - CTX_N_W) {1'b0}}, n_next};
      assign b_wide = {{(BIAS_W - CTX_B_W) {ctx[CTX_B_LSB+CTX_B_W-1]}}, ctx[CTX_B_LSB+:CTX_B_W]};
      assign scaled_wide = {{(BIAS_W - SCALED_W) {scaled[SCALED_W-1]}}, scaled};
      assign bank_sum[g*BIAS_W+:BIAS_W] = b_wide + scaled_wide;
      assign bias_bound[0] = -n_wide;
      assign bias_bound[1] = {BIAS_W{1'b0}};
      assign bias_bound[2] = -(n_wide <<< 1);
      assign bias_bound[3] = (-(n_wide + (n_wide <<< 1))) >>> 1;
      assign bias_bound[4] = n_wide >>> 1;
      assign bias_bound[5] = (-n_wide) >>> 1;

      for (h = 0; h < 6; h = h + 1) begin : g_bias
        wire signed [BIAS_W-1:0] limit;
        assign limit = (halve ? ((bias_bound[h] <<< 1) + 1) : bias_bound[h]) - b_wide;
        assign bank_below[g*6+h] = scaled_wide <= limit;
      end
    end
  endgenerate

  // q3 from Ra against bounds precomputed from Rc, as the first bound reached, kept one-hot because
  // it selects every late result
  wire [7:0] reached;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_q3
      assign reached[g] = $signed(
          {{(CMP_W - PX_W) {1'b0}}, ra_i}
      ) >= $signed(
          threshold_i[g*CMP_W+:CMP_W]
      );
      if (g == 0) begin : g_first
        assign q3_sel[g] = reached[g];
      end else begin : g_next
        assign q3_sel[g] = reached[g] && !(|reached[g-1:0]);
      end
    end
  endgenerate
  assign q3_sel[8] = !(|reached);

  assign run_o = row_zero && q3_sel[4];

  fb_med #(
      .MAX_BITS(MAX_BITS)
  ) u_med (
      .ra_i(ra_i),
      .rb_i(rb_i),
      .rc_i(rc_i),
      .px_o(med)
  );

  // per q3 value: its bank, one-hot, and its reconstruction, both picked late
  wire [9*PX_W-1:0] q3_rx;
  wire [9*CTX_BANKS-1:0] q3_bank;
  wire [9*POS_SUM_W-1:0] q3_pos;
  wire [9*INDEX_W-1:0] q3_step;

  generate
    for (g = 0; g < 9; g = g + 1) begin : g_cand
      localparam integer Q3 = g - 4;
      localparam integer Q3_ABS = (Q3 < 0) ? -Q3 : Q3;
      localparam integer BANK_ZERO_ROW = 4 + Q3_ABS;
      localparam integer BANK_NEGATIVE = 4 - Q3;
      localparam integer BANK_POSITIVE = 4 + Q3;
      localparam [CTX_BANKS-1:0] HOT_ZERO_ROW = 1 << BANK_ZERO_ROW;
      localparam [CTX_BANKS-1:0] HOT_NEGATIVE = 1 << BANK_NEGATIVE;
      localparam [CTX_BANKS-1:0] HOT_POSITIVE = 1 << BANK_POSITIVE;
      wire negative;
      wire [CTX_C_W-1:0] c;
      wire [HALF_W-1:0] half;
      wire error_negative;

      assign negative = row_zero ? (Q3 < 0) : negative_i;
      assign q3_bank[g*CTX_BANKS+:CTX_BANKS] = row_zero ? HOT_ZERO_ROW :
          (negative_i ? HOT_NEGATIVE : HOT_POSITIVE);
      assign c = row_zero ? bank_c[BANK_ZERO_ROW*CTX_C_W+:CTX_C_W] :
          (negative_i ? bank_c[BANK_NEGATIVE*CTX_C_W+:CTX_C_W] :
           bank_c[BANK_POSITIVE*CTX_C_W+:CTX_C_W]);
      assign half = row_zero ? bank_half[BANK_ZERO_ROW*HALF_W+:HALF_W] :
          (negative_i ? bank_half[BANK_NEGATIVE*HALF_W+:HALF_W] :
           bank_half[BANK_POSITIVE*HALF_W+:HALF_W]);
      assign error_negative = row_zero ? bank_negative[BANK_ZERO_ROW] :
          (negative_i ? bank_negative[BANK_NEGATIVE] : bank_negative[BANK_POSITIVE]);
      assign q3_pos[g*POS_SUM_W+:POS_SUM_W] = row_zero ? bank_pos[BANK_ZERO_ROW*POS_SUM_W+:POS_SUM_W] :
          (negative_i ? bank_pos[BANK_NEGATIVE*POS_SUM_W+:POS_SUM_W] :
           bank_pos[BANK_POSITIVE*POS_SUM_W+:POS_SUM_W]);
      assign q3_step[g*INDEX_W+:INDEX_W] = row_zero ? bank_step[BANK_ZERO_ROW*INDEX_W+:INDEX_W] :
          (negative_i ? bank_step[BANK_NEGATIVE*INDEX_W+:INDEX_W] :
           bank_step[BANK_POSITIVE*INDEX_W+:INDEX_W]);

      fb_dlane_rec #(
          .MAX_BITS(MAX_BITS)
      ) u_rec (
          .clk_i(clk_i),
          .med_i(med),
          .c_i(c),
          .sign_i(negative),
          .half_i(half),
          .negative_i(error_negative),
          .near_i(near_i),
          .maxval_i(maxval_i),
          .range_scaled_i(range_scaled_i),
          .rx_o(q3_rx[g*PX_W+:PX_W])
      );
    end
  endgenerate

  // late picks: the reconstruction and bit position by q3, the rest by the bank that q3 names
  reg [CTX_BANKS-1:0] bank_pick;

  always @(*) begin
    rx_o = {PX_W{1'b0}};
    next_pos_o = {POS_SUM_W{1'b0}};
    next_step_o = {INDEX_W{1'b0}};
    bank_pick = {CTX_BANKS{1'b0}};
    for (j = 0; j < 9; j = j + 1) begin
      if (q3_sel[j]) begin
        rx_o = rx_o | q3_rx[j*PX_W+:PX_W];
        next_pos_o = next_pos_o | q3_pos[j*POS_SUM_W+:POS_SUM_W];
        next_step_o = next_step_o | q3_step[j*INDEX_W+:INDEX_W];
        bank_pick = bank_pick | q3_bank[j*CTX_BANKS+:CTX_BANKS];
      end
    end
  end

  always @(*) begin
    bank_o = {CTX_BANK_W{1'b0}};
    ctx_o = {CTX_W{1'b0}};
    err_o = {ERR_W{1'b0}};
    scaled_o = {SCALED_W{1'b0}};
    magnitude_o = {ERR_W{1'b0}};
    k_next_o = {GOLOMB_K_W{1'b0}};
    bias_below_o = 6'd0;
    bias_sum_o = {BIAS_W{1'b0}};
    for (j = 0; j < CTX_BANKS; j = j + 1) begin
      if (bank_pick[j]) begin
        bank_o = bank_o | j[CTX_BANK_W-1:0];
        ctx_o = ctx_o | bank_ctx[j*CTX_W+:CTX_W];
        err_o = err_o | bank_err[j*ERR_W+:ERR_W];
        scaled_o = scaled_o | bank_scaled[j*SCALED_W+:SCALED_W];
        magnitude_o = magnitude_o | bank_abs[j*ERR_W+:ERR_W];
        k_next_o = k_next_o | bank_k_next[j*GOLOMB_K_W+:GOLOMB_K_W];
        bias_below_o = bias_below_o | bank_below[j*6+:6];
        bias_sum_o = bias_sum_o | bank_sum[j*BIAS_W+:BIAS_W];
      end
    end
  end

endmodule
