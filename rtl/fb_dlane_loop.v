module fb_dlane_loop #(
    parameter integer MAX_BITS = 16
) (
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
    near_zero_i,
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
  input wire near_zero_i;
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
  output wire error_o;
  output reg [CTX_BANK_W-1:0] bank_o;
  output reg [CTX_W-1:0] ctx_o;
  output reg [ERR_W-1:0] err_o;
  output reg [SCALED_W-1:0] scaled_o;
  output reg [ERR_W-1:0] magnitude_o;
  output reg [GOLOMB_K_W-1:0] k_next_o;
  output wire [5:0] bias_below_o;
  output wire [BIAS_W-1:0] bias_sum_o;


  localparam integer VALUES = K_MAX + 2;
  localparam integer ESCAPE_INDEX = K_MAX + 1;
  localparam integer INDEX_W = 5;
  localparam integer HALF_W = ERR_W - 1;

  wire [K_MAX-1:0] qbpp_mask;
  wire [WIN_W-1:0] escape_window;
  wire [ERR_W-1:0] escape_value;
  wire [K_MAX-1:0] escape_raw;
  wire escape;
  wire [8:0] q3_sel;
  wire [PX_W-1:0] med;
  wire [CTX_BANKS*CTX_W-1:0] cand;
  integer j;

  // code fields shared by every candidate
  assign escape = zeros_i >= escape_zeros_i;
  assign qbpp_mask = ~({K_MAX{1'b1}} << qbpp_i);
  assign escape_window = window_i >> escape_shift_i;
  assign escape_raw = escape_window[K_MAX-1:0] & qbpp_mask;
  assign escape_value = {1'b0, escape_raw} + 1'b1;
  assign error_o = !run_o && (zeros_i > escape_zeros_i);

  // bits of the windows past the code
  wire unused_bits;
  assign unused_bits = ^escape_window[WIN_W-1:K_MAX];

  // every value the code can have, one per k and the escape
  wire [VALUES*ERR_W-1:0] value;
  wire [VALUES-1:0] value_odd;
  wire [SCALED_W-1:0] step;

  assign step = {{(SCALED_W - NEAR_W - 1) {1'b0}}, near_i, 1'b1};

  genvar g;
  generate
    for (g = 0; g < VALUES; g = g + 1) begin : g_value
      wire [ERR_W+K_MAX-1:0] regular;
      wire [ERR_W-1:0] code;

      if (g == 0) begin : g_k0
        assign regular = {{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i};
      end else if (g <= K_MAX) begin : g_k
        assign regular = ({{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i} << g) |
            {{(ERR_W + K_MAX - g) {1'b0}}, tail_i[K_MAX-1-:g]};
      end else begin : g_escape
        assign regular = {{K_MAX{1'b0}}, escape_value};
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
  wire [(K_MAX+1)*POS_SUM_W-1:0] pos_by_k;

  assign pos_base  = {1'b0, pos_i} + {1'b0, zeros_i} + 1'b1;
  assign pos_limit = {1'b0, pos_i} + {1'b0, limit_i};

  generate
    for (g = 0; g <= K_MAX; g = g + 1) begin : g_pos
      assign pos_by_k[g*POS_SUM_W+:POS_SUM_W] = pos_base + g[POS_SUM_W-1:0];
    end
  endgenerate

  // per bank: k picks the value; unmapped, the error is -(half + 1) or half
  wire [CTX_BANKS*POS_SUM_W-1:0] bank_pos;
  wire [CTX_BANKS*ERR_W-1:0] bank_err;
  wire [CTX_BANKS*HALF_W-1:0] bank_half;
  wire [CTX_BANKS-1:0] bank_negative;
  wire [CTX_BANKS*SCALED_W-1:0] bank_scaled;
  wire [CTX_BANKS*ERR_W-1:0] bank_abs;
  wire [CTX_BANKS*CTX_C_W-1:0] bank_c;

  generate
    for (g = 0; g < CTX_BANKS; g = g + 1) begin : g_bank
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

      // the context updated by the previous pixel replaces the stored one
      assign ctx = forward_hit_i[g] ? forward_ctx_i : view_i[g*CTX_W+:CTX_W];
      assign cand[g*CTX_W+:CTX_W] = ctx;
      assign k = forward_hit_i[g] ? forward_k_i : view_k_i[g*GOLOMB_K_W+:GOLOMB_K_W];

      assign k_used = (k > K_MAX[GOLOMB_K_W-1:0]) ? K_MAX[GOLOMB_K_W-1:0] : k;
      assign index = escape ? ESCAPE_INDEX[INDEX_W-1:0] : k_used;
      assign code = value[index*ERR_W+:ERR_W];
      assign bank_pos[g*POS_SUM_W+:POS_SUM_W] = escape ? pos_limit :
          pos_by_k[k_used*POS_SUM_W+:POS_SUM_W];

      // map inversion of the regular mode, as the error mapping defines it
      assign k_zero = view_k_i[g*GOLOMB_K_W+:GOLOMB_K_W] == {GOLOMB_K_W{1'b0}};
      assign invert = forward_hit_i[g] ? forward_invert_i : (near_zero_i && k_zero && view_invert_i[g]);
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
      assign flip = {SCALED_W{negative}};
      assign bank_scaled[g*SCALED_W+:SCALED_W] = (half_wide ^ flip) +
          ((near_i[0] ? (half_wide << 1) : {SCALED_W{1'b0}}) ^ flip) +
          ((near_i[1] ? (half_wide << 2) : {SCALED_W{1'b0}}) ^ flip) +
          ((near_i[2] ? (half_wide << 3) : {SCALED_W{1'b0}}) ^ flip) +
          ((near_i[3] ? (half_wide << 4) : {SCALED_W{1'b0}}) ^ flip) +
          ((negative ? step : {SCALED_W{1'b0}}) ^ flip) +
          {{(SCALED_W - 3) {1'b0}}, negative, negative, 1'b0};

      assign bank_negative[g] = negative;
      assign bank_half[g*HALF_W+:HALF_W] = half;
      assign bank_err[g*ERR_W+:ERR_W] = negative ? ~{1'b0, half} : {1'b0, half};
      assign bank_abs[g*ERR_W+:ERR_W] = {1'b0, half} + {{(ERR_W - 1) {1'b0}}, negative};
      assign bank_c[g*CTX_C_W+:CTX_C_W] = forward_hit_i[g] ? forward_c_i : view_c_i[g*CTX_C_W+:CTX_C_W];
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

  assign run_o = (row_i == {CTX_ROW_W{1'b0}}) && q3_sel[4];

  fb_med #(
      .MAX_BITS(MAX_BITS)
  ) u_med (
      .ra_i(ra_i),
      .rb_i(rb_i),
      .rc_i(rc_i),
      .px_o(med)
  );

  // per q3 value: bank, sign, prediction, reconstruction and next bit position, selected late
  wire [9*PX_W-1:0] q3_rx;
  wire [9*CTX_BANK_W-1:0] q3_bank;
  wire [9*POS_SUM_W-1:0] q3_pos;

  generate
    for (g = 0; g < 9; g = g + 1) begin : g_cand
      localparam integer Q3 = g - 4;
      localparam integer Q3_ABS = (Q3 < 0) ? -Q3 : Q3;
      localparam integer BANK_ZERO_ROW = 4 + Q3_ABS;
      localparam integer BANK_NEGATIVE = 4 - Q3;
      localparam integer BANK_POSITIVE = 4 + Q3;
      wire row_zero;
      wire negative;
      wire [CTX_BANK_W-1:0] bank;
      wire signed [CTX_C_W-1:0] c;
      wire signed [PX_W+1:0] px_raw;
      wire [PX_W-1:0] px;

      assign row_zero = row_i == {CTX_ROW_W{1'b0}};
      assign negative = row_zero ? (Q3 < 0) : negative_i;
      assign bank = row_zero ? BANK_ZERO_ROW[CTX_BANK_W-1:0] :
          (negative_i ? BANK_NEGATIVE[CTX_BANK_W-1:0] : BANK_POSITIVE[CTX_BANK_W-1:0]);
      assign c = bank_c[bank*CTX_C_W+:CTX_C_W];
      assign px_raw = negative ? ($signed(
          {2'b00, med}
      ) - {{(PX_W + 2 - CTX_C_W) {c[CTX_C_W-1]}}, c}) : ($signed(
          {2'b00, med}
      ) + {{(PX_W + 2 - CTX_C_W) {c[CTX_C_W-1]}}, c});
      assign px = (px_raw < 0) ? {PX_W{1'b0}} : (px_raw > $signed(
          {2'b00, maxval_i}
      )) ? maxval_i : px_raw[PX_W-1:0];

      fb_dlane_rec #(
          .MAX_BITS(MAX_BITS)
      ) u_rec (
          .px_i(px),
          .half_i(bank_half[bank*HALF_W+:HALF_W]),
          .negative_i(bank_negative[bank]),
          .subtract_i(negative ^ bank_negative[bank]),
          .near_i(near_i),
          .maxval_i(maxval_i),
          .range_scaled_i(range_scaled_i),
          .rx_o(q3_rx[g*PX_W+:PX_W])
      );

      assign q3_bank[g*CTX_BANK_W+:CTX_BANK_W] = bank;
      assign q3_pos[g*POS_SUM_W+:POS_SUM_W] = bank_pos[bank*POS_SUM_W+:POS_SUM_W];
    end
  endgenerate

  always @(*) begin
    rx_o = {PX_W{1'b0}};
    bank_o = {CTX_BANK_W{1'b0}};
    next_pos_o = {POS_SUM_W{1'b0}};
    for (j = 0; j < 9; j = j + 1) begin
      if (q3_sel[j]) begin
        rx_o = rx_o | q3_rx[j*PX_W+:PX_W];
        bank_o = bank_o | q3_bank[j*CTX_BANK_W+:CTX_BANK_W];
        next_pos_o = next_pos_o | q3_pos[j*POS_SUM_W+:POS_SUM_W];
      end
    end
    ctx_o = cand[bank_o*CTX_W+:CTX_W];
    err_o = bank_err[bank_o*ERR_W+:ERR_W];
    scaled_o = bank_scaled[bank_o*SCALED_W+:SCALED_W];
    magnitude_o = bank_abs[bank_o*ERR_W+:ERR_W];
  end

  // k of the selected context after its update, the smallest with |Errval| <= (N' << k) - A, or
  // (N' << (k + 1)) + 1 - A when N is halved; past K_MAX every k codes alike
  wire [CTX_A_W-1:0] sel_a;
  wire [CTX_N_W-1:0] sel_n;
  wire halve;
  wire [CTX_N_W-1:0] n_next;
  wire [K_MAX-1:0] k_fits;

  assign sel_a  = ctx_o[CTX_A_LSB+:CTX_A_W];
  assign sel_n  = ctx_o[CTX_N_LSB+:CTX_N_W];
  assign halve  = sel_n == CTX_RESET[CTX_N_W-1:0];
  assign n_next = (halve ? (sel_n >> 1) : sel_n) + 1'b1;

  generate
    for (g = 0; g < K_MAX; g = g + 1) begin : g_k_bound
      wire [BOUND_W-1:0] reach;
      wire [BOUND_W-1:0] bound;
      assign reach = halve ? (({{(BOUND_W - CTX_N_W) {1'b0}}, n_next} << (g + 1)) + 1'b1) :
          ({{(BOUND_W - CTX_N_W) {1'b0}}, n_next} << g);
      assign bound = reach - {{(BOUND_W - CTX_A_W) {1'b0}}, sel_a};
      assign k_fits[g] = $signed(bound) >= $signed({{(BOUND_W - ERR_W) {1'b0}}, magnitude_o});
    end
  endgenerate

  always @(*) begin
    k_next_o = K_MAX[GOLOMB_K_W-1:0];
    for (j = K_MAX - 1; j >= 0; j = j - 1) begin
      if (k_fits[j]) begin
        k_next_o = j[GOLOMB_K_W-1:0];
      end
    end
  end

  // bias step of the selected context as flags S' <= bound, S' the sum B + scaled error halved with
  // N, each a compare of the scaled error against the bound less B; the sum and the flags are
  // registered so the next pixel's forwarding starts from them
  wire signed [BIAS_W-1:0] n_wide;
  wire signed [BIAS_W-1:0] b_wide;
  wire signed [BIAS_W-1:0] scaled_wide;
  wire signed [BIAS_W-1:0] bias_bound  [0:5];

  assign n_wide = {{(BIAS_W - CTX_N_W) {1'b0}}, n_next};
  assign b_wide = {{(BIAS_W - CTX_B_W) {ctx_o[CTX_B_LSB+CTX_B_W-1]}}, ctx_o[CTX_B_LSB+:CTX_B_W]};
  assign scaled_wide = {{(BIAS_W - SCALED_W) {scaled_o[SCALED_W-1]}}, scaled_o};
  assign bias_sum_o = b_wide + scaled_wide;
  assign bias_bound[0] = -n_wide;
  assign bias_bound[1] = {BIAS_W{1'b0}};
  assign bias_bound[2] = -(n_wide <<< 1);
  assign bias_bound[3] = (-(n_wide + (n_wide <<< 1))) >>> 1;
  assign bias_bound[4] = n_wide >>> 1;
  assign bias_bound[5] = (-n_wide) >>> 1;

  generate
    for (g = 0; g < 6; g = g + 1) begin : g_bias
      wire signed [BIAS_W-1:0] limit;
      assign limit = (halve ? ((bias_bound[g] <<< 1) + 1) : bias_bound[g]) - b_wide;
      assign bias_below_o[g] = scaled_wide <= limit;
    end
  endgenerate

endmodule
