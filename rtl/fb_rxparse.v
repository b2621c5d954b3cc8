`include "fb_bus.vh"

module fb_rxparse #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    input wire clk_i,
    input wire rst_ni,

    input wire dec_en_i,

    // receive stream
    input wire [127:0] rx_tdata_i,
    input wire rx_tlast_i,
    input wire rx_tvalid_i,
    output wire rx_tready_o,

    // committed packets, one head per lane
    output wire [LANES-1:0] rxp_pkt_valid_o,
    output wire [LANES*`FB_PKT_DESC_W-1:0] rxp_pkt_desc_o,
    input wire [LANES-1:0] dln_pkt_release_i,
    input wire [LANES-1:0] dln_rd_en_i,
    input wire [LANES*6-1:0] dln_rd_addr_i,
    output wire [LANES*128-1:0] rxp_rd_data_o,

    // decoder frame start and tag, the tags still held by the lanes, and their stops
    output wire dec_frame_start_o,
    output wire [`FB_DEC_TAG_W-1:0] dec_frame_tag_o,
    input wire [`FB_DEC_COPIES-1:0] dln_tag_hold_i,
    input wire [LANES-1:0] dln_stop_i,
    output wire evt_crc_err_o,
    output wire evt_hdr_err_o,
    output wire rx_near_valid_o,
    output wire [3:0] rx_near_o,
    output wire rxp_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_pkt.vh"
  `include "fb_dec.vh"

  localparam integer LANE_BITS = $clog2(LANES);
  localparam [3:0] LANES_FIELD = LANES[3:0];
  localparam [BITS_W-1:0] BITS_LOW = BITS_MIN[BITS_W-1:0];
  localparam [BITS_W-1:0] BITS_HIGH = MAX_BITS[BITS_W-1:0];
  localparam [WIDTH_W-1:0] SW_LOW = 13'd8;
  localparam [WIDTH_W-1:0] SW_HIGH = SW_MAX[WIDTH_W-1:0];
  localparam integer PRODUCT_W = WIDTH_W + BITS_W;

  localparam [1:0] ST_HEAD0 = 2'd0;
  localparam [1:0] ST_HEAD1 = 2'd1;
  localparam [1:0] ST_BODY = 2'd2;

  reg active_q;
  reg [1:0] state_q;
  wire accept;
  wire [CRC_W-1:0] crc_next;

  // packet state
  reg enabled_q;
  reg bad_q;
  reg [CRC_W-1:0] crc_q;
  reg [6:0] beat_q;
  reg [6:0] payload_beats_q;
  reg [2:0] stripe_q;
  reg [FRAME_W-1:0] frame_q;
  reg [LINE_W-1:0] line_q;
  reg [NEAR_W-1:0] near_q;
  reg raw_q;
  reg band_q;
  reg ctxrst_q;
  reg [PKT_LEN_W-1:0] length_q;
  reg [WIDTH_W-1:0] width_q;
  reg [HEIGHT_W-1:0] height_q;
  reg [BITS_W-1:0] bits_q;
  reg [THRESH_W-1:0] t1_q;
  reg [THRESH_W-1:0] t2_q;
  reg [THRESH_W-1:0] t3_q;
  reg [H1_P0_W-1:0] p0_q;
  reg [COMP_W-1:0] comp_q;
  reg [MODE_W-1:0] mode_q;

  // decoder frame tags
  wire [DEC_TAG_W-1:0] next_tag;
  wire [DEC_TAG_W-1:0] packet_tag;
  wire reuse_wait;

  // lanes
  wire [7:0] lane_full;
  wire lane_full_selected;
  wire [LANES-1:0] lane_write;
  wire [LANES-1:0] lane_commit;
  wire [PKT_DESC_W-1:0] desc;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // the stream waits only for a free half of a packet's lane, known after beat 0
  assign lane_full_selected = lane_full[stripe_q];
  assign rx_tready_o = active_q && !((state_q == ST_HEAD1) && enabled_q && !bad_q && lane_full_selected) &&
                       !reuse_wait;
  assign accept = rx_tvalid_i && rx_tready_o;

  // header beat 0 checks
  wire [2:0] beat0_stripe = rx_tdata_i[H0_STRIPE_LSB+:3];
  wire [PKT_LEN_W-1:0] beat0_length = rx_tdata_i[H0_LEN_LSB+:PKT_LEN_W];
  wire [H0_VERSION_W-1:0] beat0_version = rx_tdata_i[H0_VERSION_LSB+:H0_VERSION_W];
  wire [COMP_W-1:0] beat0_comp = rx_tdata_i[H0_COMP_LSB+:H0_COMP_W];
  wire [MODE_W-1:0] beat0_mode = rx_tdata_i[H0_MODE_LSB+:H0_MODE_W];
  wire beat0_stripe_ok;
  wire beat0_color;
  wire beat0_color_ok;
  wire beat0_ok = (rx_tdata_i[H0_SYNC_LSB+:H0_SYNC_W] == PKT_SYNC) &&
                  ((beat0_version == PKT_VERSION) || beat0_color_ok) && beat0_stripe_ok;

  // color packets in a color build only; the fields are reserved in a grayscale packet
  generate
    if (COLOR != 0) begin : g_color
      assign beat0_color = (beat0_version == PKT_VERSION_COLOR);
      assign beat0_color_ok = beat0_color && (beat0_comp <= 2'd2) &&
          ((beat0_mode == MODE_COMP3) || (beat0_mode == MODE_XFORM));
    end else begin : g_gray
      assign beat0_color = 1'b0;
      assign beat0_color_ok = 1'b0;
    end
  endgenerate

  generate
    if (LANES == 8) begin : g_all_stripes
      assign beat0_stripe_ok = 1'b1;
    end else begin : g_some_stripes
      assign beat0_stripe_ok = (beat0_stripe[2:LANE_BITS] == {(3 - LANE_BITS) {1'b0}});
    end
  endgenerate

  // header beat 1 checks
  wire [WIDTH_W-1:0] beat1_width = rx_tdata_i[H1_WIDTH_LSB+:WIDTH_W];
  wire [HEIGHT_W-1:0] beat1_height = rx_tdata_i[H1_HEIGHT_LSB+:HEIGHT_W];
  wire [BITS_W-1:0] beat1_bits = rx_tdata_i[H1_BITS_LSB+:BITS_W];
  wire [WIDTH_W-1:0] beat1_stripe_width = beat1_width >> LANE_BITS;
  wire [PRODUCT_W-1:0] beat1_raw_length = beat1_stripe_width * beat1_bits;
  wire beat1_ok = (beat1_bits >= BITS_LOW) && (beat1_bits <= BITS_HIGH) &&
                  (rx_tdata_i[H1_LANES_LSB+:H1_LANES_W] == LANES_FIELD) &&
                  (beat1_width[LANE_BITS+2:0] == {(LANE_BITS + 3) {1'b0}}) &&
                  (beat1_stripe_width >= SW_LOW) && (beat1_stripe_width <= SW_HIGH) &&
                  (line_q < beat1_height) &&
                  ({{(PRODUCT_W - PKT_LEN_W) {1'b0}}, length_q} <= beat1_raw_length) &&
                  (!raw_q || ({{(PRODUCT_W - PKT_LEN_W) {1'b0}}, length_q} == beat1_raw_length));

  // beat classes in the body
  wire in_body = (state_q == ST_BODY);
  wire payload_beat = in_body && (beat_q < payload_beats_q);
  wire trailer_beat = in_body && !payload_beat;
  wire crc_match = (rx_tdata_i[TR_CRC_LSB+:CRC_W] == (crc_q ^ CRC_XOR_OUT));

  // packet end and its outcome
  wire finish = accept && rx_tlast_i;
  wire packet_enabled = (state_q == ST_HEAD0) ? dec_en_i : enabled_q;
  wire good_end = finish && trailer_beat && !bad_q;
  wire commit = good_end && enabled_q && crc_match;
  wire header_error = finish && packet_enabled && (!in_body || bad_q || payload_beat);
  wire crc_error = good_end && enabled_q && !crc_match;

  // every packet starts from the initial value, however the last one ended
  wire [CRC_W-1:0] crc_seed = (state_q == ST_HEAD0) ? CRC_INIT : crc_q;

  fb_crc32 u_crc (
      .crc_i (crc_seed),
      .data_i(rx_tdata_i),
      .crc_o (crc_next)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_HEAD0;
      enabled_q <= 1'b0;
      bad_q <= 1'b0;
      crc_q <= CRC_INIT;
      beat_q <= 7'd0;
    end else if (accept) begin
      case (state_q)
        ST_HEAD0: begin
          enabled_q <= dec_en_i;
          bad_q <= !beat0_ok;
          crc_q <= crc_next;
          beat_q <= 7'd0;
          state_q <= rx_tlast_i ? ST_HEAD0 : ST_HEAD1;
        end
        ST_HEAD1: begin
          bad_q   <= bad_q || !beat1_ok;
          crc_q   <= crc_next;
          state_q <= rx_tlast_i ? ST_HEAD0 : ST_BODY;
        end
        default: begin
          if (payload_beat) begin
            crc_q  <= crc_next;
            beat_q <= beat_q + 7'd1;
          end else begin
            // a trailer without tlast: the packet is longer than its length
            bad_q <= 1'b1;
          end
          if (rx_tlast_i) begin
            state_q <= ST_HEAD0;
          end
        end
      endcase
    end
  end

  // header fields
  always @(posedge clk_i) begin
    if (accept && (state_q == ST_HEAD0)) begin
      stripe_q <= beat0_stripe;
      frame_q <= rx_tdata_i[H0_FRAME_LSB+:FRAME_W];
      line_q <= rx_tdata_i[H0_LINE_LSB+:LINE_W];
      near_q <= rx_tdata_i[H0_NEAR_LSB+:NEAR_W];
      raw_q <= rx_tdata_i[H0_RAW_BIT];
      band_q <= rx_tdata_i[H0_BAND_BIT];
      ctxrst_q <= rx_tdata_i[H0_CTXRST_BIT];
      comp_q <= beat0_color ? beat0_comp : {COMP_W{1'b0}};
      mode_q <= beat0_color ? beat0_mode : MODE_GRAY;
      length_q <= beat0_length;
      payload_beats_q <= {1'b0, beat0_length[PKT_LEN_W-1:7]} + {6'd0, |beat0_length[6:0]};
    end
    if (accept && (state_q == ST_HEAD1)) begin
      width_q <= beat1_width;
      height_q <= beat1_height;
      bits_q <= beat1_bits;
      t1_q <= rx_tdata_i[H1_T1_LSB+:THRESH_W];
      t2_q <= rx_tdata_i[H1_T2_LSB+:THRESH_W];
      t3_q <= rx_tdata_i[H1_T3_LSB+:THRESH_W];
      p0_q <= rx_tdata_i[H1_P0_LSB+:H1_P0_W];
    end
  end

  assign desc[PD_FRAME_LSB+:FRAME_W] = frame_q;
  assign desc[PD_LINE_LSB+:LINE_W] = line_q;
  assign desc[PD_NEAR_LSB+:NEAR_W] = near_q;
  assign desc[PD_RAW_BIT] = raw_q;
  assign desc[PD_BAND_BIT] = band_q;
  assign desc[PD_CTXRST_BIT] = ctxrst_q;
  assign desc[PD_LEN_LSB+:PKT_LEN_W] = length_q;
  assign desc[PD_WIDTH_LSB+:WIDTH_W] = width_q;
  assign desc[PD_HEIGHT_LSB+:HEIGHT_W] = height_q;
  assign desc[PD_BITS_LSB+:BITS_W] = bits_q;
  assign desc[PD_T1_LSB+:THRESH_W] = t1_q;
  assign desc[PD_T2_LSB+:THRESH_W] = t2_q;
  assign desc[PD_T3_LSB+:THRESH_W] = t3_q;
  assign desc[PD_P0_LSB+:H1_P0_W] = p0_q;
  assign desc[PD_COMP_LSB+:COMP_W] = comp_q;
  assign desc[PD_MODE_LSB+:MODE_W] = mode_q;
  assign desc[PD_TAG_LSB+:DEC_TAG_W] = packet_tag;

  // lane stores
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_write[lane] = accept && payload_beat && enabled_q && !bad_q && (stripe_q == lane);
      assign lane_commit[lane] = commit && (stripe_q == lane);

      fb_rxparse_lane u_lane (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .fill_write_i(lane_write[lane]),
          .fill_addr_i(beat_q[PKT_BEAT_ADDR_W-1:0]),
          .fill_data_i(rx_tdata_i),
          .commit_i(lane_commit[lane]),
          .commit_desc_i(desc),
          .full_o(lane_full[lane]),
          .pkt_valid_o(rxp_pkt_valid_o[lane]),
          .pkt_desc_o(rxp_pkt_desc_o[lane*PKT_DESC_W+:PKT_DESC_W]),
          .release_i(dln_pkt_release_i[lane]),
          .rd_en_i(dln_rd_en_i[lane]),
          .rd_addr_i(dln_rd_addr_i[lane*PKT_BEAT_ADDR_W+:PKT_BEAT_ADDR_W]),
          .rd_data_o(rxp_rd_data_o[lane*BEAT_W+:BEAT_W])
      );
    end
    for (lane = LANES; lane < 8; lane = lane + 1) begin : g_absent
      assign lane_full[lane] = 1'b0;
    end
  endgenerate

  // decoder frame start: a new frame number, geometry or mode, a component-line at or before the
  // last one of its lane in coding order, or a lane that has forgotten its frame at a stop
  reg [LANES-1:0] no_frame_q;
  reg [FRAME_W-1:0] last_frame_q;
  reg [WIDTH_W-1:0] last_width_q;
  reg [HEIGHT_W-1:0] last_height_q;
  reg [BITS_W-1:0] last_bits_q;
  reg [MODE_W-1:0] last_mode_q;
  reg [LANES-1:0] line_seen_q;
  reg [LANES*LINE_W-1:0] last_line_q;
  reg [LANES*COMP_W-1:0] last_comp_q;
  reg frame_start_q;
  reg [DEC_TAG_W-1:0] tag_q;
  reg [DEC_COPIES-1:0] tag_hold_q;
  reg crc_error_q;
  reg header_error_q;
  reg near_valid_q;
  reg [NEAR_W-1:0] near_out_q;

  // the stripe index has exactly as many values as there are lanes, and one lane needs none
  wire lane_no_frame;
  wire lane_line_seen;
  wire [LINE_W-1:0] lane_last_line;
  wire [COMP_W-1:0] lane_last_comp;
  wire [LANES*LINE_W-1:0] last_line_next;
  wire [LANES*COMP_W-1:0] last_comp_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_last_line_next
      assign last_line_next[lane*LINE_W+:LINE_W] = lane_commit[lane] ? line_q :
          last_line_q[lane*LINE_W+:LINE_W];
      assign last_comp_next[lane*COMP_W+:COMP_W] = lane_commit[lane] ? comp_q :
          last_comp_q[lane*COMP_W+:COMP_W];
    end
  endgenerate

  generate
    if (LANES > 1) begin : g_last_line
      assign lane_no_frame = no_frame_q[stripe_q[LANE_BITS-1:0]];
      assign lane_line_seen = line_seen_q[stripe_q[LANE_BITS-1:0]];
      assign lane_last_line = last_line_q[stripe_q[LANE_BITS-1:0]*LINE_W+:LINE_W];
      assign lane_last_comp = last_comp_q[stripe_q[LANE_BITS-1:0]*COMP_W+:COMP_W];
    end else begin : g_last_line_one
      assign lane_no_frame = no_frame_q[0];
      assign lane_line_seen = line_seen_q[0];
      assign lane_last_line = last_line_q;
      assign lane_last_comp = last_comp_q;
    end
  endgenerate

  // the tests are made as header beat 1 is taken, so that the wait below starts from a register
  reg new_frame_q;
  wire new_geometry = (beat1_width != last_width_q) || (beat1_height != last_height_q) ||
                      (beat1_bits != last_bits_q) || (mode_q != last_mode_q);
  wire new_frame_head = (frame_q != last_frame_q) || new_geometry ||
                        (lane_line_seen && ({line_q, comp_q} <= {lane_last_line, lane_last_comp}));
  wire new_frame = lane_no_frame || new_frame_q;
  wire frame_start = commit && new_frame;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_frame_q <= 1'b0;
    end else if (accept && (state_q == ST_HEAD1)) begin
      new_frame_q <= new_frame_head;
    end
  end

  // a start that retakes a tag overwrites that frame's destination copy, so it waits while the tag is held
  assign next_tag = tag_q + 1'b1;
  assign packet_tag = new_frame ? next_tag : tag_q;

  assign reuse_wait = in_body && !payload_beat && enabled_q && !bad_q && new_frame && tag_hold_q[next_tag];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_frame_q <= {LANES{1'b1}};
      last_frame_q <= {FRAME_W{1'b0}};
      last_width_q <= {WIDTH_W{1'b0}};
      last_height_q <= {HEIGHT_W{1'b0}};
      last_bits_q <= {BITS_W{1'b0}};
      last_mode_q <= MODE_GRAY;
      line_seen_q <= {LANES{1'b0}};
      last_line_q <= {(LANES * LINE_W) {1'b0}};
      last_comp_q <= {(LANES * COMP_W) {1'b0}};
      frame_start_q <= 1'b0;
      tag_q <= {DEC_TAG_W{1'b0}};
      tag_hold_q <= {DEC_COPIES{1'b0}};
      crc_error_q <= 1'b0;
      header_error_q <= 1'b0;
      near_valid_q <= 1'b0;
      near_out_q <= {NEAR_W{1'b0}};
    end else begin
      frame_start_q <= frame_start;
      tag_q <= commit ? packet_tag : tag_q;
      tag_hold_q <= dln_tag_hold_i;
      crc_error_q <= crc_error;
      header_error_q <= header_error;
      near_valid_q <= commit;
      near_out_q <= commit ? near_q : near_out_q;
      // a stop in the same cycle as a frame start still counts
      no_frame_q <= (frame_start ? {LANES{1'b0}} : no_frame_q) | dln_stop_i;
      if (commit) begin
        last_frame_q  <= frame_q;
        last_width_q  <= width_q;
        last_height_q <= height_q;
        last_bits_q   <= bits_q;
        last_mode_q   <= mode_q;
        line_seen_q   <= new_frame ? lane_commit : (line_seen_q | lane_commit);
        last_line_q   <= last_line_next;
        last_comp_q   <= last_comp_next;
      end
    end
  end

  assign dec_frame_start_o = frame_start_q;
  assign dec_frame_tag_o = tag_q;
  assign evt_crc_err_o = crc_error_q;
  assign evt_hdr_err_o = header_error_q;
  assign rx_near_valid_o = near_valid_q;
  assign rx_near_o = near_out_q;
  assign rxp_busy_o = (state_q != ST_HEAD0) || (|rxp_pkt_valid_o);

endmodule
