module fb_dlane_loop #(
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    ra_i,
    rst_ni,
    flush_i,
    pipe_i,
    room_i,
    decode_i,
    fetch_ready_i,
    n_rb_i,
    n_rc_i,
    n_gp_i,
    n_g_i,
    n_threshold_i,
    n_q1_i,
    n_q2_i,
    view_i,
    view_k_i,
    view_c_i,
    view_invert_i,
    forward_hit_i,
    forward_ctx_i,
    forward_slot_i,
    forward_c_i,
    forward_invert_i,
    window_i,
    zeros_i,
    escape_i,
    escape_base_i,
    tail_i,
    pos_i,
    field_i,
    near_i,
    maxval_i,
    range_scaled_i,
    qbpp_i,
    limit_i,
    escape_zeros_i,
    escape_shift_i,
    n_fire_o,
    d_fire_o,
    done_o,
    r_move_o,
    r_row_o,
    d_row_o,
    d_rb_o,
    d_rb_eff_o,
    d_rb_own_o,
    d_step_o,
    d_gp_o,
    d_g_o,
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
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2 + XF;
  // neighbours are differences with component 0 under the transform, one bit wider and signed
  localparam integer NB_W = PX_W + XF;
  // neighbours moved by component 0 at x - 1, in the frame of Ra
  localparam integer EFF_W = PX_W + 1 + XF;
  // sums of the prediction, before its clamp
  localparam integer WIDE_W = PX_W + 2 + 2 * XF;
  localparam integer WIN_W = 64;
  localparam integer ZEROS_W = 7;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer K_MAX = 16;
  localparam integer BOUND_W = CTX_A_W + CTX_N_W + 3;
  localparam integer POS_W = 7;
  localparam integer POS_SUM_W = POS_W + 1;
  localparam integer BIAS_W = MAX_BITS + 4;
  localparam integer STEPS = K_MAX + 1;

  input wire clk_i;
  input wire [PX_W-1:0] ra_i;
  input wire rst_ni;

  // pipeline control
  input wire flush_i;
  input wire pipe_i;
  input wire room_i;
  input wire decode_i;
  input wire fetch_ready_i;

  // neighbourhood of the next pixel
  input wire [NB_W-1:0] n_rb_i;
  input wire [NB_W-1:0] n_rc_i;
  input wire [PX_W-1:0] n_gp_i;
  input wire [PX_W-1:0] n_g_i;
  input wire [8*CMP_W-1:0] n_threshold_i;
  input wire [3:0] n_q1_i;
  input wire [3:0] n_q2_i;
  input wire [CTX_BANKS*CTX_W-1:0] view_i;
  input wire [CTX_BANKS*(K_MAX+1)-1:0] view_k_i;
  input wire [CTX_BANKS*CTX_C_W-1:0] view_c_i;
  input wire [CTX_BANKS-1:0] view_invert_i;
  input wire [CTX_BANKS-1:0] forward_hit_i;
  input wire [CTX_W-1:0] forward_ctx_i;
  input wire [K_MAX:0] forward_slot_i;
  input wire [CTX_C_W-1:0] forward_c_i;
  input wire forward_invert_i;
  input wire [WIN_W-1:0] window_i;
  input wire [ZEROS_W-1:0] zeros_i;
  input wire escape_i;
  input wire escape_base_i;
  input wire [K_MAX-1:0] tail_i;
  input wire [POS_W-1:0] pos_i;
  input wire [POS_SUM_W-1:0] field_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [GOLOMB_K_W-1:0] qbpp_i;
  input wire [ZEROS_W-1:0] limit_i;
  input wire [ZEROS_W-1:0] escape_zeros_i;
  input wire [ZEROS_W-1:0] escape_shift_i;

  output wire n_fire_o;
  output wire d_fire_o;
  output wire done_o;
  output wire r_move_o;
  output wire [CTX_ROW_W-1:0] r_row_o;
  output wire [CTX_ROW_W-1:0] d_row_o;
  output wire [NB_W-1:0] d_rb_o;
  output wire [EFF_W-1:0] d_rb_eff_o;
  output wire [WIDE_W-1:0] d_rb_own_o;
  output wire [WIDE_W-1:0] d_step_o;
  output wire [PX_W-1:0] d_gp_o;
  output wire [PX_W-1:0] d_g_o;
  output wire run_o;
  output reg [PX_W-1:0] rx_o;
  output reg [POS_SUM_W-1:0] next_pos_o;
  output wire [POS_SUM_W-1:0] next_base_o;
  output reg [STEPS-1:0] next_step_o;
  output wire error_o;
  output reg [CTX_BANK_W-1:0] bank_o;
  output reg [CTX_W-1:0] ctx_o;
  output reg [ERR_W-1:0] err_o;
  output reg [SCALED_W-1:0] scaled_o;
  output reg [ERR_W-1:0] magnitude_o;
  output reg [GOLOMB_K_W-1:0] k_next_o;
  output reg [5:0] bias_below_o;
  output reg [BIAS_W-1:0] bias_sum_o;

  localparam integer SLOTS = K_MAX + 2;
  localparam integer ESCAPE_SLOT = K_MAX + 1;
  localparam integer HALF_W = ERR_W - 1;
  localparam integer SUM_W = SCALED_W + 2;

  // row read stage and decode stage
  reg r_valid_q;
  reg [NB_W-1:0] r_rb_q;
  reg [NB_W-1:0] r_rc_q;
  reg [PX_W-1:0] r_gp_q;
  reg [PX_W-1:0] r_g_q;
  reg [8*CMP_W-1:0] r_threshold_q;
  reg [3:0] r_q1_q;
  reg [3:0] r_q2_q;
  wire [CTX_ROW_W-1:0] r_row;
  wire r_negative;
  reg d_valid_q;
  reg [NB_W-1:0] d_rb_q;
  reg [EFF_W-1:0] d_rb_eff_q;
  reg [EFF_W-1:0] d_rc_q;
  reg d_grad_negative_q;
  reg [PX_W-1:0] d_gp_q;
  reg [PX_W-1:0] d_g_q;
  reg [WIDE_W-1:0] d_rb_own_q;
  reg [WIDE_W-1:0] d_plane_q;
  reg [WIDE_W-1:0] d_step_q;
  reg [WIDE_W-1:0] d_rb_over_q;
  reg [WIDE_W-1:0] d_grad_over_q;
  reg [WIDE_W-1:0] d_step_over_q;
  wire [PX_W-1:0] maxval_q;
  wire [WIDE_W-1:0] r_grad_wide;
  wire [WIDE_W-1:0] not_maxval;
  reg [8*CMP_W-1:0] d_threshold_q;
  reg [CTX_ROW_W-1:0] d_row_q;
  reg d_negative_q;
  reg escape_ready_q;
  wire d_fire;
  wire r_move;
  wire n_fire;

  // row of the read stage from its quantized gradients
  fb_dlane_row u_row (
      .q1_i(r_q1_q),
      .q2_i(r_q2_q),
      .row_o(r_row),
      .negative_o(r_negative)
  );

  assign d_fire = decode_i && d_valid_q && fetch_ready_i && (!escape_i || escape_ready_q);
  assign r_move = r_valid_q && (!d_valid_q || d_fire);
  assign n_fire = pipe_i && room_i && (!r_valid_q || r_move);
  assign n_fire_o = n_fire;
  assign d_fire_o = d_fire;
  assign done_o = d_fire && !run_o;
  assign r_move_o = r_move;
  assign r_row_o = r_row;
  assign d_row_o = d_row_q;
  assign d_rb_o = d_rb_q;
  assign d_rb_eff_o = d_rb_eff_q;
  assign d_rb_own_o = d_rb_own_q;
  assign d_step_o = d_step_q;
  assign d_gp_o = d_gp_q;
  assign d_g_o = d_g_q;

  // an escape is decoded a cycle after its window is in place, once its field is registered
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escape_ready_q <= 1'b0;
    end else begin
      escape_ready_q <= decode_i && d_valid_q && fetch_ready_i && escape_i && !d_fire;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else if (flush_i || (d_fire && run_o)) begin
      r_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      if (n_fire) begin
        r_valid_q <= 1'b1;
      end else if (r_move) begin
        r_valid_q <= 1'b0;
      end
      if (r_move) begin
        d_valid_q <= 1'b1;
      end else if (d_fire) begin
        d_valid_q <= 1'b0;
      end
    end
  end

  fb_maxval_copy #(
      .MAX_BITS(PX_W)
  ) u_maxval (
      .clk_i(clk_i),
      .maxval_i(maxval_i),
      .maxval_o(maxval_q)
  );

  // every sum that Ra meets in the loop is formed here: under the transform Ra' = Ra - g(x - 1), so
  // the neighbours are moved by g(x - 1) and the prediction by g(x) - g(x - 1), and Ra enters only
  // where it did in grayscale; Rb and the plane term also come with MAXVAL + 1 subtracted, for the
  // upper bound of the prediction
  wire [WIDE_W-1:0] r_rb_wide;
  wire [WIDE_W-1:0] r_rc_wide;
  wire [WIDE_W-1:0] r_gp_wide;
  wire [WIDE_W-1:0] r_g_wide;
  wire [WIDE_W-1:0] r_rb_own;
  wire [WIDE_W-1:0] r_plane;
  wire [WIDE_W-1:0] r_step;
  wire [EFF_W-1:0] r_rb_eff;
  wire [EFF_W-1:0] r_rc_eff;
  reg [8*CMP_W-1:0] r_threshold_eff;
  integer b;

  assign not_maxval = ~{{(WIDE_W - PX_W) {1'b0}}, maxval_q};
  assign r_rb_wide = {{(WIDE_W - NB_W) {r_rb_q[NB_W-1] & (XF != 0)}}, r_rb_q};
  assign r_rc_wide = {{(WIDE_W - NB_W) {r_rc_q[NB_W-1] & (XF != 0)}}, r_rc_q};
  assign r_gp_wide = {{(WIDE_W - PX_W) {1'b0}}, r_gp_q};
  assign r_g_wide = {{(WIDE_W - PX_W) {1'b0}}, r_g_q};
  assign r_grad_wide = r_rb_wide - r_rc_wide;
  assign r_step = r_g_wide - r_gp_wide;
  assign r_plane = r_grad_wide + r_step;
  assign r_rb_own = r_rb_wide + r_g_wide;
  assign r_rb_eff = r_rb_wide[EFF_W-1:0] + r_gp_wide[EFF_W-1:0];
  assign r_rc_eff = r_rc_wide[EFF_W-1:0] + r_gp_wide[EFF_W-1:0];

  // q3 bounds come offset by 2^B from the quantizer, which takes Rc' + 2^B as an unsigned value
  always @(*) begin
    for (b = 0; b < 8; b = b + 1) begin
      if (XF != 0) begin
        r_threshold_eff[b*CMP_W+:CMP_W] = r_threshold_q[b*CMP_W+:CMP_W] +
            {{(CMP_W - PX_W) {1'b1}}, r_gp_q};
      end else begin
        r_threshold_eff[b*CMP_W+:CMP_W] = r_threshold_q[b*CMP_W+:CMP_W];
      end
    end
  end

  always @(posedge clk_i) begin
    if (n_fire) begin
      r_rb_q <= n_rb_i;
      r_rc_q <= n_rc_i;
      r_gp_q <= n_gp_i;
      r_g_q <= n_g_i;
      r_threshold_q <= n_threshold_i;
      r_q1_q <= n_q1_i;
      r_q2_q <= n_q2_i;
    end
    if (r_move) begin
      d_rb_q <= r_rb_q;
      d_rb_eff_q <= r_rb_eff;
      d_gp_q <= r_gp_q;
      d_g_q <= r_g_q;
      d_rc_q <= r_rc_eff;
      d_grad_negative_q <= r_grad_wide[WIDE_W-1];
      d_rb_own_q <= r_rb_own;
      d_plane_q <= r_plane;
      d_step_q <= r_step;
      d_rb_over_q <= r_rb_own + not_maxval;
      d_grad_over_q <= r_plane + not_maxval;
      d_step_over_q <= r_step + not_maxval;
      d_threshold_q <= r_threshold_eff;
      d_row_q <= r_row;
      d_negative_q <= r_negative;
    end
  end

  // line constants, copied beside the positions
  (* keep *) reg [ZEROS_W-1:0] limit_q;
  (* keep *) reg near_zero_q;

  always @(posedge clk_i) begin
    limit_q <= limit_i;
    near_zero_q <= near_i == {NEAR_W{1'b0}};
  end

  wire too_long;
  wire [8:0] q3_sel;
  wire row_zero;
  integer j;

  // code values of every k and the escape, with their products, from the registered window
  wire [SLOTS*HALF_W-1:0] slot_half;
  wire [SLOTS-1:0] slot_odd;
  wire [SLOTS*ERR_W-1:0] slot_magnitude;
  wire [SLOTS*SCALED_W-1:0] slot_product;
  wire [SLOTS*SCALED_W-1:0] slot_product_minus;
  wire [SLOTS*SUM_W-1:0] slot_sum;
  wire [SLOTS*SUM_W-1:0] slot_carry;

  fb_dlane_code #(
      .MAX_BITS(MAX_BITS)
  ) u_code (
      .clk_i(clk_i),
      .window_i(window_i),
      .zeros_i(zeros_i),
      .tail_i(tail_i),
      .near_i(near_i),
      .qbpp_i(qbpp_i),
      .escape_zeros_i(escape_zeros_i),
      .escape_shift_i(escape_shift_i),
      .too_long_o(too_long),
      .half_o(slot_half),
      .odd_o(slot_odd),
      .magnitude_o(slot_magnitude),
      .product_o(slot_product),
      .product_minus_o(slot_product_minus),
      .product_sum_o(slot_sum),
      .product_carry_o(slot_carry)
  );

  assign error_o = !run_o && too_long;
  assign row_zero = d_row_q == {CTX_ROW_W{1'b0}};

  // next bit position for every k and for the escape, ahead of the late select
  wire [POS_SUM_W-1:0] pos_base;
  wire [POS_SUM_W-1:0] pos_limit;
  wire [SLOTS*POS_SUM_W-1:0] pos_by_slot;

  assign pos_base = field_i;
  assign pos_limit = {1'b0, pos_i} + {1'b0, limit_q};

  // the same position as a part known early and the late step of k, for the bit fetch
  assign next_base_o = escape_base_i ? pos_limit : pos_base;

  genvar g;
  genvar h;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_pos
      if (g <= K_MAX) begin : g_k
        assign pos_by_slot[g*POS_SUM_W+:POS_SUM_W] = pos_base + g[POS_SUM_W-1:0];
      end else begin : g_escape
        assign pos_by_slot[g*POS_SUM_W+:POS_SUM_W] = pos_limit;
      end
    end
  endgenerate

  // per bank: k picks the slot, one-hot, and the slot's values; unmapped, the error is -(half + 1)
  // or half; the context update that follows (k, bias flags and sum) is formed here for every
  // bank, so Ra only picks among them
  wire [CTX_BANKS*CTX_W-1:0] bank_ctx;
  wire [CTX_BANKS*POS_SUM_W-1:0] bank_pos;
  wire [CTX_BANKS*STEPS-1:0] bank_step;
  wire [CTX_BANKS*ERR_W-1:0] bank_err;
  wire [CTX_BANKS-1:0] bank_negative;
  wire [CTX_BANKS*SCALED_W-1:0] bank_scaled;
  wire [CTX_BANKS*2*SUM_W-1:0] bank_product;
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

  // the rows of the reconstruction take the escape's value into every slot of k, so the registered
  // escape test stays out of the banks' late select
  wire [K_MAX:0] rec_odd;
  wire [(K_MAX+1)*SUM_W-1:0] rec_sum;
  wire [(K_MAX+1)*SUM_W-1:0] rec_carry;

  generate
    for (g = 0; g <= K_MAX; g = g + 1) begin : g_rec_slot
      assign rec_odd[g] = escape_i ? slot_odd[ESCAPE_SLOT] : slot_odd[g];
      assign rec_sum[g*SUM_W+:SUM_W] = escape_i ? slot_sum[ESCAPE_SLOT*SUM_W+:SUM_W] : slot_sum[g*SUM_W+:SUM_W];
      assign rec_carry[g*SUM_W+:SUM_W] = escape_i ? slot_carry[ESCAPE_SLOT*SUM_W+:SUM_W] :
          slot_carry[g*SUM_W+:SUM_W];
    end
  endgenerate

  generate
    for (g = 0; g < CTX_BANKS; g = g + 1) begin : g_bank
      wire [CTX_W-1:0] ctx;
      wire [K_MAX:0] k_hot;
      wire [SLOTS-1:0] hot;
      wire k_zero;
      wire invert;
      wire negative;
      reg [HALF_W-1:0] half;
      reg odd;
      reg [ERR_W-1:0] half_plus;
      reg [SCALED_W-1:0] product;
      reg [SCALED_W-1:0] product_minus;
      reg [SUM_W-1:0] product_sum;
      reg [SUM_W-1:0] product_carry;
      reg [POS_SUM_W-1:0] pos;
      integer s;

      // the context updated by the previous pixel replaces the stored one
      assign ctx = forward_hit_i[g] ? forward_ctx_i : view_i[g*CTX_W+:CTX_W];
      assign bank_ctx[g*CTX_W+:CTX_W] = ctx;
      assign k_hot = forward_hit_i[g] ? forward_slot_i : view_k_i[g*(K_MAX+1)+:K_MAX+1];
      assign hot = escape_i ? (1 << ESCAPE_SLOT) : {1'b0, k_hot};

      always @(*) begin
        half = {HALF_W{1'b0}};
        odd = 1'b0;
        half_plus = {ERR_W{1'b0}};
        product = {SCALED_W{1'b0}};
        product_minus = {SCALED_W{1'b0}};
        product_sum = {SUM_W{1'b0}};
        product_carry = {SUM_W{1'b0}};
        pos = {POS_SUM_W{1'b0}};
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (hot[s]) begin
            half = half | slot_half[s*HALF_W+:HALF_W];
            half_plus = half_plus | slot_magnitude[s*ERR_W+:ERR_W];
            product = product | slot_product[s*SCALED_W+:SCALED_W];
            product_minus = product_minus | slot_product_minus[s*SCALED_W+:SCALED_W];
            pos = pos | pos_by_slot[s*POS_SUM_W+:POS_SUM_W];
          end
        end
        for (s = 0; s <= K_MAX; s = s + 1) begin
          if (k_hot[s]) begin
            odd = odd | rec_odd[s];
            product_sum = product_sum | rec_sum[s*SUM_W+:SUM_W];
            product_carry = product_carry | rec_carry[s*SUM_W+:SUM_W];
          end
        end
      end

      assign bank_pos[g*POS_SUM_W+:POS_SUM_W] = pos;
      assign bank_step[g*STEPS+:STEPS] = escape_i ? {{(STEPS - 1) {1'b0}}, 1'b1} : k_hot;

      // map inversion of the regular mode, as the error mapping defines it
      assign k_zero = view_k_i[g*(K_MAX+1)];
      assign invert = forward_hit_i[g] ? forward_invert_i : (near_zero_q && k_zero && view_invert_i[g]);
      assign negative = odd ^ invert;

      assign bank_negative[g] = negative;
      assign bank_err[g*ERR_W+:ERR_W] = negative ? ~{1'b0, half} : {1'b0, half};
      assign bank_abs[g*ERR_W+:ERR_W] = negative ? half_plus : {1'b0, half};
      assign bank_scaled[g*SCALED_W+:SCALED_W] = negative ? product_minus : product;
      assign bank_product[g*2*SUM_W+:2*SUM_W] = {product_carry, product_sum};
      assign bank_c[g*CTX_C_W+:CTX_C_W] = forward_hit_i[g] ? forward_c_i : view_c_i[g*CTX_C_W+:CTX_C_W];

      // k of the context after its update, the smallest with |Errval| <= (N' << k) - A, or
      // (N' << (k + 1)) + 1 - A when N is halved; past K_MAX every k codes alike. |Errval| is half,
      // or half + 1 when negative, so the sign enters the test as a borrow
      wire [CTX_A_W-1:0] a;
      wire [CTX_N_W-1:0] n;
      wire halve;
      wire [CTX_N_W-1:0] n_next;
      wire [K_MAX-1:0] k_fits;
      wire [SCALED_W-1:0] scaled;

      assign a = ctx[CTX_A_LSB+:CTX_A_W];
      assign n = ctx[CTX_N_LSB+:CTX_N_W];
      assign halve = n == CTX_RESET[CTX_N_W-1:0];
      assign n_next = (halve ? (n >> 1) : n) + 1'b1;
      assign scaled = bank_scaled[g*SCALED_W+:SCALED_W];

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
          d_threshold_q[g*CMP_W+:CMP_W]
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

  // case of the median from three compares against Ra; Rb - Rc comes registered
  wire b_at_least_c;
  wire a_at_most_c;
  wire a_at_least_c;
  wire a_at_least_b;
  wire use_plane;
  wire use_ra;

  wire [EFF_W-1:0] ra_eff;

  assign ra_eff = {{(EFF_W - PX_W) {1'b0}}, ra_i};
  assign b_at_least_c = !d_grad_negative_q;
  assign a_at_most_c = $signed(ra_eff) <= $signed(d_rc_q);
  assign a_at_least_c = $signed(ra_eff) >= $signed(d_rc_q);
  assign a_at_least_b = $signed(ra_eff) >= $signed(d_rb_eff_q);
  assign use_plane = b_at_least_c ? a_at_most_c : a_at_least_c;
  assign use_ra = !use_plane && (b_at_least_c ? a_at_least_b : !a_at_least_b);

  // per q3 value: its bank, one-hot, and its reconstruction, both picked late
  wire [9*PX_W-1:0] q3_rx;
  wire [9*CTX_BANKS-1:0] q3_bank;
  wire [9*POS_SUM_W-1:0] q3_pos;
  wire [9*STEPS-1:0] q3_step;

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
      wire [2*SUM_W-1:0] product;
      wire error_negative;

      assign negative = row_zero ? (Q3 < 0) : d_negative_q;
      assign q3_bank[g*CTX_BANKS+:CTX_BANKS] = row_zero ? HOT_ZERO_ROW :
          (d_negative_q ? HOT_NEGATIVE : HOT_POSITIVE);
      assign c = row_zero ? bank_c[BANK_ZERO_ROW*CTX_C_W+:CTX_C_W] :
          (d_negative_q ? bank_c[BANK_NEGATIVE*CTX_C_W+:CTX_C_W] :
           bank_c[BANK_POSITIVE*CTX_C_W+:CTX_C_W]);
      assign product = row_zero ? bank_product[BANK_ZERO_ROW*2*SUM_W+:2*SUM_W] :
          (d_negative_q ? bank_product[BANK_NEGATIVE*2*SUM_W+:2*SUM_W] :
           bank_product[BANK_POSITIVE*2*SUM_W+:2*SUM_W]);
      assign error_negative = row_zero ? bank_negative[BANK_ZERO_ROW] :
          (d_negative_q ? bank_negative[BANK_NEGATIVE] : bank_negative[BANK_POSITIVE]);
      assign q3_pos[g*POS_SUM_W+:POS_SUM_W] = row_zero ? bank_pos[BANK_ZERO_ROW*POS_SUM_W+:POS_SUM_W] :
          (d_negative_q ? bank_pos[BANK_NEGATIVE*POS_SUM_W+:POS_SUM_W] :
           bank_pos[BANK_POSITIVE*POS_SUM_W+:POS_SUM_W]);
      assign q3_step[g*STEPS+:STEPS] = row_zero ? bank_step[BANK_ZERO_ROW*STEPS+:STEPS] :
          (d_negative_q ? bank_step[BANK_NEGATIVE*STEPS+:STEPS] :
           bank_step[BANK_POSITIVE*STEPS+:STEPS]);

      fb_dlane_rec #(
          .MAX_BITS(MAX_BITS),
          .COLOR(COLOR)
      ) u_rec (
          .clk_i(clk_i),
          .ra_i(ra_i),
          .rb_i(d_rb_own_q),
          .rb_over_i(d_rb_over_q),
          .grad_i(d_plane_q),
          .grad_over_i(d_grad_over_q),
          .step_i(d_step_q),
          .step_over_i(d_step_over_q),
          .use_plane_i(use_plane),
          .use_ra_i(use_ra),
          .c_i(c),
          .sign_i(negative),
          .product_i(product),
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
    next_step_o = {STEPS{1'b0}};
    bank_pick = {CTX_BANKS{1'b0}};
    for (j = 0; j < 9; j = j + 1) begin
      if (q3_sel[j]) begin
        rx_o = rx_o | q3_rx[j*PX_W+:PX_W];
        next_pos_o = next_pos_o | q3_pos[j*POS_SUM_W+:POS_SUM_W];
        next_step_o = next_step_o | q3_step[j*STEPS+:STEPS];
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
