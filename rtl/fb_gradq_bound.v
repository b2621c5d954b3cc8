module fb_gradq_bound #(
    parameter integer MAX_BITS = 16,
    parameter integer XFORM = 0
) (
    ref_i,
    near_i,
    t1_i,
    t2_i,
    t3_i,
    bounds_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2;
  localparam integer BOUNDS = 8;
  localparam integer REF_W = PX_W + 2 * XFORM;
  localparam integer WIDE_W = CMP_W + XFORM;

  input wire [REF_W-1:0] ref_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  output wire [BOUNDS*CMP_W-1:0] bounds_o;

  wire signed [WIDE_W-1:0] reference;
  wire signed [WIDE_W-1:0] near;
  wire signed [WIDE_W-1:0] t1;
  wire signed [WIDE_W-1:0] t2;
  wire signed [WIDE_W-1:0] t3;
  wire signed [WIDE_W-1:0] near_edge;
  wire signed [WIDE_W-1:0] t1_raw;
  wire signed [WIDE_W-1:0] t2_raw;
  wire signed [WIDE_W-1:0] t3_raw;
  wire [BOUNDS*WIDE_W-1:0] bounds;

  generate
    if (XFORM != 0) begin : g_signed_ref
      assign reference = {{(WIDE_W - REF_W) {ref_i[REF_W-1]}}, ref_i};
    end else begin : g_plain_ref
      assign reference = {{(WIDE_W - REF_W) {1'b0}}, ref_i};
    end
  endgenerate

  assign near = {{(WIDE_W - NEAR_W) {1'b0}}, near_i};
  // thresholds below NEAR + 1 lie inside the zero bin and are raised to its edge
  assign near_edge = near + 1'b1;
  assign t1_raw = {{(WIDE_W - THRESH_W) {1'b0}}, t1_i};
  assign t2_raw = {{(WIDE_W - THRESH_W) {1'b0}}, t2_i};
  assign t3_raw = {{(WIDE_W - THRESH_W) {1'b0}}, t3_i};
  assign t1 = (t1_raw < near_edge) ? near_edge : t1_raw;
  assign t2 = (t2_raw < near_edge) ? near_edge : t2_raw;
  assign t3 = (t3_raw < near_edge) ? near_edge : t3_raw;

  // bound i: value >= bound i moves the quantized (ref - value) below level 4 - i
  assign bounds[0*WIDE_W+:WIDE_W] = reference + t3;
  assign bounds[1*WIDE_W+:WIDE_W] = reference + t2;
  assign bounds[2*WIDE_W+:WIDE_W] = reference + t1;
  assign bounds[3*WIDE_W+:WIDE_W] = reference + near + 1'b1;
  assign bounds[4*WIDE_W+:WIDE_W] = reference - near;
  assign bounds[5*WIDE_W+:WIDE_W] = reference - t1 + 1'b1;
  assign bounds[6*WIDE_W+:WIDE_W] = reference - t2 + 1'b1;
  assign bounds[7*WIDE_W+:WIDE_W] = reference - t3 + 1'b1;

  // a shifted reference can put a bound outside the compare's range; the value compared is a
  // sample, so a bound is kept within 0 to 2^MAX_BITS without changing any compare
  genvar bound_index;
  generate
    for (bound_index = 0; bound_index < BOUNDS; bound_index = bound_index + 1) begin : g_bound
      if (XFORM != 0) begin : g_saturate
        wire signed [WIDE_W-1:0] wide;
        wire signed [WIDE_W-1:0] top;

        assign wide = bounds[bound_index*WIDE_W+:WIDE_W];
        assign top = {{(WIDE_W - PX_W - 1) {1'b0}}, 1'b1, {PX_W{1'b0}}};
        assign bounds_o[bound_index*CMP_W+:CMP_W] = (wide < 0) ? {CMP_W{1'b0}} :
            ((wide > top) ? top[CMP_W-1:0] : wide[CMP_W-1:0]);
      end else begin : g_direct
        assign bounds_o[bound_index*CMP_W+:CMP_W] = bounds[bound_index*WIDE_W+:WIDE_W];
      end
    end
  endgenerate

endmodule
