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
  wire signed [WIDTH-1:0] lifted;

  assign error = err_i;
  assign range_value = {1'b0, range_i};
  assign half_value = {1'b0, half_i};

  // works on the quantized error and on its multiple of 2 * NEAR + 1 alike
  assign lifted = (error < 0) ? (error + range_value) : error;
  assign err_o = (lifted >= half_value) ? (lifted - range_value) : lifted;

endmodule
