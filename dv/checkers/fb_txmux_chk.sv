module fb_txmux_chk #(
    parameter int LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [LANES-1:0] pack_tx_tvalid_i,
    input logic [LANES-1:0] txm_tx_tready_o,
    input logic [LANES*128-1:0] pack_tx_tdata_i,
    input logic [LANES-1:0] pack_tx_tlast_i,
    input logic [127:0] tx_tdata_o,
    input logic tx_tlast_o,
    input logic tx_tvalid_o,
    input logic tx_tready_i,
    input logic evt_enc_line_o,
    input logic evt_enc_frame_o
);

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // idle in reset
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !tx_tvalid_o && txm_tx_tready_o == '0);

  // transmit port rules
  a_tx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o && $stable(
      tx_tdata_o
  ) && $stable(
      tx_tlast_o
  ));

  a_tx_packet_unbroken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tvalid_o && !tx_tlast_o |=> tx_tvalid_o);

  // one lane at a time, in fixed order
  a_one_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(txm_tx_tready_o));

  int lane_turn;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_turn <= 0;
    end else if (|(pack_tx_tvalid_i & txm_tx_tready_o & pack_tx_tlast_i)) begin
      lane_turn <= (lane_turn + 1) % LANES;
    end
  end

  a_lane_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      txm_tx_tready_o != '0 |-> txm_tx_tready_o == (LANES'(1) << lane_turn));

  // what leaves is what was taken, in order
  logic [128:0] in_flight[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight.delete();
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pack_tx_tvalid_i[lane] && txm_tx_tready_o[lane]) begin
          in_flight.push_back({pack_tx_tlast_i[lane], pack_tx_tdata_i[lane*128+:128]});
        end
      end
      if (tx_tvalid_o && tx_tready_i) begin
        if (in_flight.size() == 0) begin
          $error("transmit beat that no lane gave");
        end else if (in_flight.pop_front() !== {tx_tlast_o, tx_tdata_o}) begin
          $error("transmit beat differs from the lane beat taken");
        end
      end
    end
  end

  a_line_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tvalid_o && tx_tready_i && tx_tlast_o |=> evt_enc_line_o);

  a_frame_event_on_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_enc_frame_o |-> evt_enc_line_o);

endmodule

bind fb_txmux fb_txmux_chk #(
    .LANES(LANES)
) u_txmux_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pack_tx_tvalid_i(pack_tx_tvalid_i),
    .txm_tx_tready_o(txm_tx_tready_o),
    .pack_tx_tdata_i(pack_tx_tdata_i),
    .pack_tx_tlast_i(pack_tx_tlast_i),
    .tx_tdata_o(tx_tdata_o),
    .tx_tlast_o(tx_tlast_o),
    .tx_tvalid_o(tx_tvalid_o),
    .tx_tready_i(tx_tready_i),
    .evt_enc_line_o(evt_enc_line_o),
    .evt_enc_frame_o(evt_enc_frame_o)
);
