module fb_maxval_copy #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    maxval_i,
    maxval_o
);

  `include "fb_defs.vh"

  localparam integer HIGH_W = MAX_BITS - BITS_MIN;

  input wire clk_i;
  input wire [MAX_BITS-1:0] maxval_i;
  output wire [MAX_BITS-1:0] maxval_o;

  // MAXVAL is 2^B - 1 with B at least BITS_MIN, so its low bits are always ones and only the bits
  // above them are copied, which lets synthesis fold the constant ones into their readers
  wire [BITS_MIN-1:0] unused_low;

  assign unused_low = maxval_i[BITS_MIN-1:0];

  generate
    if (HIGH_W > 0) begin : g_high
      (* keep *) reg [HIGH_W-1:0] high_q;

      always @(posedge clk_i) begin
        high_q <= maxval_i[MAX_BITS-1:BITS_MIN];
      end

      assign maxval_o = {high_q, {BITS_MIN{1'b1}}};
    end else begin : g_ones
      assign maxval_o = {MAX_BITS{1'b1}};
    end
  endgenerate

endmodule
