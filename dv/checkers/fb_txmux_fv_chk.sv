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

  // packet order read from header beat 0: all lanes of a round carry one (frame, line, component),
  // and a round follows the last in coding order, or starts line 0 after a frame end
  logic round_known;
  logic round_end;
  logic [15:0] round_frame;
  logic [11:0] round_line;
  logic [1:0] round_comp;
  logic [1:0] round_mode;
  logic packet_head;
  logic header_color;
  logic [15:0] header_frame;
  logic [11:0] header_line;
  logic [2:0] header_stripe;
  logic [1:0] header_comp;
  logic [1:0] header_mode;
  logic [11:0] next_line;
  logic [1:0] next_comp;
  logic header_in_order;

  assign packet_head   = out_take && !packet_open && tx_tdata_o[15:0] == 16'hFB5A;
  assign header_color  = tx_tdata_o[19:16] == 4'd2;
  assign header_frame  = tx_tdata_o[39:24];
  assign header_line   = tx_tdata_o[51:40];
  assign header_stripe = tx_tdata_o[54:52];
  assign header_comp   = header_color ? tx_tdata_o[59:58] : 2'd0;
  assign header_mode   = header_color ? tx_tdata_o[61:60] : 2'd0;

  always_comb begin
    if (round_mode != 2'd0 && round_comp != 2'd2) begin
      next_line = round_line;
      next_comp = round_comp + 2'd1;
    end else begin
      next_line = round_line + 12'd1;
      next_comp = 2'd0;
    end
    if (out_lane != '0) begin
      header_in_order = header_frame == round_frame && header_line == round_line &&
          header_comp == round_comp && header_mode == round_mode;
    end else if (!round_known) begin
      header_in_order = 1'b1;
    end else if (round_end) begin
      header_in_order = header_line == 12'd0 && header_comp == 2'd0;
    end else begin
      header_in_order = header_frame == round_frame && header_mode == round_mode &&
          header_line == next_line && header_comp == next_comp;
    end
    header_in_order = header_in_order && int'(header_stripe) == int'(out_lane);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_known <= 1'b0;
      round_end   <= 1'b0;
      round_frame <= '0;
      round_line  <= '0;
      round_comp  <= '0;
      round_mode  <= '0;
    end else begin
      if (packet_head && out_lane == '0) begin
        round_known <= 1'b1;
        round_end   <= 1'b0;
        round_frame <= header_frame;
        round_line  <= header_line;
        round_comp  <= header_comp;
        round_mode  <= header_mode;
      end
      if (out_frame) round_end <= 1'b1;
    end
  end

  a_packet_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_head |-> header_in_order)
  else
    $error(
        "txmux: packet line %0d component %0d stripe %0d out of order",
        $sampled(
            header_line
        ),
        $sampled(
            header_comp
        ),
        $sampled(
            header_stripe
        )
    );

  // a frame ends with the last component of a line
  a_frame_end_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_frame |-> round_comp == ((round_mode != 2'd0) ? 2'd2 : 2'd0))
  else $error("txmux: frame end after component %0d", $sampled(round_comp));

  c_color_round :
  cover property (@(posedge clk_i) disable iff (!rst_ni) packet_head && header_color && header_comp == 2'd2 &&
                  out_lane == LANE_W'(LANES - 1));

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
