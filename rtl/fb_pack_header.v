module fb_pack_header #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer LANE = 0
) (
    enc_cfg_i,
    line_frame_i,
    line_number_i,
    line_near_i,
    line_band_i,
    line_ctxrst_i,
    line_p0_i,
    line_comp_i,
    line_mode_i,
    line_bits_i,
    line_raw_i,
    line_raw_bits_i,
    coded_count_i,
    payload_bits_o,
    payload_beats_o,
    header_beat0_o,
    header_beat1_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_pkt.vh"

  localparam integer BEATS_W = 7;
  localparam integer BEAT_BITS_LOG = 7;

  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire [FRAME_W-1:0] line_frame_i;
  input wire [LINE_W-1:0] line_number_i;
  input wire [NEAR_W-1:0] line_near_i;
  input wire line_band_i;
  input wire line_ctxrst_i;
  input wire [H1_P0_W-1:0] line_p0_i;
  input wire [COMP_W-1:0] line_comp_i;
  input wire [MODE_W-1:0] line_mode_i;
  input wire [BITS_W-1:0] line_bits_i;
  input wire line_raw_i;
  input wire [PKT_LEN_W-1:0] line_raw_bits_i;
  input wire [PKT_LEN_W-1:0] coded_count_i;
  output wire [PKT_LEN_W-1:0] payload_bits_o;
  output wire [BEATS_W-1:0] payload_beats_o;
  output wire [BEAT_W-1:0] header_beat0_o;
  output wire [BEAT_W-1:0] header_beat1_o;

  reg [THRESH_W-1:0] default_factor;
  wire [THRESH_W-1:0] cfg_t1;
  wire [THRESH_W-1:0] cfg_t2;
  wire [THRESH_W-1:0] cfg_t3;
  wire [THRESH_W-1:0] effective_t1;
  wire [THRESH_W-1:0] effective_t2;
  wire [THRESH_W-1:0] effective_t3;
  wire [WIDTH_W-1:0] line_width;
  wire [HEIGHT_W-1:0] line_height;
  wire line_parity;
  wire [LANE_W-1:0] stripe;
  wire [H1_LANES_W-1:0] lane_count;
  wire line_color;
  wire [H0_VERSION_W-1:0] version;
  wire [H0_COMP_W-1:0] comp_field;
  wire [H0_MODE_W-1:0] mode_field;

  assign line_parity = line_frame_i[0];
  assign line_width = enc_cfg_i[line_parity*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W];
  assign line_height = enc_cfg_i[line_parity*ENC_CFG_W+EC_HEIGHT_LSB+:HEIGHT_W];

  // (min(MAXVAL, 4095) + 128) >> 8 by depth
  always @(*) begin
    case (line_bits_i)
      5'd8: default_factor = 16'd1;
      5'd9: default_factor = 16'd2;
      5'd10: default_factor = 16'd4;
      5'd11: default_factor = 16'd8;
      default: default_factor = 16'd16;
    endcase
  end

  assign cfg_t1 = enc_cfg_i[line_parity*ENC_CFG_W+EC_T1_LSB+:THRESH_W];
  assign cfg_t2 = enc_cfg_i[line_parity*ENC_CFG_W+EC_T2_LSB+:THRESH_W];
  assign cfg_t3 = enc_cfg_i[line_parity*ENC_CFG_W+EC_T3_LSB+:THRESH_W];
  assign effective_t1 = (cfg_t1 != {THRESH_W{1'b0}}) ? cfg_t1 : (default_factor + 16'd2);
  assign effective_t2 = (cfg_t2 != {THRESH_W{1'b0}}) ? cfg_t2 : ({default_factor[THRESH_W-3:0], 2'b00} + 16'd3);
  assign effective_t3 = (cfg_t3 != {THRESH_W{1'b0}}) ? cfg_t3 :
      ({default_factor[THRESH_W-5:0], 4'b0000} + default_factor + 16'd4);

  // payload size
  assign payload_bits_o = line_raw_i ? line_raw_bits_i : coded_count_i;
  assign payload_beats_o = {{(BEATS_W - PKT_LEN_W + BEAT_BITS_LOG) {1'b0}}, payload_bits_o[PKT_LEN_W-1:BEAT_BITS_LOG]} +
      {{(BEATS_W - 1) {1'b0}}, (payload_bits_o[BEAT_BITS_LOG-1:0] != {BEAT_BITS_LOG{1'b0}})};
  assign stripe = LANE[LANE_W-1:0];
  assign lane_count = LANES[H1_LANES_W-1:0];

  // color packets only, grayscale headers stay as they were
  assign line_color = (line_mode_i != MODE_GRAY);
  assign version = line_color ? PKT_VERSION_COLOR : PKT_VERSION;
  assign comp_field = line_color ? line_comp_i : {H0_COMP_W{1'b0}};
  assign mode_field = line_color ? line_mode_i : {H0_MODE_W{1'b0}};

  assign header_beat0_o = {
    {(BEAT_W - H0_LEN_LSB - PKT_LEN_W) {1'b0}},
    payload_bits_o,
    {(H0_LEN_LSB - H0_MODE_LSB - H0_MODE_W) {1'b0}},
    mode_field,
    comp_field,
    line_ctxrst_i,
    line_band_i,
    line_raw_i,
    stripe,
    line_number_i,
    line_frame_i,
    line_near_i,
    version,
    PKT_SYNC
  };

  assign header_beat1_o = {
    {(BEAT_W - H1_P0_LSB - H1_P0_W) {1'b0}},
    line_p0_i,
    effective_t3,
    effective_t2,
    effective_t1,
    {(H1_T1_LSB - H1_LANES_LSB - H1_LANES_W) {1'b0}},
    lane_count,
    {(H1_LANES_LSB - H1_BITS_LSB - BITS_W) {1'b0}},
    line_bits_i,
    {(H1_BITS_LSB - H1_HEIGHT_LSB - HEIGHT_W) {1'b0}},
    line_height,
    {(H1_HEIGHT_LSB - H1_WIDTH_LSB - WIDTH_W) {1'b0}},
    line_width
  };

endmodule
