module fb_modred #(
    parameter integer WIDTH = 18
) (
    err_i,
    range_i,
    half_i,
    err_o
);

  input wire [WIDTH-1:0] err_i;
  input wire [WIDTH-2:0] range_i;
  input wire [WIDTH-2:0] half_i;
  output wire [WIDTH-1:0] err_o;

  wire signed [WIDTH-1:0] error;
  wire signed [WIDTH-1:0] range_value;
  wire signed [WIDTH-1:0] half_value;
  wire signed [WIDTH-1:0] low_value;
  wire signed [WIDTH-1:0] raised;
  wire signed [WIDTH-1:0] lowered;

  assign error = err_i;
  assign range_value = {1'b0, range_i};
  assign half_value = {1'b0, half_i};
  assign low_value = half_value - range_value;
  assign raised = error + range_value;
  assign lowered = error - range_value;

  // works on the quantized error and on its multiple of 2 * NEAR + 1 alike. The error is lifted
  // by the range when negative and lowered when it reaches half of it; both compares are made
  // on the error itself, so they run beside the two sums
  assign err_o = (error < 0) ? ((error >= low_value) ? error : raised) :
      ((error >= half_value) ? lowered : error);

endmodule
