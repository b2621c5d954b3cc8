module fb_txmux_fv_chk #(
    parameter int LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [LANES-1:0] pack_tx_tvalid_i,
    input logic [LANES-1:0] txm_tx_tready_o,
    input logic [LANES*128-1:0] pack_tx_tdata_i,
    input logic [LANES-1:0] pack_tx_tlast_i,
    input logic [LANES-1:0] pack_tx_frame_end_i,
    input logic [127:0] tx_tdata_o,
    input logic tx_tlast_o,
    input logic tx_tvalid_o,
    input logic tx_tready_i,
    input logic evt_enc_line_o,
    input logic evt_enc_frame_o
);

  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  logic after_reset;
  logic [LANE_W-1:0] in_lane;
  logic [LANE_W-1:0] out_lane;
  logic [LANES-1:0] lane_open;
  logic packet_open;
  logic out_take;
  logic out_last;
  logic out_frame;
  logic [129:0] taken[LANES][$];
  logic [129:0] head;
  logic head_known;

  assign out_take  = tx_tvalid_o && tx_tready_i;
  assign out_last  = out_take && tx_tlast_o;
  assign out_frame = out_last && head[129] && out_lane == LANE_W'(LANES - 1);

  // beats taken from each lane wait in that lane's queue until they leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset <= 1'b1;
      in_lane <= '0;
      out_lane <= '0;
      lane_open <= '0;
      packet_open <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) taken[lane].delete();
    end else begin
      after_reset <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pack_tx_tvalid_i[lane] && txm_tx_tready_o[lane]) begin
          taken[lane].push_back(
              {pack_tx_frame_end_i[lane], pack_tx_tlast_i[lane], pack_tx_tdata_i[lane*128+:128]});
          lane_open[lane] <= !pack_tx_tlast_i[lane];
          if (pack_tx_tlast_i[lane] && lane == in_lane) begin
            in_lane <= (in_lane == LANE_W'(LANES - 1)) ? '0 : in_lane + 1'b1;
          end
        end
      end
      if (out_take) begin
        if (taken[out_lane].size() != 0) void'(taken[out_lane].pop_front());
        packet_open <= !tx_tlast_o;
        if (tx_tlast_o) out_lane <= (out_lane == LANE_W'(LANES - 1)) ? '0 : out_lane + 1'b1;
      end
    end
  end

  always_comb begin
    head_known = taken[out_lane].size() != 0;
    head = head_known ? taken[out_lane][0] : '0;
  end

  // every beat leaves once, lanes in turn, whole packets, with its own last flag
  a_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take |-> head_known && {tx_tlast_o, tx_tdata_o} == head[128:0])
  else $error("txmux: transmit beat is not the next beat of lane %0d", out_lane);

  a_ready_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (txm_tx_tready_o & ~(LANES'(1) << in_lane)) == '0)
  else $error("txmux: ready offered out of turn");

  // transmit port rules
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o && $stable(
      {tx_tlast_o, tx_tdata_o}
  ))
  else $error("txmux: transmit beat changed under backpressure");

  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_open |-> tx_tvalid_o)
  else $error("txmux: gap inside a packet");

  // a ready link takes the beat in turn in the same cycle
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !after_reset && tx_tready_i && pack_tx_tvalid_i[in_lane] |-> txm_tx_tready_o[in_lane])
  else $error("txmux: lane %0d waits on a ready link", in_lane);

  a_line_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_last |=> evt_enc_line_o)
  else $error("txmux: no line event after a last beat");

  a_line_event_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !after_reset && evt_enc_line_o |-> $past(
      out_last
  ))
  else $error("txmux: line event without a last beat");

  a_frame_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_frame |=> evt_enc_frame_o)
  else $error("txmux: no frame event after the last packet of a frame");

  a_frame_event_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !after_reset && evt_enc_frame_o |-> $past(
      out_frame
  ))
  else $error("txmux: frame event without the last packet of a frame");

  // what the proof assumes of the lanes: a started packet is offered without gaps and held under backpressure
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_no_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_open[lane] |-> pack_tx_tvalid_i[lane])
    else $error("txmux: lane %0d gap inside a packet", lane);

    a_lane_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pack_tx_tvalid_i[lane] && !txm_tx_tready_o[lane] |=>
        pack_tx_tvalid_i[lane] && $stable(
        {pack_tx_frame_end_i[lane], pack_tx_tlast_i[lane], pack_tx_tdata_i[lane*128+:128]}
    ))
    else $error("txmux: lane %0d beat changed before it was taken", lane);
  end

endmodule

bind fb_txmux fb_txmux_fv_chk #(
    .LANES(LANES)
) u_txmux_fv_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pack_tx_tvalid_i(pack_tx_tvalid_i),
    .txm_tx_tready_o(txm_tx_tready_o),
    .pack_tx_tdata_i(pack_tx_tdata_i),
    .pack_tx_tlast_i(pack_tx_tlast_i),
    .pack_tx_frame_end_i(pack_tx_frame_end_i),
    .tx_tdata_o(tx_tdata_o),
    .tx_tlast_o(tx_tlast_o),
    .tx_tvalid_o(tx_tvalid_o),
    .tx_tready_i(tx_tready_i),
    .evt_enc_line_o(evt_enc_line_o),
    .evt_enc_frame_o(evt_enc_frame_o)
);
