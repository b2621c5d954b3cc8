module fb_gradq #(
    parameter integer MAX_BITS = 16,
    parameter integer DIFF_W = MAX_BITS + 1
) (
    diff_i,
    near_i,
    t1_i,
    t2_i,
    t3_i,
    q_o
);

  `include "fb_defs.vh"

  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2;
  localparam integer Q_W = 4;

  input wire [DIFF_W-1:0] diff_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  output reg [Q_W-1:0] q_o;

  wire signed [CMP_W-1:0] diff;
  wire signed [CMP_W-1:0] near;
  wire signed [CMP_W-1:0] t1;
  wire signed [CMP_W-1:0] t2;
  wire signed [CMP_W-1:0] t3;
  wire signed [CMP_W-1:0] near_edge;
  wire signed [CMP_W-1:0] t1_raw;
  wire signed [CMP_W-1:0] t2_raw;
  wire signed [CMP_W-1:0] t3_raw;

  generate
    if (CMP_W > DIFF_W) begin : g_extend
      assign diff = {{(CMP_W - DIFF_W) {diff_i[DIFF_W-1]}}, diff_i};
    end else begin : g_fit
      assign diff = diff_i;
    end
  endgenerate
  assign near = {{(CMP_W - NEAR_W) {1'b0}}, near_i};
  // thresholds below NEAR + 1 lie inside the zero bin and are raised to its edge
  assign near_edge = near + 1'b1;
  assign t1_raw = {{(CMP_W - THRESH_W) {1'b0}}, t1_i};
  assign t2_raw = {{(CMP_W - THRESH_W) {1'b0}}, t2_i};
  assign t3_raw = {{(CMP_W - THRESH_W) {1'b0}}, t3_i};
  assign t1 = (t1_raw < near_edge) ? near_edge : t1_raw;
  assign t2 = (t2_raw < near_edge) ? near_edge : t2_raw;
  assign t3 = (t3_raw < near_edge) ? near_edge : t3_raw;

  always @(*) begin
    if (diff <= -t3) begin
      q_o = -4'sd4;
    end else if (diff <= -t2) begin
      q_o = -4'sd3;
    end else if (diff <= -t1) begin
      q_o = -4'sd2;
    end else if (diff < -near) begin
      q_o = -4'sd1;
    end else if (diff <= near) begin
      q_o = 4'sd0;
    end else if (diff < t1) begin
      q_o = 4'sd1;
    end else if (diff < t2) begin
      q_o = 4'sd2;
    end else if (diff < t3) begin
      q_o = 4'sd3;
    end else begin
      q_o = 4'sd4;
    end
  end

endmodule
