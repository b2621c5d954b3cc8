module fb_ksel (
    a_i,
    n_i,
    k_o
);

  `include "fb_defs.vh"

  localparam integer A_W = CTX_A_W + 1;
  localparam integer SHIFTED_W = A_W + CTX_N_W;

  input wire [A_W-1:0] a_i;
  input wire [CTX_N_W-1:0] n_i;
  output reg [GOLOMB_K_W-1:0] k_o;

  wire [SHIFTED_W-1:0] shifted_n;
  wire [SHIFTED_W-1:0] wide_a;
  reg [A_W:0] reach;
  integer shift;

  assign shifted_n = {{A_W{1'b0}}, n_i};
  assign wide_a = {{CTX_N_W{1'b0}}, a_i};

  // smallest k with (N << k) >= A
  always @(*) begin
    for (shift = 0; shift <= A_W; shift = shift + 1) begin
      reach[shift] = (shifted_n << shift) >= wide_a;
    end
    k_o = A_W[GOLOMB_K_W-1:0];
    for (shift = A_W - 1; shift >= 0; shift = shift - 1) begin
      if (reach[shift]) begin
        k_o = shift[GOLOMB_K_W-1:0];
      end
    end
  end

endmodule
