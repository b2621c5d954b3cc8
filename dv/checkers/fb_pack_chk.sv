module fb_pack_chk #(
    parameter int LANES = 8,
    parameter int MAX_BITS = 16,
    parameter int ADDR_W = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic genc_tok_valid_i,
    input logic pack_tok_ready_o,
    input logic [2:0] genc_tok_type_i,
    input logic [63:0] genc_tok_bits_i,
    input logic [6:0] genc_tok_len_i,
    input logic [56:0] genc_tok_line_i,
    input logic ctx_px_valid_i,
    input logic pack_px_ready_o,
    input logic [3:0] ctx_px_count_i,
    input logic [8*MAX_BITS-1:0] ctx_px_data_i,
    input logic pack_half_free_o,
    input logic ctx_half_claim_i,
    input logic pack_line_done_o,
    input logic pack_line_raw_o,
    input logic evt_raw_o,
    input logic pack_tx_tvalid_o,
    input logic txm_tx_tready_i,
    input logic [127:0] pack_tx_tdata_o,
    input logic pack_tx_tlast_o,
    input logic pack_tx_frame_end_o,
    input logic [1:0] line_state_q,
    input logic [1:0] half_used_q,
    input logic [1:0] half_ready_q,
    input logic fill_half_q,
    input logic line_raw_q,
    input logic [13:0] coded_count_q,
    input logic [13:0] line_raw_bits_q,
    input logic [8:0] px_count_q,
    input logic [8:0] line_sw_q
);

  `include "fb_defs.vh"
  `include "fb_sym.vh"

  logic token_take;
  logic line_take;

  assign token_take = genc_tok_valid_i && pack_tok_ready_o;
  assign line_take  = token_take && genc_tok_type_i == SYM_LINE;

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // idle in reset
  a_idle_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni && reset_held |-> !pack_tok_ready_o && !pack_px_ready_o && !pack_half_free_o && !pack_tx_tvalid_o);

  // handshakes
  a_tok_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      genc_tok_valid_i && !pack_tok_ready_o |=> genc_tok_valid_i && $stable(
      genc_tok_type_i
  ) && $stable(
      genc_tok_bits_i
  ) && $stable(
      genc_tok_len_i
  ));

  a_px_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_px_valid_i && !pack_px_ready_o |=> ctx_px_valid_i && $stable(
      ctx_px_count_i
  ) && $stable(
      ctx_px_data_i
  ));

  a_px_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_px_valid_i |-> ctx_px_count_i >= 1 && ctx_px_count_i <= 8);

  a_px_within_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_px_valid_i && pack_px_ready_o |-> px_count_q + ctx_px_count_i <= line_sw_q);

  a_tx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_tx_tvalid_o && !txm_tx_tready_i |=> pack_tx_tvalid_o && $stable(
      pack_tx_tdata_o
  ) && $stable(
      pack_tx_tlast_o
  ) && $stable(
      pack_tx_frame_end_o
  ));

  // halves
  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_half_claim_i |-> pack_half_free_o);

  a_claim_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_half_claim_i |=> !ctx_half_claim_i);

  a_line_has_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_take |-> half_used_q[fill_half_q] && !half_ready_q[fill_half_q]);

  a_ready_is_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (half_ready_q & ~half_used_q) == 2'b00);

  // coded length never passes the raw size unless the line went raw
  a_coded_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_state_q != 2'd0 |-> coded_count_q <= line_raw_bits_q);

  // line results
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_line_done_o |=> !pack_line_done_o);

  a_raw_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_raw_o == (pack_line_done_o && pack_line_raw_o));

  // packet shape on the stream: 3 to 63 beats
  int beats_in_packet;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_in_packet <= 0;
    end else if (pack_tx_tvalid_o && txm_tx_tready_i) begin
      beats_in_packet <= pack_tx_tlast_o ? 0 : beats_in_packet + 1;
    end
  end

  a_packet_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_tx_tvalid_o && pack_tx_tlast_o |-> beats_in_packet >= 2);

  a_packet_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_tx_tvalid_o |-> beats_in_packet <= PKT_BEATS_MAX - 1);

  a_header_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_tx_tvalid_o && beats_in_packet == 0 |-> pack_tx_tdata_o[15:0] == 16'hFB5A);

  // header beat 0: a grayscale packet is version 1 with COMP and MODE zero, a color packet version 2
  logic header_beat;
  logic [3:0] header_version;
  logic [1:0] header_comp;
  logic [1:0] header_mode;

  assign header_beat = pack_tx_tvalid_o && beats_in_packet == 0;
  assign header_version = pack_tx_tdata_o[19:16];
  assign header_comp = pack_tx_tdata_o[59:58];
  assign header_mode = pack_tx_tdata_o[61:60];

  a_header_version :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_beat |-> (header_version == 4'd1 && header_comp == 2'd0 && header_mode == 2'd0) ||
      (header_version == 4'd2 && header_comp <= 2'd2 && (header_mode == 2'd1 || header_mode == 2'd2)));

  a_header_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_beat |-> pack_tx_tdata_o[63:62] == 2'd0 && pack_tx_tdata_o[127:77] == '0);

  // a color frame ends with component 2 of its last line
  a_frame_end_comp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_beat && pack_tx_frame_end_o && header_version == 4'd2 |-> header_comp == 2'd2);

  // CTXRST with BAND, or after a raw component-line of this lane, and for no other reason; the
  // first packet after a reset has no known predecessor
  logic previous_known;
  logic previous_raw;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_known <= 1'b0;
      previous_raw   <= 1'b0;
    end else if (header_beat && txm_tx_tready_i) begin
      previous_known <= 1'b1;
      previous_raw   <= pack_tx_tdata_o[55];
    end
  end

  a_ctxrst_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_beat && previous_known |-> pack_tx_tdata_o[57] == (pack_tx_tdata_o[56] || previous_raw));

  a_ctxrst_band :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_beat && pack_tx_tdata_o[56] |-> pack_tx_tdata_o[57]);

  c_color_packet :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_beat && header_version == 4'd2);

  c_raw_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pack_line_done_o && pack_line_raw_o);

  c_both_halves_ready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) half_ready_q == 2'b11);

