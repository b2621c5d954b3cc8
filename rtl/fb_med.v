module fb_med #(
    parameter integer MAX_BITS = 16
) (
    ra_i,
    rb_i,
    rc_i,
    px_o
);

  localparam integer PX_W = MAX_BITS;

  input wire [PX_W-1:0] ra_i;
  input wire [PX_W-1:0] rb_i;
  input wire [PX_W-1:0] rc_i;
  output reg [PX_W-1:0] px_o;

  wire b_at_least_c;
  wire a_at_most_c;
  wire a_at_least_c;
  wire a_at_least_b;
  wire [PX_W-1:0] plane;

  // Rb and Rc come early, so every test below is one compare against Ra
  assign b_at_least_c = rb_i >= rc_i;
  assign a_at_most_c = ra_i <= rc_i;
  assign a_at_least_c = ra_i >= rc_i;
  assign a_at_least_b = ra_i >= rb_i;
  assign plane = ra_i + (rb_i - rc_i);

  always @(*) begin
    if (b_at_least_c) begin
      if (a_at_most_c) begin
        px_o = plane;
      end else begin
        px_o = a_at_least_b ? ra_i : rb_i;
      end
    end else begin
      if (a_at_least_c) begin
        px_o = plane;
      end else begin
        px_o = a_at_least_b ? rb_i : ra_i;
      end
    end
  end

endmodule
