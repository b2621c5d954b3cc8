module fb_gradq_bound #(
    parameter integer MAX_BITS = 16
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

  input wire [PX_W-1:0] ref_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  output wire [BOUNDS*CMP_W-1:0] bounds_o;

  wire signed [CMP_W-1:0] reference;
  wire signed [CMP_W-1:0] near;
  wire signed [CMP_W-1:0] t1;
  wire signed [CMP_W-1:0] t2;
  wire signed [CMP_W-1:0] t3;
  wire signed [CMP_W-1:0] near_edge;
  wire signed [CMP_W-1:0] t1_raw;
  wire signed [CMP_W-1:0] t2_raw;
  wire signed [CMP_W-1:0] t3_raw;

  assign reference = {{(CMP_W - PX_W) {1'b0}}, ref_i};
  assign near = {{(CMP_W - NEAR_W) {1'b0}}, near_i};
  // thresholds below NEAR + 1 lie inside the zero bin and are raised to its edge
  assign near_edge = near + 1'b1;
  assign t1_raw = {{(CMP_W - THRESH_W) {1'b0}}, t1_i};
  assign t2_raw = {{(CMP_W - THRESH_W) {1'b0}}, t2_i};
  assign t3_raw = {{(CMP_W - THRESH_W) {1'b0}}, t3_i};
  assign t1 = (t1_raw < near_edge) ? near_edge : t1_raw;
  assign t2 = (t2_raw < near_edge) ? near_edge : t2_raw;
  assign t3 = (t3_raw < near_edge) ? near_edge : t3_raw;

  // bound i: value >= bound i moves the quantized (ref - value) below level 4 - i
  assign bounds_o[0*CMP_W+:CMP_W] = reference + t3;
  assign bounds_o[1*CMP_W+:CMP_W] = reference + t2;
  assign bounds_o[2*CMP_W+:CMP_W] = reference + t1;
  assign bounds_o[3*CMP_W+:CMP_W] = reference + near + 1'b1;
  assign bounds_o[4*CMP_W+:CMP_W] = reference - near;
  assign bounds_o[5*CMP_W+:CMP_W] = reference - t1 + 1'b1;
  assign bounds_o[6*CMP_W+:CMP_W] = reference - t2 + 1'b1;
  assign bounds_o[7*CMP_W+:CMP_W] = reference - t3 + 1'b1;

endmodule
