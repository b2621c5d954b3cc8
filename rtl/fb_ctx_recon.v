module fb_ctx_recon #(
    parameter integer MAX_BITS = 16,
    parameter integer XFORM = 0
) (
    ra_i,
    ra_res_i,
    ix_i,
    rb_i,
    rc_i,
    bc_diff_i,
    delta_i,
    rbx_i,
    ix_res_i,
    bc_res_i,
    delta_res_i,
    rbx_res_i,
    near_i,
    maxval_i,
    maxval_res_i,
    cand_c_i,
    cand_c_res_i,
    select_i,
    negative_i,
    rx_o,
    rx_res_o,
    err_scaled_o,
    c_o,
    c_res_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer RES_W = MOD_W + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer CANDIDATES = CTX_BANKS + 4;
  localparam integer E_W = CTX_C_W + 1;
  localparam integer LOW_W = CTX_C_W;
  localparam integer LOW_SUM_W = LOW_W + 2;
  localparam integer FINE_W = MOD_W;
  localparam integer COARSE_W = PX_W - FINE_W;
  localparam integer FINE_SUM_W = FINE_W + 2;
  // with the transform Rb, Rc and the prediction before the bias are shifted differences, two
  // bits wider and signed
  localparam integer NB_W = PX_W + 2 * XFORM;
  localparam integer HIGH_W = NB_W - LOW_W;

  input wire [PX_W-1:0] ra_i;
  input wire [MOD_W-1:0] ra_res_i;
  input wire [PX_W-1:0] ix_i;
  input wire [NB_W-1:0] rb_i;
  input wire [NB_W-1:0] rc_i;
  input wire [NB_W-1:0] bc_diff_i;
  input wire [NB_W-1:0] delta_i;
  input wire [NB_W-1:0] rbx_i;
  input wire [MOD_W-1:0] ix_res_i;
  input wire [MOD_W-1:0] bc_res_i;
  input wire [MOD_W-1:0] delta_res_i;
  input wire [MOD_W-1:0] rbx_res_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [MOD_W-1:0] maxval_res_i;
  input wire [CANDIDATES*CTX_C_W-1:0] cand_c_i;
  input wire [CANDIDATES*MOD_W-1:0] cand_c_res_i;
  input wire [CANDIDATES-1:0] select_i;
  input wire negative_i;
  output wire [PX_W-1:0] rx_o;
  output wire [MOD_W-1:0] rx_res_o;
  output wire [SCALED_W-1:0] err_scaled_o;
  output reg [CTX_C_W-1:0] c_o;
  output reg [MOD_W-1:0] c_res_o;

  wire [MOD_W-1:0] modulus;

  assign modulus = {near_i, 1'b1};

  `include "fb_mod.vh"

  function signed [RES_W-1:0] offset_of;
    input [MOD_W-1:0] difference;
    input [NEAR_W-1:0] near;
    input [MOD_W-1:0] base;
    begin
      offset_of = ({1'b0, difference} > {2'b00, near}) ? ({1'b0, difference} - {1'b0, base}) :
          {1'b0, difference};
    end
  endfunction

  // residue of Ra shifted by g(x) - g(x - 1)
  wire [MOD_W-1:0] ra_a_res;

  generate
    if (XFORM != 0) begin : g_ra_res_xform
      assign ra_a_res = mod_add(ra_res_i, delta_res_i, modulus);
    end else begin : g_ra_res_plain
      assign ra_a_res = ra_res_i;
    end
  endgenerate

  // cases of the predictor, each one compare against Ra
  wire b_at_least_c;
  wire a_at_most_c;
  wire a_at_least_c;
  wire a_at_least_b;
  wire case_plane;
  wire case_a;
  wire [NB_W-1:0] plane;
  wire [NB_W-1:0] ra_wide;
  wire [NB_W-1:0] ra_shift;
  wire [NB_W-1:0] med;
  wire [MOD_W-1:0] med_res;

  // Ra is a sample; a shifted Rb or Rc below zero or above the sample range decides its compare
  // from its top bits, known ahead
  generate
    if (XFORM != 0) begin : g_cases_xform
      wire rb_below;
      wire rb_beyond;
      wire rc_below;
      wire rc_beyond;

      assign rb_below = rb_i[NB_W-1];
      assign rb_beyond = !rb_i[NB_W-1] && rb_i[PX_W];
      assign rc_below = rc_i[NB_W-1];
      assign rc_beyond = !rc_i[NB_W-1] && rc_i[PX_W];
      assign b_at_least_c = $signed(rb_i) >= $signed(rc_i);
      assign a_at_most_c = !rc_below && (rc_beyond || (ra_i <= rc_i[PX_W-1:0]));
      assign a_at_least_c = rc_below || (!rc_beyond && (ra_i >= rc_i[PX_W-1:0]));
      assign a_at_least_b = rb_below || (!rb_beyond && (ra_i >= rb_i[PX_W-1:0]));
      assign ra_wide = {2'b00, ra_i};
      assign ra_shift = ra_wide + delta_i;
    end else begin : g_cases_plain
      assign b_at_least_c = rb_i >= rc_i;
      assign a_at_most_c = ra_i <= rc_i;
      assign a_at_least_c = ra_i >= rc_i;
      assign a_at_least_b = ra_i >= rb_i;
      assign ra_wide = ra_i;
      assign ra_shift = ra_i;
      /* verilator lint_off UNUSEDSIGNAL */
      wire delta_unused;
      assign delta_unused = ^{delta_i, delta_res_i};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign case_plane = b_at_least_c ? a_at_most_c : a_at_least_c;
  assign case_a = !case_plane && (b_at_least_c == a_at_least_b);
  assign plane = ra_wide + bc_diff_i;
  assign med = case_plane ? plane : (case_a ? ra_shift : rbx_i);
  assign med_res = case_plane ? mod_add(ra_res_i, bc_res_i, modulus) :
      (case_a ? ra_a_res : rbx_res_i);

  // per candidate and for the sign: the bias, its residue, and the offset of the reconstruction
  // from Ix when the prediction is not clamped, all ahead of the late select
  wire [CANDIDATES*E_W-1:0] cand_e;
  wire [CANDIDATES*MOD_W-1:0] cand_signed_res;
  wire [CANDIDATES*RES_W-1:0] cand_offset;

  genvar cand_index;
  generate
    for (cand_index = 0; cand_index < CANDIDATES; cand_index = cand_index + 1) begin : g_cand
      wire [CTX_C_W-1:0] c_value;
      wire [E_W-1:0] e_plus;
      wire [E_W-1:0] e_minus;
      wire [MOD_W-1:0] c_res;
      wire [MOD_W-1:0] c_res_neg;
      wire [MOD_W-1:0] ix_less_c;

      assign c_value = cand_c_i[cand_index*CTX_C_W+:CTX_C_W];
      assign e_plus = {c_value[CTX_C_W-1], c_value};
      assign e_minus = ~e_plus + 1'b1;
      assign c_res = cand_c_res_i[cand_index*MOD_W+:MOD_W];
      assign c_res_neg = mod_neg(c_res, modulus);
      assign ix_less_c = negative_i ? mod_add(ix_res_i, c_res, modulus) :
          mod_add(ix_res_i, c_res_neg, modulus);

      assign cand_e[cand_index*E_W+:E_W] = negative_i ? e_minus : e_plus;
      assign cand_signed_res[cand_index*MOD_W+:MOD_W] = negative_i ? c_res_neg : c_res;
      assign cand_offset[cand_index*RES_W+:RES_W] = offset_of(
          mod_add(ix_less_c, mod_neg(med_res, modulus), modulus), near_i, modulus
      );
    end
  endgenerate

  reg [E_W-1:0] e;
  reg [MOD_W-1:0] signed_res;
  reg signed [RES_W-1:0] offset_med;
  integer candidate;

  always @(*) begin
    e = {E_W{1'b0}};
    signed_res = {MOD_W{1'b0}};
    offset_med = {RES_W{1'b0}};
    c_o = {CTX_C_W{1'b0}};
    c_res_o = {MOD_W{1'b0}};
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      if (select_i[candidate]) begin
        e = e | cand_e[candidate*E_W+:E_W];
        signed_res = signed_res | cand_signed_res[candidate*MOD_W+:MOD_W];
        offset_med = offset_med | cand_offset[candidate*RES_W+:RES_W];
        c_o = c_o | cand_c_i[candidate*CTX_C_W+:CTX_C_W];
        c_res_o = c_res_o | cand_c_res_i[candidate*MOD_W+:MOD_W];
      end
    end
  end

  // clamp of the prediction. The bias moves it by at most 128, so it can fall below zero only
  // from below 256 and pass MAXVAL = 2^B - 1 only from its top 256 values, and a short sum of
  // the low byte decides both
  wire med_low_zone;
  wire med_high_zone;
  wire signed [LOW_SUM_W-1:0] low_sum;
  wire px_below;
  wire px_above;

  assign low_sum = $signed({2'b00, med[LOW_W-1:0]}) + $signed({e[E_W-1], e});

  generate
    if (XFORM != 0) begin : g_zone_xform
      // with the transform the prediction before the bias lies between -MAXVAL and 2 MAXVAL:
      // below -256 or past MAXVAL + 256 the clamp is certain, and in the 256 values just below
      // zero or just past MAXVAL the low sum decides as it does inside the range
      wire [HIGH_W-1:0] high;
      wire [HIGH_W-1:0] top;
      wire [HIGH_W-1:0] over;
      wire med_negative;
      wire sum_negative;
      wire sum_carry;
      wire zone_minus;
      wire zone_over;
      wire beyond;

      assign high = med[NB_W-1:LOW_W];
      if (PX_W > LOW_W) begin : g_top
        assign top = {{(HIGH_W - PX_W + LOW_W) {1'b0}}, maxval_i[PX_W-1:LOW_W]};
      end else begin : g_top_zero
        assign top = {HIGH_W{1'b0}};
      end
      assign over = top + 1'b1;
      assign med_negative = med[NB_W-1];
      assign sum_negative = low_sum[LOW_SUM_W-1];
      assign sum_carry = !low_sum[LOW_SUM_W-1] && low_sum[LOW_W];
      assign med_low_zone = (high == {HIGH_W{1'b0}});
      assign med_high_zone = (high == top);
      assign zone_minus = (high == {HIGH_W{1'b1}});
      assign zone_over = (high == over);
      assign beyond = !med_negative && (high > over);
      assign px_below = (med_low_zone && sum_negative) || (med_negative && !(zone_minus && sum_carry));
      assign px_above = (med_high_zone && sum_carry) || (zone_over && !sum_negative) || beyond;
    end else begin : g_zone_plain
      if (PX_W > LOW_W) begin : g_zone
        assign med_low_zone  = (med[PX_W-1:LOW_W] == {(PX_W - LOW_W) {1'b0}});
        assign med_high_zone = (med[PX_W-1:LOW_W] == maxval_i[PX_W-1:LOW_W]);
      end else begin : g_zone_all
        assign med_low_zone  = 1'b1;
        assign med_high_zone = 1'b1;
      end
      assign px_below = med_low_zone && low_sum[LOW_SUM_W-1];
      assign px_above = med_high_zone && !low_sum[LOW_SUM_W-1] && low_sum[LOW_W];
    end
  endgenerate

  wire signed [SCALED_W-1:0] corrected;
  wire [SCALED_W-PX_W-1:0] unused_corrected_top;
  wire [PX_W-1:0] px;
  wire [MOD_W-1:0] px_res;

  assign corrected = $signed({2'b00, med[PX_W-1:0]}) + $signed({{(SCALED_W - E_W) {e[E_W-1]}}, e});
  assign unused_corrected_top = corrected[SCALED_W-1:PX_W];
  assign px = px_below ? {PX_W{1'b0}} : (px_above ? maxval_i : corrected[PX_W-1:0]);
  assign px_res = px_below ? {MOD_W{1'b0}} : (px_above ? maxval_res_i : mod_add(
      med_res, signed_res, modulus
  ));

  // reconstruction within NEAR of Ix, congruent to the prediction
  wire signed [RES_W-1:0] offset_below;
  wire signed [RES_W-1:0] offset_above;
  wire signed [RES_W-1:0] offset;

  assign offset_below = offset_of(ix_res_i, near_i, modulus);
  assign offset_above = offset_of(
      mod_add(ix_res_i, mod_neg(maxval_res_i, modulus), modulus), near_i, modulus
  );
  assign offset = px_below ? offset_below : (px_above ? offset_above : offset_med);

  // Ix less the offset: the offset is within 15, so only the low bits are added and the rest of
  // Ix moves by one at most; the clamps follow from the same carry
  wire signed [FINE_SUM_W-1:0] fine_sum;
  wire borrow;
  wire carry;
  wire [COARSE_W-1:0] coarse;
  wire [COARSE_W-1:0] rx_coarse;
  wire rx_below;
  wire rx_above;

  assign fine_sum = $signed({2'b00, ix_i[FINE_W-1:0]}) - $signed({offset[RES_W-1], offset});
  assign borrow = fine_sum[FINE_SUM_W-1];
  assign carry = !fine_sum[FINE_SUM_W-1] && fine_sum[FINE_W];
  assign coarse = ix_i[PX_W-1:FINE_W];
  assign rx_coarse = borrow ? (coarse - 1'b1) : (carry ? (coarse + 1'b1) : coarse);
  assign rx_below = borrow && (coarse == {COARSE_W{1'b0}});
  assign rx_above = carry && (coarse == maxval_i[PX_W-1:FINE_W]);

  assign rx_o = rx_below ? {PX_W{1'b0}} : (rx_above ? maxval_i : {rx_coarse, fine_sum[FINE_W-1:0]});
  assign rx_res_o = rx_below ? {MOD_W{1'b0}} : (rx_above ? maxval_res_i : px_res);

  // quantized error times 2 * NEAR + 1, sign applied, before modulo reduction
  wire signed [SCALED_W-1:0] offset_wide;
  wire signed [SCALED_W-1:0] ix_wide;
  wire signed [SCALED_W-1:0] px_wide;
  wire signed [SCALED_W-1:0] error_step;
  wire signed [SCALED_W-1:0] error_step_negated;

  assign offset_wide = {{(SCALED_W - RES_W) {offset[RES_W-1]}}, offset};
  assign ix_wide = {2'b00, ix_i};
  assign px_wide = {2'b00, px};
  assign error_step = ix_wide - px_wide - offset_wide;
  assign error_step_negated = px_wide + offset_wide - ix_wide;
  assign err_scaled_o = negative_i ? error_step_negated : error_step;

endmodule
