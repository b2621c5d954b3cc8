module fb_nearmul #(
    parameter integer MAX_BITS = 16
) (
    err_i,
    near_i,
    err_scaled_o
);

  `include "fb_defs.vh"

  localparam integer SCALED_W = MAX_BITS + 2;

  input wire [ERR_W-1:0] err_i;
  input wire [NEAR_W-1:0] near_i;
  output wire [SCALED_W-1:0] err_scaled_o;

  wire signed [SCALED_W-1:0] error;
  wire signed [SCALED_W-1:0] doubled;
  wire signed [SCALED_W-1:0] term1;
  wire signed [SCALED_W-1:0] term2;
  wire signed [SCALED_W-1:0] term3;
  wire signed [SCALED_W-1:0] term4;

  // error * (2 * NEAR + 1) as shifts and adds
  generate
    if (SCALED_W > ERR_W) begin : g_error_extend
      assign error = {{(SCALED_W - ERR_W) {err_i[ERR_W-1]}}, err_i};
    end else begin : g_error_cut
      assign error = err_i[SCALED_W-1:0];
    end
  endgenerate
  assign doubled = error <<< 1;
  assign term1 = near_i[0] ? doubled : {SCALED_W{1'b0}};
  assign term2 = near_i[1] ? (doubled <<< 1) : {SCALED_W{1'b0}};
  assign term3 = near_i[2] ? (doubled <<< 2) : {SCALED_W{1'b0}};
  assign term4 = near_i[3] ? (doubled <<< 3) : {SCALED_W{1'b0}};
  assign err_scaled_o = error + term1 + term2 + term3 + term4;

endmodule
