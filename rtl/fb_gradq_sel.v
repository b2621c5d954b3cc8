module fb_gradq_sel #(
    parameter integer MAX_BITS = 16
) (
    value_i,
    bounds_i,
    reached_o,
    q_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2;
  localparam integer BOUNDS = 8;
  localparam integer Q_W = 4;

  input wire [PX_W-1:0] value_i;
  input wire [BOUNDS*CMP_W-1:0] bounds_i;
  output wire [BOUNDS-1:0] reached_o;
  output reg [Q_W-1:0] q_o;

  wire signed [CMP_W-1:0] value;
  wire [BOUNDS-1:0] reached;

  assign value = {{(CMP_W - PX_W) {1'b0}}, value_i};

  genvar bound_index;
  generate
    for (bound_index = 0; bound_index < BOUNDS; bound_index = bound_index + 1) begin : g_bound
      assign reached[bound_index] = value >= $signed(bounds_i[bound_index*CMP_W+:CMP_W]);
    end
  endgenerate

  assign reached_o = reached;

  // quantized (ref - value) from the first bound reached
  always @(*) begin
    if (reached[0]) begin
      q_o = -4'sd4;
    end else if (reached[1]) begin
      q_o = -4'sd3;
    end else if (reached[2]) begin
      q_o = -4'sd2;
    end else if (reached[3]) begin
      q_o = -4'sd1;
    end else if (reached[4]) begin
      q_o = 4'sd0;
    end else if (reached[5]) begin
      q_o = 4'sd1;
    end else if (reached[6]) begin
      q_o = 4'sd2;
    end else if (reached[7]) begin
      q_o = 4'sd3;
    end else begin
      q_o = 4'sd4;
    end
  end

endmodule
