module fb_txmux #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    pack_tx_tvalid_i,
    txm_tx_tready_o,
    pack_tx_tdata_i,
    pack_tx_tlast_i,
    pack_tx_frame_end_i,
    tx_tdata_o,
    tx_tlast_o,
    tx_tvalid_o,
    tx_tready_i,
    evt_enc_line_o,
    evt_enc_frame_o,
    txm_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"

  localparam integer LANE_LAST_INDEX = LANES - 1;
  localparam [LANE_IDX_W-1:0] LANE_LAST = LANE_LAST_INDEX[LANE_IDX_W-1:0];
  localparam integer LANE_SLOTS = 1 << LANE_IDX_W;

  input wire clk_i;
  input wire rst_ni;

  input wire [LANES-1:0] pack_tx_tvalid_i;
  output wire [LANES-1:0] txm_tx_tready_o;
  input wire [LANES*BEAT_W-1:0] pack_tx_tdata_i;
  input wire [LANES-1:0] pack_tx_tlast_i;
  input wire [LANES-1:0] pack_tx_frame_end_i;

  output wire [BEAT_W-1:0] tx_tdata_o;
  output wire tx_tlast_o;
  output wire tx_tvalid_o;
  input wire tx_tready_i;

  output reg evt_enc_line_o;
  output reg evt_enc_frame_o;
  output wire txm_busy_o;

  reg active_q;
  reg [LANE_IDX_W-1:0] lane_q;
  reg out_valid_q;
  reg [BEAT_W-1:0] out_data_q;
  reg out_last_q;
  reg out_frame_end_q;
  wire out_free;
  wire take;
  wire lane_valid;
  wire lane_last;
  wire [LANE_SLOTS-1:0] slot_valid;
  wire [LANE_SLOTS-1:0] slot_last;
  wire [LANE_SLOTS-1:0] slot_frame_end;
  wire [LANE_SLOTS*BEAT_W-1:0] slot_data;

  // every value of lane_q selects a slot, the slots past the last lane are empty
  generate
    if (LANE_SLOTS > LANES) begin : g_pad
      assign slot_valid = {{(LANE_SLOTS - LANES) {1'b0}}, pack_tx_tvalid_i};
      assign slot_last = {{(LANE_SLOTS - LANES) {1'b0}}, pack_tx_tlast_i};
      assign slot_frame_end = {{(LANE_SLOTS - LANES) {1'b0}}, pack_tx_frame_end_i};
      assign slot_data = {{((LANE_SLOTS - LANES) * BEAT_W) {1'b0}}, pack_tx_tdata_i};
    end else begin : g_full
      assign slot_valid = pack_tx_tvalid_i;
      assign slot_last = pack_tx_tlast_i;
      assign slot_frame_end = pack_tx_frame_end_i;
      assign slot_data = pack_tx_tdata_i;
    end
  endgenerate

  // fixed lane order, whole packets
  assign out_free = !out_valid_q || tx_tready_i;
  assign lane_valid = slot_valid[lane_q];
  assign lane_last = slot_last[lane_q];
  assign take = active_q && out_free && lane_valid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ready
      assign txm_tx_tready_o[lane] = active_q && out_free && (lane_q == lane);
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      lane_q <= {LANE_IDX_W{1'b0}};
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
      out_frame_end_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (out_free) begin
        out_valid_q <= take;
      end
      if (take) begin
        out_last_q <= lane_last;
        out_frame_end_q <= lane_last && slot_frame_end[lane_q] && (lane_q == LANE_LAST);
      end
      if (take && lane_last) begin
        lane_q <= (lane_q == LANE_LAST) ? {LANE_IDX_W{1'b0}} : (lane_q + 1'b1);
      end
    end
  end

  always @(posedge clk_i) begin
    if (take) begin
      out_data_q <= slot_data[lane_q*BEAT_W+:BEAT_W];
    end
  end

  // line and frame events
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_enc_line_o  <= 1'b0;
      evt_enc_frame_o <= 1'b0;
    end else begin
      evt_enc_line_o  <= out_valid_q && tx_tready_i && out_last_q;
      evt_enc_frame_o <= out_valid_q && tx_tready_i && out_frame_end_q;
    end
  end

  assign tx_tdata_o  = out_data_q;
  assign tx_tlast_o  = out_last_q;
  assign tx_tvalid_o = out_valid_q;
  assign txm_busy_o  = out_valid_q || (pack_tx_tvalid_i != {LANES{1'b0}});

endmodule
