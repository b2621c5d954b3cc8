module fb_rxparse_chk #(
    parameter int LANES  = 8,
    parameter int DESC_W = 148,
    parameter int COLOR  = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [127:0] rx_tdata_i,
    input logic rx_tlast_i,
    input logic rx_tvalid_i,
    input logic rx_tready_o,
    input logic [LANES-1:0] rxp_pkt_valid_o,
    input logic [LANES*DESC_W-1:0] rxp_pkt_desc_o,
    input logic [LANES-1:0] dln_pkt_release_i,
    input logic [LANES-1:0] dln_rd_en_i,
    input logic [LANES-1:0] lane_commit,
    input logic [DESC_W-1:0] desc,
    input logic [LANES-1:0] lane_full,
    input logic reuse_wait,
    input logic dec_frame_start_o,
    input logic [1:0] dec_frame_tag_o,
    input logic [3:0] dln_tag_hold_i,
    input logic [LANES-1:0] dln_stop_i,
    input logic evt_crc_err_o,
    input logic evt_hdr_err_o,
    input logic rxp_busy_o
);

  `include "fb_defs.vh"
  `include "fb_pkt.vh"

  logic accept;
  assign accept = rx_tvalid_i && rx_tready_o;

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // stream handshake
  a_not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !rx_tready_o);

  a_source_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_tvalid_i && !rx_tready_o |=> rx_tvalid_i && $stable(
      rx_tdata_i
  ) && $stable(
      rx_tlast_i
  ));

  a_commit_at_tlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |lane_commit |-> accept && rx_tlast_i);

  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_commit));

  // a lane acts on a stop only with the receive side quiet, so never as a packet is committed
  a_stop_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |dln_stop_i |-> !rxp_busy_o);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(evt_crc_err_o && evt_hdr_err_o));

  // an independent CRC over the packet, and the beat count that its length implies
  logic [31:0] crc;
  int beat;
  int payload_beats;
  logic header_sync;
  logic [3:0] header_version;
  logic [1:0] header_comp;
  logic [1:0] header_mode;

  function automatic logic [31:0] crc_beat(input logic [31:0] value, input logic [127:0] data);
    for (int i = 0; i < 128; i++) begin
      value = (value[0] ^ data[i]) ? ((value >> 1) ^ 32'hEDB88320) : (value >> 1);
    end
    return value;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc <= 32'hFFFFFFFF;
      beat <= 0;
      payload_beats <= 0;
      header_sync <= 1'b0;
      header_version <= 4'd0;
      header_comp <= 2'd0;
      header_mode <= 2'd0;
    end else if (accept) begin
      if (|lane_commit) begin
        if (rx_tdata_i[31:0] !== ~crc) $error("%m: committed a packet with a bad CRC");
        if (beat != payload_beats + 2) $error("%m: committed a packet of the wrong length");
        if (!header_sync) $error("%m: committed a packet without its sync word");
        // version 1 in every build, version 2 with COMP 0 to 2 and MODE 1 or 2 in a color build
        if (header_version == 4'd2) begin
          if (COLOR == 0) $error("%m: committed a color packet in a grayscale build");
          if (header_comp > 2'd2 || header_mode == 2'd0 || header_mode == 2'd3)
            $error("%m: committed a color packet with COMP %0d MODE %0d", header_comp, header_mode);
          if (desc[PD_COMP_LSB+:2] !== header_comp || desc[PD_MODE_LSB+:2] !== header_mode)
            $error("%m: descriptor COMP and MODE differ from the color header");
        end else begin
          if (header_version != 4'd1)
            $error("%m: committed a packet of version %0d", header_version);
          if (desc[PD_COMP_LSB+:2] !== 2'd0 || desc[PD_MODE_LSB+:2] !== 2'd0)
            $error("%m: grayscale packet with a descriptor COMP or MODE");
        end
      end
      if (beat == 0) begin
        payload_beats <= (rx_tdata_i[76:64] + 127) / 128;
        header_sync <= (rx_tdata_i[15:0] == 16'hFB5A);
        header_version <= rx_tdata_i[19:16];
        header_comp <= rx_tdata_i[59:58];
        header_mode <= rx_tdata_i[61:60];
      end
      crc  <= rx_tlast_i ? 32'hFFFFFFFF : crc_beat(crc, rx_tdata_i);
      beat <= rx_tlast_i ? 0 : beat + 1;
    end
  end

  // the stream waits after beat 0 for a lane without a free half, or at the last beat of a decoder frame
  // start whose tag is still in use
  logic [2:0] stripe;

  always @(posedge clk_i) begin
    if (accept && beat == 0) stripe <= rx_tdata_i[54:52];
  end

  a_ready_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !rx_tready_o |-> (beat == 1 && stripe < LANES && lane_full[stripe]) ||
      (beat == payload_beats + 2 && reuse_wait));

  // a frame start takes the tag after the last one, and never one that a lane held two cycles before
  logic [1:0] last_tag = 2'd0;
  always @(posedge clk_i) if (!rst_ni) last_tag <= 2'd0; else if (dec_frame_start_o) last_tag <= dec_frame_tag_o;

  a_tag_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_frame_start_o |-> dec_frame_tag_o == 2'(last_tag + 1));

  logic [3:0] hold_1;
  logic [3:0] hold_2;
  always @(posedge clk_i) begin
    hold_1 <= dln_tag_hold_i;
    hold_2 <= hold_1;
  end

  a_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni, 2) && dec_frame_start_o |-> !hold_2[dec_frame_tag_o]);

  c_reuse_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reuse_wait && rx_tvalid_i);

  // lane side
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_release_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dln_pkt_release_i[lane] |-> rxp_pkt_valid_o[lane]);

    a_read_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dln_rd_en_i[lane] |-> rxp_pkt_valid_o[lane]);

    a_desc_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rxp_pkt_valid_o[lane] && !dln_pkt_release_i[lane] |=>
        rxp_pkt_valid_o[lane] && $stable(
        rxp_pkt_desc_o[lane*DESC_W+:DESC_W]
    ));

    a_no_commit_when_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_commit[lane] |-> !lane_full[lane]);

    c_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) lane_full[lane] && rx_tvalid_i && !rx_tready_o);
  end

  // the receive port waits only after header beat 0, for a lane with both halves in use
  logic live;
  logic [2:0] stripe_seen;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live <= 1'b0;
      stripe_seen <= 3'd0;
    end else begin
      live <= 1'b1;
      if (accept && (beat == 0)) stripe_seen <= rx_tdata_i[54:52];
    end
  end

  a_ready_falls_for_full_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live && !rx_tready_o |-> ((beat == 1) && (int'(stripe_seen) < LANES) &&
      lane_full[stripe_seen]) || reuse_wait);

endmodule

bind fb_rxparse fb_rxparse_chk #(
    .LANES (LANES),
    .DESC_W($bits(rxp_pkt_desc_o) / LANES),
    .COLOR (COLOR)
) u_rxparse_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rx_tdata_i(rx_tdata_i),
    .rx_tlast_i(rx_tlast_i),
    .rx_tvalid_i(rx_tvalid_i),
    .rx_tready_o(rx_tready_o),
    .rxp_pkt_valid_o(rxp_pkt_valid_o),
    .rxp_pkt_desc_o(rxp_pkt_desc_o),
    .dln_pkt_release_i(dln_pkt_release_i),
    .dln_rd_en_i(dln_rd_en_i),
    .lane_commit(lane_commit),
    .desc(desc),
    .lane_full(lane_full[LANES-1:0]),
    .reuse_wait(reuse_wait),
    .dec_frame_start_o(dec_frame_start_o),
    .dec_frame_tag_o(dec_frame_tag_o),
    .dln_tag_hold_i(dln_tag_hold_i),
    .dln_stop_i(dln_stop_i),
    .evt_crc_err_o(evt_crc_err_o),
    .evt_hdr_err_o(evt_hdr_err_o),
    .rxp_busy_o(rxp_busy_o)
);
