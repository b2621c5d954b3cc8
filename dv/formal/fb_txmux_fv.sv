module fb_txmux_fv #(
    parameter int LANES = 2,
    parameter int BEATS_MAX = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [LANES-1:0] source_valid_i,
    input logic [LANES-1:0] source_last_i,
    input logic [LANES-1:0] source_frame_end_i,
    input logic [(1<<3)-1:0] line_color_i,
    input logic tx_tready_i
);

  localparam int BEAT_W = 128;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int INDEX_W = 3;
  localparam int LINE_W = 3;
  localparam int LINES = 1 << LINE_W;
  localparam int COMP_W = 2;
  localparam int POS_W = LINE_W + COMP_W;

  // which lines are color lines, fixed from reset on; the lanes agree on it as they share a frame
  logic [LINES-1:0] line_color;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) line_color <= line_color_i;
  end

  // a lane's packets in coding order: a grayscale line is one packet, a color line three, component
  // 0, 1 and 2; a position is {line, component}
  function automatic logic [POS_W-1:0] next_pos(input logic [POS_W-1:0] pos);
    logic [LINE_W-1:0] line;
    logic [COMP_W-1:0] comp;
    line = pos[COMP_W+:LINE_W];
    comp = pos[0+:COMP_W];
    if (line_color[line] && comp != 2'd2) return {line, comp + 2'd1};
    return {line + 1'b1, 2'd0};
  endfunction

  function automatic logic pos_ok(input logic [POS_W-1:0] pos);
    return pos[0+:COMP_W] == 2'd0 || (line_color[pos[COMP_W+:LINE_W]] && pos[0+:COMP_W] <= 2'd2);
  endfunction

  // the last component of its line
  function automatic logic pos_line_end(input logic [POS_W-1:0] pos);
    return pos[0+:COMP_W] == (line_color[pos[COMP_W+:LINE_W]] ? 2'd2 : 2'd0);
  endfunction

  // a beat carries its own tag: beat index, lane, line, component, its last flag and its frame end flag
  function automatic logic [BEAT_W-1:0] tag(
      input logic [POS_W-1:0] pos, input logic [LANE_W-1:0] lane, input logic [INDEX_W-1:0] index,
      input logic last, input logic frame_end);
    logic [BEAT_W-1:0] value;
    value = '0;
    value[0+:INDEX_W] = index;
    value[8+:LANE_W] = lane;
    value[16+:LINE_W] = pos[COMP_W+:LINE_W];
    value[24] = last;
    value[25] = frame_end;
    value[28+:COMP_W] = pos[0+:COMP_W];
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

  // lane sources: packets of 1 to BEATS_MAX beats in coding order, each lane on its own
  logic [POS_W-1:0] source_pos[LANES];
  logic [INDEX_W-1:0] source_index[LANES];
  logic [LANES-1:0] held_valid;
  logic [LANES-1:0] held_last;
  logic [LANES-1:0] held_frame_end;
  logic [LANES-1:0] source_take;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_source
    assign pack_tx_tdata[lane*BEAT_W+:BEAT_W] = tag(
        source_pos[lane],
        LANE_W'(lane),
        source_index[lane],
        source_last_i[lane],
        source_frame_end_i[lane]
    );
    assign source_take[lane] = source_valid_i[lane] && txm_tx_tready_o[lane];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        source_pos[lane] <= '0;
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
          if (source_last_i[lane]) source_pos[lane] <= next_pos(source_pos[lane]);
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
        // a frame ends with the last component of a line
        if (source_frame_end_i[lane]) assume (pos_line_end(source_pos[lane]));
      end
    end
  end

  // the next beat each side expects
  logic [POS_W-1:0] in_pos;
  logic [LANE_W-1:0] in_lane;
  logic [POS_W-1:0] out_pos;
  logic [LANE_W-1:0] out_lane;
  logic [INDEX_W-1:0] out_index;
  logic out_take;

  assign out_take = tx_tvalid_o && tx_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pos    <= '0;
      in_lane   <= '0;
      out_pos   <= '0;
      out_lane  <= '0;
      out_index <= '0;
    end else begin
      if (source_take[in_lane] && source_last_i[in_lane]) begin
        in_lane <= (in_lane == LANE_W'(LANES - 1)) ? '0 : in_lane + 1'b1;
        if (in_lane == LANE_W'(LANES - 1)) in_pos <= next_pos(in_pos);
      end
      if (out_take) begin
        out_index <= tx_tlast_o ? '0 : out_index + 1'b1;
        if (tx_tlast_o) begin
          out_lane <= (out_lane == LANE_W'(LANES - 1)) ? '0 : out_lane + 1'b1;
          if (out_lane == LANE_W'(LANES - 1)) out_pos <= next_pos(out_pos);
        end
      end
    end
  end

  logic [BEAT_W-1:0] expected;
  assign expected = tag(out_pos, out_lane, out_index, tx_tlast_o, tx_tdata_o[25]);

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
      // every beat leaves once, in the order line, component, lane, with its own last flag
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
      // frame event after the last beat of the last lane's packet that ends a frame, which is the
      // last component of its line
      assert (evt_enc_frame_o == out_frame_event);
      if (out_take && tx_tlast_o && tx_tdata_o[25]) assert (pos_line_end(out_pos));
    end
  end

  // reachability: two whole lines out, a stall inside a packet, a lane waiting its turn, a frame end
  always @(*) begin
    if (rst_ni) begin
      cover (out_take && tx_tlast_o && out_lane == LANE_W'(LANES - 1) && out_pos[COMP_W+:LINE_W] == LINE_W'(1));
      cover (out_take && tx_tlast_o && out_lane == LANE_W'(LANES - 1) && out_pos[0+:COMP_W] == 2'd2 &&
             tx_tdata_o[25]);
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
        assert (source_pos[lane] == ((LANE_W'(lane) < in_lane) ? next_pos(in_pos) : in_pos));
      end
      assert (pos_ok(in_pos) && pos_ok(out_pos));
      assert (out_index < INDEX_W'(BEATS_MAX));
      assert (in_lane <= LANE_W'(LANES - 1) && out_lane <= LANE_W'(LANES - 1));
      assert (u_dut.lane_q == in_lane && u_dut.active_q == !after_reset);
      if (tx_tvalid_o) begin
        assert (u_dut.out_frame_end_q == (tx_tlast_o && tx_tdata_o[25] && out_lane == LANE_W'(LANES - 1)));
      end
      if (!tx_tvalid_o) begin
        assert (in_pos == out_pos && in_lane == out_lane && in_index == out_index);
        assert (packet_open == (out_index != '0));
      end else begin
        assert (tx_tdata_o == expected);
        assert (packet_open == (out_index != '0));
        if (tx_tdata_o[25]) assert (pos_line_end(out_pos));
        if (tx_tlast_o) begin
          assert (in_index == '0);
          assert (in_lane == ((out_lane == LANE_W'(LANES - 1)) ? '0 : out_lane + 1'b1));
          assert (in_pos == ((out_lane == LANE_W'(LANES - 1)) ? next_pos(out_pos) : out_pos));
        end else begin
          assert (in_pos == out_pos && in_lane == out_lane && in_index == out_index + 1'b1);
        end
      end
    end
  end

endmodule