endmodule

bind fb_pack fb_pack_chk #(
    .LANES(LANES),
    .MAX_BITS(MAX_BITS),
    .ADDR_W(ADDR_W)
) u_pack_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .genc_tok_valid_i(genc_tok_valid_i),
    .pack_tok_ready_o(pack_tok_ready_o),
    .genc_tok_type_i(genc_tok_type_i),
    .genc_tok_bits_i(genc_tok_bits_i),
    .genc_tok_len_i(genc_tok_len_i),
    .genc_tok_line_i(genc_tok_line_i),
    .ctx_px_valid_i(ctx_px_valid_i),
    .pack_px_ready_o(pack_px_ready_o),
    .ctx_px_count_i(ctx_px_count_i),
    .ctx_px_data_i(ctx_px_data_i),
    .pack_half_free_o(pack_half_free_o),
    .ctx_half_claim_i(ctx_half_claim_i),
    .pack_line_done_o(pack_line_done_o),
    .pack_line_raw_o(pack_line_raw_o),
    .evt_raw_o(evt_raw_o),
    .pack_tx_tvalid_o(pack_tx_tvalid_o),
    .txm_tx_tready_i(txm_tx_tready_i),
    .pack_tx_tdata_o(pack_tx_tdata_o),
    .pack_tx_tlast_o(pack_tx_tlast_o),
    .pack_tx_frame_end_o(pack_tx_frame_end_o),
    .line_state_q(line_state_q),
    .half_used_q(half_used_q),
    .half_ready_q(half_ready_q),
    .fill_half_q(fill_half_q),
    .line_raw_q(line_raw),
    .coded_count_q(coded_count),
    .line_raw_bits_q(line_raw_bits_q),
    .px_count_q(px_count),
    .line_sw_q(line_sw_q)
);
