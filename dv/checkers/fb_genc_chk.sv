module fb_genc_chk #(
    parameter int LANES = 8,
    parameter int MAX_BITS = 16,
    parameter int ADDR_W = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ctx_sym_valid_i,
    input logic genc_sym_ready_o,
    input logic [`FB_SYM_W-1:0] ctx_sym_i,
    input logic genc_tok_valid_o,
    input logic pack_tok_ready_i,
    input logic [2:0] genc_tok_type_o,
    input logic [63:0] genc_tok_bits_o,
    input logic [6:0] genc_tok_len_o,
    input logic [56:0] genc_tok_line_o,
    input logic genc_busy_o
);

  `include "fb_defs.vh"
  `include "fb_sym.vh"

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // idle in reset
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !genc_sym_ready_o && !genc_tok_valid_o);

  // symbol handshake, producer side
  a_sym_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_sym_valid_i && !genc_sym_ready_o |=> ctx_sym_valid_i && $stable(
      ctx_sym_i
  ));

  // token handshake
  a_tok_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o && !pack_tok_ready_i |=> genc_tok_valid_o && $stable(
      genc_tok_type_o
  ) && $stable(
      genc_tok_bits_o
  ) && $stable(
      genc_tok_len_o
  ) && $stable(
      genc_tok_line_o
  ));

  // token shape: at most 64 bits, nothing above the length
  a_tok_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o |-> genc_tok_len_o <= TOKEN_W);

  a_tok_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o && genc_tok_len_o < TOKEN_W |-> (genc_tok_bits_o >> genc_tok_len_o) == 0);

  a_tok_pixel_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o && (genc_tok_type_o == SYM_REGULAR || genc_tok_type_o == SYM_INTERRUPT ||
      genc_tok_type_o == SYM_END_INTERRUPT || genc_tok_type_o == SYM_RUN_ONES ||
      genc_tok_type_o == SYM_RUN_END) |-> genc_tok_len_o != 0);

  a_tok_marker_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o && (genc_tok_type_o == SYM_LINE || genc_tok_type_o == SYM_EOL) |->
      genc_tok_len_o == 0);

  a_tok_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o |-> genc_tok_type_o <= SYM_END_INTERRUPT);

  // a line token names a grayscale line, or component 0 to 2 of a color line
  logic [1:0] line_comp;
  logic [1:0] line_mode;

  assign line_comp = genc_tok_line_o[SYM_COMP_LSB+:2];
  assign line_mode = genc_tok_line_o[SYM_MODE_LSB+:2];

  a_line_comp_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o && genc_tok_type_o == SYM_LINE |->
      (line_mode == 2'd0 && line_comp == 2'd0) || ((line_mode == 2'd1 || line_mode == 2'd2) && line_comp <= 2'd2));

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) genc_tok_valid_o |-> genc_busy_o);

  c_escape_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_o && !pack_tok_ready_i && genc_tok_len_o == TOKEN_W);

endmodule

bind fb_genc fb_genc_chk #(
    .LANES(LANES),
    .MAX_BITS(MAX_BITS),
    .ADDR_W(ADDR_W)
) u_genc_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctx_sym_valid_i(ctx_sym_valid_i),
    .genc_sym_ready_o(genc_sym_ready_o),
    .ctx_sym_i(ctx_sym_i),
    .genc_tok_valid_o(genc_tok_valid_o),
    .pack_tok_ready_i(pack_tok_ready_i),
    .genc_tok_type_o(genc_tok_type_o),
    .genc_tok_bits_o(genc_tok_bits_o),
    .genc_tok_len_o(genc_tok_len_o),
    .genc_tok_line_o(genc_tok_line_o),
    .genc_busy_o(genc_busy_o)
);
