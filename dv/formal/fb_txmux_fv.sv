module fb_txmux_fv #(
    parameter int LANES = 2,
    parameter int BEATS_MAX = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [LANES-1:0] source_valid_i,
    input logic [LANES-1:0] source_last_i,
    input logic [LANES-1:0] source_frame_end_i,
    input logic tx_tready_i
);

  localparam int BEAT_W = 128;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int INDEX_W = 3;
  localparam int LINE_W = 3;

  // a beat carries its own tag: beat index, lane, line, its last flag and its frame end flag
  function automatic logic [BEAT_W-1:0] tag(
      input logic [LINE_W-1:0] line, input logic [LANE_W-1:0] lane, input logic [INDEX_W-1:0] index,
      input logic last, input logic frame_end);
    logic [BEAT_W-1:0] value;
    value = '0;
    value[0+:INDEX_W] = index;
    value[8+:LANE_W] = lane;
    value[16+:LINE_W] = line;
    value[24] = last;
    value[25] = frame_end;
    return value;
  endfunction

  logic [LANES-1:0] txm_tx_tready_o;
  logic [LANES*BEAT_W-1:0] pack_tx_tdata;
  logic [BEAT_W-1:0] tx_tdata_o;
  logic tx_tlast_o;
  logic tx_tvalid_o;
  logic evt_enc_line_o;
  logic evt_enc_frame_o;
  logic txm_busy_o;

  fb_txmux #(
      .LANES(LANES),
      .MAX_BITS(8)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pack_tx_tvalid_i(source_valid_i),
      .txm_tx_tready_o(txm_tx_tready_o),
      .pack_tx_tdata_i(pack_tx_tdata),
      .pack_tx_tlast_i(source_last_i),
      .pack_tx_frame_end_i(source_frame_end_i),
      .tx_tdata_o(tx_tdata_o),
      .tx_tlast_o(tx_tlast_o),
      .tx_tvalid_o(tx_tvalid_o),
      .tx_tready_i(tx_tready_i),
      .evt_enc_line_o(evt_enc_line_o),
      .evt_enc_frame_o(evt_enc_frame_o),
      .txm_busy_o(txm_busy_o)
  );

  logic first_cycle = 1'b1;
  logic after_reset;
  always @(posedge clk_i) first_cycle <= 1'b0;
  always @(*) if (first_cycle) assume (!rst_ni);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // lane sources: packets of 1 to BEATS_MAX beats, lines 0, 1, 2 ... in their own order
  logic [LINE_W-1:0] source_line[LANES];
  logic [INDEX_W-1:0] source_index[LANES];
  logic [LANES-1:0] held_valid;
  logic [LANES-1:0] held_last;
  logic [LANES-1:0] held_frame_end;
  logic [LANES-1:0] source_take;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_source
    assign pack_tx_tdata[lane*BEAT_W+:BEAT_W] = tag(
        source_line[lane],
        LANE_W'(lane),
        source_index[lane],
        source_last_i[lane],
        source_frame_end_i[lane]
    );
    assign source_take[lane] = source_valid_i[lane] && txm_tx_tready_o[lane];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        source_line[lane] <= '0;
        source_index[lane] <= '0;
        held_valid[lane] <= 1'b0;
        held_last[lane] <= 1'b0;
        held_frame_end[lane] <= 1'b0;
      end else begin
        held_frame_end[lane] <= source_frame_end_i[lane];
        held_valid[lane] <= source_valid_i[lane] && !txm_tx_tready_o[lane];
        held_last[lane] <= source_last_i[lane];
        if (source_take[lane]) begin
          source_index[lane] <= source_last_i[lane] ? '0 : source_index[lane] + 1'b1;
          if (source_last_i[lane]) source_line[lane] <= source_line[lane] + 1'b1;
        end
      end
    end

    // stream rules, and a started packet is offered without gaps as the packer keeps it whole
    always @(*) begin
      if (rst_ni) begin
        if (held_valid[lane])
          assume (source_valid_i[lane] && source_last_i[lane] == held_last[lane] &&
                  source_frame_end_i[lane] == held_frame_end[lane]);
        if (source_index[lane] != '0) assume (source_valid_i[lane]);
        if (source_index[lane] == INDEX_W'(BEATS_MAX - 1)) assume (source_last_i[lane]);
      end
    end
  end

  // the next beat each side expects
  logic [LINE_W-1:0] in_line;
  logic [LANE_W-1:0] in_lane;
  logic [LINE_W-1:0] out_line;
  logic [LANE_W-1:0] out_lane;
  logic [INDEX_W-1:0] out_index;
  logic out_take;

  assign out_take = tx_tvalid_o && tx_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_line   <= '0;
      in_lane   <= '0;
      out_line  <= '0;
      out_lane  <= '0;
      out_index <= '0;
    end else begin
      if (source_take[in_lane] && source_last_i[in_lane]) begin
        in_lane <= (in_lane == LANE_W'(LANES - 1)) ? '0 : in_lane + 1'b1;
        if (in_lane == LANE_W'(LANES - 1)) in_line <= in_line + 1'b1;
      end
      if (out_take) begin
        out_index <= tx_tlast_o ? '0 : out_index + 1'b1;
        if (tx_tlast_o) begin
          out_lane <= (out_lane == LANE_W'(LANES - 1)) ? '0 : out_lane + 1'b1;
          if (out_lane == LANE_W'(LANES - 1)) out_line <= out_line + 1'b1;
        end
      end
    end
  end

  logic [BEAT_W-1:0] expected;
  assign expected = tag(out_line, out_lane, out_index, tx_tlast_o, tx_tdata_o[25]);

  // transmit port history
  logic held_tx;
  logic [BEAT_W-1:0] held_data;
  logic held_tlast;
  logic packet_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_tx <= 1'b0;
      packet_open <= 1'b0;
      held_data <= '0;
      held_tlast <= 1'b0;
    end else begin
      held_tx <= tx_tvalid_o && !tx_tready_i;
      held_data <= tx_tdata_o;
      held_tlast <= tx_tlast_o;
      if (out_take) packet_open <= !tx_tlast_o;
    end
  end

  logic out_line_event;
  logic out_frame_event;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_line_event  <= 1'b0;
      out_frame_event <= 1'b0;
    end else begin
      out_line_event <= out_take && tx_tlast_o;
      out_frame_event <= out_take && tx_tlast_o && tx_tdata_o[25] && out_lane == LANE_W'(LANES - 1);
    end
  end

  always @(*) begin
    if (rst_ni) begin
      // every beat leaves once, in line order then lane order, with its own last flag
      if (out_take) assert (tx_tdata_o == expected);
      // only the lane in turn is offered ready
      assert ((txm_tx_tready_o & ~(LANES'(1) << in_lane)) == '0);
      // held under backpressure
      if (held_tx) assert (tx_tvalid_o && tx_tdata_o == held_data && tx_tlast_o == held_tlast);
      // no gap inside a packet
      if (packet_open) assert (tx_tvalid_o);
      // progress: a ready link takes the beat in turn in the same cycle
      if (!after_reset && tx_tready_i && source_valid_i[in_lane]) assert (txm_tx_tready_o[in_lane]);
      // line event one cycle after a last beat leaves
      assert (evt_enc_line_o == out_line_event);
      // frame event after the last beat of the last lane's packet that ends a frame
      assert (evt_enc_frame_o == out_frame_event);
    end
  end

  // reachability: two whole lines out, a stall inside a packet, a lane waiting its turn, a frame end
  always @(*) begin
    if (rst_ni) begin
      cover (out_take && tx_tlast_o && out_lane == LANE_W'(LANES - 1) && out_line == LINE_W'(1));
      cover (held_tx && packet_open);
      cover (source_valid_i != '0 && !source_valid_i[in_lane] && tx_tready_i);
      cover (evt_enc_frame_o);
    end
  end

  // inductive strengthening: at most one beat sits between the two trackers
  logic [INDEX_W-1:0] in_index;
  assign in_index = source_index[in_lane];

  always @(*) begin
    if (rst_ni) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assert (source_index[lane] < INDEX_W'(BEATS_MAX));
        if (lane != in_lane) assert (source_index[lane] == '0);
        assert (source_line[lane] == ((LANE_W'(lane) < in_lane) ? in_line + 1'b1 : in_line));
      end
      assert (out_index < INDEX_W'(BEATS_MAX));
      assert (in_lane <= LANE_W'(LANES - 1) && out_lane <= LANE_W'(LANES - 1));
      assert (u_dut.lane_q == in_lane && u_dut.active_q == !after_reset);
      if (tx_tvalid_o) begin
        assert (u_dut.out_frame_end_q == (tx_tlast_o && tx_tdata_o[25] && out_lane == LANE_W'(LANES - 1)));
      end
      if (!tx_tvalid_o) begin
        assert (in_line == out_line && in_lane == out_lane && in_index == out_index);
        assert (packet_open == (out_index != '0));
      end else begin
        assert (tx_tdata_o == expected);
        assert (packet_open == (out_index != '0));
        if (tx_tlast_o) begin
          assert (in_index == '0);
          assert (in_lane == ((out_lane == LANE_W'(LANES - 1)) ? '0 : out_lane + 1'b1));
          assert (in_line == ((out_lane == LANE_W'(LANES - 1)) ? out_line + 1'b1 : out_line));
        end else begin
          assert (in_line == out_line && in_lane == out_lane && in_index == out_index + 1'b1);
        end
      end
    end
  end

endmodule
