module fb_dlane_rec #(
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    ra_i,
    rb_i,
    rb_over_i,
    grad_i,
    grad_over_i,
    step_i,
    step_over_i,
    use_plane_i,
    use_ra_i,
    c_i,
    sign_i,
    product_i,
    negative_i,
    near_i,
    maxval_i,
    range_scaled_i,
    rx_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer WIDE_W = PX_W + 2 + 2 * XF;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer SUM_W = SCALED_W + 2;
  localparam integer TERMS = 8;

  input wire clk_i;
  input wire [PX_W-1:0] ra_i;
  input wire [WIDE_W-1:0] rb_i;
  input wire [WIDE_W-1:0] rb_over_i;
  input wire [WIDE_W-1:0] grad_i;
  input wire [WIDE_W-1:0] grad_over_i;
  input wire [WIDE_W-1:0] step_i;
  input wire [WIDE_W-1:0] step_over_i;
  input wire use_plane_i;
  input wire use_ra_i;
  input wire [CTX_C_W-1:0] c_i;
  input wire sign_i;
  input wire [2*SUM_W-1:0] product_i;
  input wire negative_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  output wire [PX_W-1:0] rx_o;

  // line constants, copied beside this candidate
  (* keep *) reg [NEAR_W-1:0] near_q;
  (* keep *) reg [SCALED_W-1:0] range_scaled_q;

  always @(posedge clk_i) begin
    near_q <= near_i;
    range_scaled_q <= range_scaled_i;
  end

  wire [PX_W-1:0] maxval_q;

  fb_maxval_copy #(
      .MAX_BITS(PX_W)
  ) u_maxval (
      .clk_i(clk_i),
      .maxval_i(maxval_i),
      .maxval_o(maxval_q)
  );

  // prediction: the median corrected by C with the context's sign, clamped to the range, formed for
  // each case of the median; the test against MAXVAL is a second sum beside the first, so both
  // bounds are sign bits, and each is one sum of its operands, Rb and Rb - Rc coming with MAXVAL + 1
  // already subtracted; under the transform Rb is Rb' + g(x), Rb - Rc has g(x) - g(x - 1) added,
  // and the case of Ra adds g(x) - g(x - 1) as a third operand, as the plane case has one
  wire [WIDE_W-1:0] c_signed;
  wire [WIDE_W-1:0] not_maxval;
  wire [WIDE_W-1:0] grad_wide;
  wire [WIDE_W-1:0] ra_wide;
  wire [WIDE_W-1:0] rb_wide;
  wire [WIDE_W-1:0] raw[0:2];
  wire [WIDE_W-1:0] over[0:2];
  wire subtract;

  // -C is taken as the inverted C and a carry into each sum
  wire [WIDE_W-1:0] carry;

  assign c_signed = {{(WIDE_W - CTX_C_W) {c_i[CTX_C_W-1]}}, c_i} ^ {WIDE_W{sign_i}};
  assign carry = {{(WIDE_W - 1) {1'b0}}, sign_i};
  assign not_maxval = ~{{(WIDE_W - PX_W) {1'b0}}, maxval_q};
  assign grad_wide = grad_i;
  assign ra_wide = {{(WIDE_W - PX_W) {1'b0}}, ra_i};
  assign rb_wide = rb_i;

  assign raw[0] = rb_wide + c_signed + carry;
  assign over[0] = rb_over_i + c_signed + carry;
  generate
    if (XF != 0) begin : g_step
      wire unused_maxval;
      assign unused_maxval = ^not_maxval;
      assign raw[1]  = ra_wide + step_i + c_signed + carry;
      assign over[1] = ra_wide + step_over_i + c_signed + carry;
    end else begin : g_no_step
      wire unused_step;
      assign unused_step = ^{step_i, step_over_i};
      assign raw[1] = ra_wide + c_signed + carry;
      assign over[1] = ra_wide + not_maxval + c_signed + carry;
    end
  endgenerate
  assign raw[2] = ra_wide + grad_wide + c_signed + carry;
  assign over[2] = ra_wide + grad_over_i + c_signed + carry;

  assign subtract = sign_i ^ negative_i;

  // the error times 2 NEAR + 1 comes as sum and carry rows; the sign of the error adds one row of
  // 2 NEAR + 1, and a subtraction inverts the three rows and adds three
  wire [SUM_W-1:0] flip;
  wire [SUM_W-1:0] step;
  wire [SUM_W-1:0] rows[0:2];
  wire [SUM_W-1:0] error_sum;
  wire [SUM_W-1:0] error_carry;
  wire [SUM_W-1:0] near;
  wire [SUM_W-1:0] maxval;
  wire [SUM_W-1:0] range;
  wire [SUM_W-1:0] offset[0:TERMS-1];

  wire [3*PX_W-1:0] case_prediction;
  wire [PX_W-1:0] prediction;
  wire [SUM_W-1:0] px;
  wire [SUM_W-1:0] total[0:TERMS-1];
  wire [PX_W-1:0] clamped[0:2];
  wire wrap_up;
  wire wrap_down;

  assign flip = {SUM_W{subtract}};
  assign step = {{(SUM_W - NEAR_W - 1) {1'b0}}, near_q, 1'b1};
  assign rows[0] = product_i[0+:SUM_W] ^ flip;
  assign rows[1] = product_i[SUM_W+:SUM_W] ^ flip;
  assign rows[2] = (negative_i ? step : {SUM_W{1'b0}}) ^ flip;
  assign error_sum = rows[0] ^ rows[1] ^ rows[2];
  assign error_carry = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;

  // every sum and bound test of the modulo wrap and clamp, side by side
  assign near = {{(SUM_W - NEAR_W) {1'b0}}, near_q};
  assign maxval = {{(SUM_W - PX_W) {1'b0}}, maxval_q};
  assign range = {{(SUM_W - SCALED_W) {1'b0}}, range_scaled_q};
  assign offset[0] = {SUM_W{1'b0}};
  assign offset[1] = near;
  assign offset[2] = ~(maxval + near);
  assign offset[3] = ~maxval;
  assign offset[4] = range;
  assign offset[5] = range + ~maxval;
  assign offset[6] = -range;
  assign offset[7] = ~(range + maxval);

  // prediction of each case of the median, clamped
  genvar g;
  genvar m;
  generate
    for (m = 0; m < 3; m = m + 1) begin : g_case
      assign case_prediction[m*PX_W+:PX_W] = raw[m][WIDE_W-1] ? {PX_W{1'b0}} :
          (!over[m][WIDE_W-1] ? maxval_q : raw[m][PX_W-1:0]);
    end
  endgenerate

  // the compares of Ra pick one prediction, and one set of totals follows it for every case
  assign prediction = use_plane_i ? case_prediction[2*PX_W+:PX_W] :
      (use_ra_i ? case_prediction[PX_W+:PX_W] : case_prediction[0+:PX_W]);
  assign px = {{(SUM_W - PX_W) {1'b0}}, prediction};

  generate
    for (g = 0; g < TERMS; g = g + 1) begin : g_total
      wire [SUM_W-1:0] constant;
      wire [SUM_W-1:0] early_sum;
      wire [SUM_W-1:0] early_carry;
      wire [SUM_W-1:0] late_sum;
      wire [SUM_W-1:0] late_carry;

      assign constant = subtract ? (offset[g] + {{(SUM_W - 2) {1'b0}}, 2'd3}) : offset[g];
      assign early_sum = error_sum ^ error_carry ^ constant;
      assign early_carry = ((error_sum & error_carry) | (error_sum & constant) |
          (error_carry & constant)) << 1;
      assign late_sum = early_sum ^ early_carry ^ px;
      assign late_carry = ((early_sum & early_carry) | (early_sum & px) | (early_carry & px)) << 1;
      assign total[g] = late_sum + late_carry;
    end
  endgenerate

  assign wrap_up = total[1][SUM_W-1];
  assign wrap_down = !total[2][SUM_W-1];

  assign clamped[0] = total[0][SUM_W-1] ? {PX_W{1'b0}} :
      (!total[3][SUM_W-1] ? maxval_q : total[0][PX_W-1:0]);
  assign clamped[1] = total[4][SUM_W-1] ? {PX_W{1'b0}} :
      (!total[5][SUM_W-1] ? maxval_q : total[4][PX_W-1:0]);
  assign clamped[2] = total[6][SUM_W-1] ? {PX_W{1'b0}} :
      (!total[7][SUM_W-1] ? maxval_q : total[6][PX_W-1:0]);

  assign rx_o = wrap_up ? clamped[1] : (wrap_down ? clamped[2] : clamped[0]);

endmodule
