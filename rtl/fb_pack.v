module fb_pack #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer LANE = 0
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    genc_tok_valid_i,
    pack_tok_ready_o,
    genc_tok_type_i,
    genc_tok_bits_i,
    genc_tok_len_i,
    genc_tok_line_i,
    ctx_px_valid_i,
    pack_px_ready_o,
    ctx_px_count_i,
    ctx_px_data_i,
    pack_half_free_o,
    ctx_half_claim_i,
    pack_line_done_o,
    pack_line_raw_o,
    pack_line_bits_o,
    pack_line_parity_o,
    pack_store_beats_o,
    pack_tx_tvalid_o,
    txm_tx_tready_i,
    pack_tx_tdata_o,
    pack_tx_tlast_o,
    pack_tx_frame_end_o,
    evt_raw_o,
    pack_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"
  `include "fb_pkt.vh"

  localparam integer HALF_DEPTH = 128;
  localparam integer STORE_DEPTH = 2 * HALF_DEPTH;
  localparam integer STORE_ADDR_W = 8;
  localparam integer BEAT_ADDR_W = STORE_ADDR_W - 1;
  localparam integer CODED_BASE = 2;
  localparam integer RAW_BASE = 64;
  localparam integer BEATS_W = 7;
  localparam integer BEAT_BITS_LOG = 7;
  localparam integer COUNT_W = PKT_LEN_W + 1;
  localparam integer FILL_W = 7;
  localparam integer CODED_WINDOW_W = BEAT_W + TOKEN_W;
  localparam integer SHIFT_W = 8;
  localparam integer RAW_WINDOW_W = 2 * BEAT_W;
  localparam integer CHUNK_LEN_W = 8;
  localparam integer SW_W = PX_X_W;
  localparam integer LANE_SHIFT = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer DEPTHS = MAX_BITS - BITS_MIN + 1;

  localparam [1:0] LINE_IDLE = 2'd0;
  localparam [1:0] LINE_ACTIVE = 2'd1;
  localparam [1:0] LINE_HEADER0 = 2'd2;
  localparam [1:0] LINE_HEADER1 = 2'd3;

  input wire clk_i;
  input wire rst_ni;

  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;

  input wire genc_tok_valid_i;
  output wire pack_tok_ready_o;
  input wire [SYM_TYPE_W-1:0] genc_tok_type_i;
  input wire [TOKEN_W-1:0] genc_tok_bits_i;
  input wire [TOKEN_LEN_W-1:0] genc_tok_len_i;
  input wire [SYM_PAYLOAD_W-1:0] genc_tok_line_i;

  input wire ctx_px_valid_i;
  output wire pack_px_ready_o;
  input wire [PX_COUNT_W-1:0] ctx_px_count_i;
  input wire [WORD_W-1:0] ctx_px_data_i;

  output wire pack_half_free_o;
  input wire ctx_half_claim_i;

  output reg pack_line_done_o;
  output reg pack_line_raw_o;
  output reg [PKT_LEN_W-1:0] pack_line_bits_o;
  output reg pack_line_parity_o;
  output wire [STORE_BEATS_W-1:0] pack_store_beats_o;

  output wire pack_tx_tvalid_o;
  input wire txm_tx_tready_i;
  output wire [BEAT_W-1:0] pack_tx_tdata_o;
  output wire pack_tx_tlast_o;
  output wire pack_tx_frame_end_o;

  output wire evt_raw_o;
  output wire pack_busy_o;

  // the first stream bit is bit 7 of byte 0
  function [BEAT_W-1:0] stream_to_beat;
    input [BEAT_W-1:0] stream;
    integer byte_index;
    begin
      stream_to_beat = {BEAT_W{1'b0}};
      for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
        stream_to_beat[byte_index*8+:8] = stream[BEAT_W-1-byte_index*8-:8];
      end
    end
  endfunction

  reg active_q;
  reg [1:0] line_state_q;

  // line descriptor
  reg [FRAME_W-1:0] line_frame_q;
  reg [LINE_W-1:0] line_number_q;
  reg [NEAR_W-1:0] line_near_q;
  reg line_band_q;
  reg line_ctxrst_q;
  reg [H1_P0_W-1:0] line_p0_q;
  reg line_last_q;
  reg [BITS_W-1:0] line_bits_q;
  reg [SW_W-1:0] line_sw_q;
  reg [COUNT_W-1:0] line_raw_bits_q;

  // halves are claimed, filled and read in order
  reg [1:0] half_used_q;
  reg [1:0] half_ready_q;
  reg [1:0] half_raw_q;
  reg [1:0] half_frame_end_q;
  reg [2*BEATS_W-1:0] half_payload_beats_q;
  reg claim_half_q;
  reg fill_half_q;
  wire read_release;
  wire read_half;

  // coded path
  reg [BEAT_W-1:0] coded_acc_q;
  reg [FILL_W-1:0] coded_fill_q;
  reg [COUNT_W-1:0] coded_count_q;
  reg line_raw_q;
  reg eol_seen_q;
  reg coded_pend_q;
  reg [BEAT_W-1:0] coded_word_q;
  reg [BEAT_ADDR_W-1:0] coded_index_q;

  // raw path
  reg chunk_valid_q;
  reg [BEAT_W-1:0] chunk_q;
  reg [CHUNK_LEN_W-1:0] chunk_len_q;
  reg chunk_last_q;
  reg [SW_W-1:0] px_count_q;
  reg px_done_q;
  reg [BEAT_W-1:0] raw_acc_q;
  reg [FILL_W-1:0] raw_fill_q;
  reg raw_tail_q;
  reg raw_done_q;
  reg raw_pend_q;
  reg [BEAT_W-1:0] raw_word_q;
  reg [BEAT_ADDR_W-1:0] raw_index_q;

  // configuration copy of the line's frame
  wire token_parity;
  wire line_parity;
  wire [BITS_W-1:0] token_bits;
  wire [SW_W-1:0] token_sw;
  wire [WIDTH_W-1:0] line_width;
  wire [HEIGHT_W-1:0] line_height;

  assign token_parity = genc_tok_line_i[SYM_FRAME_LSB];
  assign line_parity = line_frame_q[0];
  assign token_bits = enc_cfg_i[token_parity*ENC_CFG_W+EC_BITS_LSB+:BITS_W];
  assign token_sw = enc_cfg_i[token_parity*ENC_CFG_W+EC_WIDTH_LSB+LANE_SHIFT+:SW_W];
  assign line_width = enc_cfg_i[line_parity*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W];
  assign line_height = enc_cfg_i[line_parity*ENC_CFG_W+EC_HEIGHT_LSB+:HEIGHT_W];

  // store write port, coded words first
  wire write_coded;
  wire write_raw;
  wire write_header;
  reg store_wr_en;
  reg [STORE_ADDR_W-1:0] store_wr_addr;
  reg [BEAT_W-1:0] store_wr_data;
  wire [BEAT_W-1:0] header_beat0;
  wire [BEAT_W-1:0] header_beat1;

  assign write_coded = coded_pend_q;
  assign write_raw = raw_pend_q && !coded_pend_q;
  assign write_header = (line_state_q == LINE_HEADER0) || (line_state_q == LINE_HEADER1);

  always @(*) begin
    store_wr_en   = 1'b0;
    store_wr_addr = {STORE_ADDR_W{1'b0}};
    store_wr_data = coded_word_q;
    if (write_coded) begin
      store_wr_en   = 1'b1;
      store_wr_addr = {fill_half_q, coded_index_q + CODED_BASE[BEAT_ADDR_W-1:0]};
      store_wr_data = coded_word_q;
    end else if (write_raw) begin
      store_wr_en   = 1'b1;
      store_wr_addr = {fill_half_q, raw_index_q + RAW_BASE[BEAT_ADDR_W-1:0]};
      store_wr_data = raw_word_q;
    end else if (write_header) begin
      store_wr_en   = 1'b1;
      store_wr_addr = {fill_half_q, {(BEAT_ADDR_W - 1) {1'b0}}, (line_state_q == LINE_HEADER1)};
      store_wr_data = (line_state_q == LINE_HEADER1) ? header_beat1 : header_beat0;
    end
  end

  // token intake
  wire token_take;
  wire token_is_line;
  wire token_is_eol;
  wire token_is_code;
  wire coded_slot_free;

  assign coded_slot_free = !coded_pend_q || write_coded;
  assign token_is_line = (genc_tok_type_i == SYM_LINE);
  assign token_is_eol = (genc_tok_type_i == SYM_EOL);
  assign token_is_code = !token_is_line && !token_is_eol;
  assign pack_tok_ready_o = active_q && (token_is_line ? (line_state_q == LINE_IDLE) :
      ((line_state_q == LINE_ACTIVE) && !eol_seen_q && coded_slot_free));
  assign token_take = genc_tok_valid_i && pack_tok_ready_o;

  // coded words
  wire [SHIFT_W-1:0] token_shift;
  wire [CODED_WINDOW_W-1:0] coded_window;
  wire [SHIFT_W-1:0] coded_fill_next;
  wire coded_word_full;
  wire [COUNT_W-1:0] coded_count_next;
  wire coded_overflow;

  assign token_shift = CODED_WINDOW_W[SHIFT_W-1:0] - {1'b0, coded_fill_q} - {1'b0, genc_tok_len_i};
  assign coded_window = {coded_acc_q, {TOKEN_W{1'b0}}} |
      ({{BEAT_W{1'b0}}, genc_tok_bits_i} << token_shift);
  assign coded_fill_next = {1'b0, coded_fill_q} + {1'b0, genc_tok_len_i};
  assign coded_word_full = coded_fill_next[SHIFT_W-1];
  assign coded_count_next = coded_count_q + {{(COUNT_W - TOKEN_LEN_W) {1'b0}}, genc_tok_len_i};
  assign coded_overflow = (coded_count_next > line_raw_bits_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_pend_q <= 1'b0;
      coded_index_q <= {BEAT_ADDR_W{1'b0}};
      coded_fill_q <= {FILL_W{1'b0}};
      coded_count_q <= {COUNT_W{1'b0}};
      line_raw_q <= 1'b0;
      eol_seen_q <= 1'b0;
    end else begin
      if (write_coded) begin
        coded_pend_q  <= 1'b0;
        coded_index_q <= coded_index_q + 1'b1;
      end
      if (token_take && token_is_line) begin
        coded_index_q <= {BEAT_ADDR_W{1'b0}};
        coded_fill_q <= {FILL_W{1'b0}};
        coded_count_q <= {COUNT_W{1'b0}};
        line_raw_q <= 1'b0;
        eol_seen_q <= 1'b0;
      end else if (token_take && token_is_eol) begin
        eol_seen_q <= 1'b1;
        if (!line_raw_q && coded_fill_q != {FILL_W{1'b0}}) begin
          coded_pend_q <= 1'b1;
        end
      end else if (token_take && !line_raw_q) begin
        if (coded_overflow) begin
          line_raw_q <= 1'b1;
        end else begin
          coded_count_q <= coded_count_next;
          coded_fill_q  <= coded_fill_next[FILL_W-1:0];
          if (coded_word_full) begin
            coded_pend_q <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (token_take && token_is_eol) begin
      coded_word_q <= stream_to_beat(coded_acc_q);
    end else if (token_take && token_is_code && !line_raw_q && !coded_overflow) begin
      if (coded_word_full) begin
        coded_word_q <= stream_to_beat(coded_window[CODED_WINDOW_W-1-:BEAT_W]);
        coded_acc_q  <= {coded_window[TOKEN_W-1:0], {(BEAT_W - TOKEN_W) {1'b0}}};
      end else begin
        coded_acc_q <= coded_window[CODED_WINDOW_W-1-:BEAT_W];
      end
    end else if (token_take && token_is_line) begin
      coded_acc_q <= {BEAT_W{1'b0}};
    end
  end

  // line descriptor and constants
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_frame_q <= {FRAME_W{1'b0}};
      line_number_q <= {LINE_W{1'b0}};
      line_near_q <= {NEAR_W{1'b0}};
      line_band_q <= 1'b0;
      line_ctxrst_q <= 1'b0;
      line_p0_q <= {H1_P0_W{1'b0}};
      line_last_q <= 1'b0;
      line_bits_q <= BITS_MIN[BITS_W-1:0];
      line_sw_q <= {SW_W{1'b0}};
      line_raw_bits_q <= {COUNT_W{1'b0}};
    end else if (token_take && token_is_line) begin
      line_frame_q <= genc_tok_line_i[SYM_FRAME_LSB+:FRAME_W];
      line_number_q <= genc_tok_line_i[SYM_LINE_LSB+:LINE_W];
      line_near_q <= genc_tok_line_i[SYM_NEAR_LSB+:NEAR_W];
      line_band_q <= genc_tok_line_i[SYM_BAND_BIT];
      line_ctxrst_q <= genc_tok_line_i[SYM_CTXRST_BIT];
      line_p0_q <= genc_tok_line_i[SYM_BAND_BIT] ? genc_tok_line_i[SYM_P0_LSB+:H1_P0_W] :
          {H1_P0_W{1'b0}};
      line_last_q <= genc_tok_line_i[SYM_LAST_BIT];
      line_bits_q <= token_bits;
      line_sw_q <= token_sw;
      line_raw_bits_q <= token_sw * token_bits;
    end
  end

  // raw pixels at B bits each
  wire px_take;
  wire chunk_advance;
  wire raw_slot_free;
  wire [SW_W-1:0] px_count_next;
  reg [BEAT_W-1:0] chunk_next;
  integer depth_select;
  wire [DEPTHS*BEAT_W-1:0] chunk_by_depth;
  wire [WORD_W-1:0] px_masked;

  assign raw_slot_free = !raw_pend_q || write_raw;
  assign chunk_advance = !chunk_valid_q || (raw_slot_free && !raw_tail_q);
  assign pack_px_ready_o = active_q && (line_state_q == LINE_ACTIVE) && !px_done_q && chunk_advance;
  assign px_take = ctx_px_valid_i && pack_px_ready_o;
  assign px_count_next = px_count_q + {{(SW_W - PX_COUNT_W) {1'b0}}, ctx_px_count_i};

  genvar px_index;
  genvar depth_index;
  generate
    for (px_index = 0; px_index < PX_PER_WORD; px_index = px_index + 1) begin : g_mask
      assign px_masked[px_index*MAX_BITS+:MAX_BITS] = (px_index < ctx_px_count_i) ?
          ctx_px_data_i[px_index*MAX_BITS+:MAX_BITS] : {MAX_BITS{1'b0}};
    end
    for (depth_index = 0; depth_index < DEPTHS; depth_index = depth_index + 1) begin : g_depth
      localparam integer DEPTH_BITS = depth_index + BITS_MIN;
      localparam integer USED = PX_PER_WORD * DEPTH_BITS;
      wire [USED-1:0] packed_pixels;
      for (px_index = 0; px_index < PX_PER_WORD; px_index = px_index + 1) begin : g_px
        assign packed_pixels[USED-1-px_index*DEPTH_BITS-:DEPTH_BITS] =
            px_masked[px_index*MAX_BITS+:DEPTH_BITS];
      end
      if (USED < BEAT_W) begin : g_pad
        assign chunk_by_depth[depth_index*BEAT_W+:BEAT_W] = {
          packed_pixels, {(BEAT_W - USED) {1'b0}}
        };
      end else begin : g_full
        assign chunk_by_depth[depth_index*BEAT_W+:BEAT_W] = packed_pixels;
      end
    end
  endgenerate

  always @(*) begin
    chunk_next = chunk_by_depth[0+:BEAT_W];
    for (depth_select = 0; depth_select < DEPTHS; depth_select = depth_select + 1) begin
      if (line_bits_q == BITS_MIN[BITS_W-1:0] + depth_select[BITS_W-1:0]) begin
        chunk_next = chunk_by_depth[depth_select*BEAT_W+:BEAT_W];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
      px_count_q <= {SW_W{1'b0}};
      px_done_q <= 1'b0;
    end else begin
      if (token_take && token_is_line) begin
        px_count_q <= {SW_W{1'b0}};
        px_done_q  <= 1'b0;
      end else if (px_take) begin
        px_count_q <= px_count_next;
        px_done_q  <= (px_count_next >= line_sw_q);
      end
      if (chunk_advance) begin
        chunk_valid_q <= px_take;
      end
    end
  end

  always @(posedge clk_i) begin
    if (px_take) begin
      chunk_q <= chunk_next;
      chunk_len_q <= ctx_px_count_i * line_bits_q;
      chunk_last_q <= (px_count_next >= line_sw_q);
    end
  end

  // raw words and the tail of the line
  wire chunk_take;
  wire tail_take;
  wire [RAW_WINDOW_W-1:0] raw_window;
  wire [SHIFT_W:0] raw_fill_next;
  wire raw_word_full;
  wire [FILL_W-1:0] raw_fill_left;

  assign chunk_take = chunk_valid_q && raw_slot_free && !raw_tail_q;
  assign tail_take = raw_tail_q && raw_slot_free;
  assign raw_window = {raw_acc_q, {BEAT_W{1'b0}}} | ({chunk_q, {BEAT_W{1'b0}}} >> raw_fill_q);
  assign raw_fill_next = {2'b00, raw_fill_q} + {1'b0, chunk_len_q};
  assign raw_word_full = raw_fill_next[FILL_W];
  assign raw_fill_left = raw_fill_next[FILL_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_fill_q  <= {FILL_W{1'b0}};
      raw_tail_q  <= 1'b0;
      raw_done_q  <= 1'b0;
      raw_pend_q  <= 1'b0;
      raw_index_q <= {BEAT_ADDR_W{1'b0}};
    end else begin
      if (write_raw) begin
        raw_pend_q  <= 1'b0;
        raw_index_q <= raw_index_q + 1'b1;
      end
      if (token_take && token_is_line) begin
        raw_fill_q  <= {FILL_W{1'b0}};
        raw_tail_q  <= 1'b0;
        raw_done_q  <= 1'b0;
        raw_index_q <= {BEAT_ADDR_W{1'b0}};
      end else if (tail_take) begin
        raw_pend_q <= 1'b1;
        raw_tail_q <= 1'b0;
        raw_done_q <= 1'b1;
        raw_fill_q <= {FILL_W{1'b0}};
      end else if (chunk_take) begin
        raw_fill_q <= raw_fill_left;
        if (raw_word_full) begin
          raw_pend_q <= 1'b1;
        end
        if (chunk_last_q) begin
          if (raw_fill_left != {FILL_W{1'b0}}) begin
            raw_tail_q <= 1'b1;
          end else begin
            raw_done_q <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (tail_take) begin
      raw_word_q <= stream_to_beat(raw_acc_q);
    end else if (chunk_take) begin
      if (raw_word_full) begin
        raw_word_q <= stream_to_beat(raw_window[RAW_WINDOW_W-1-:BEAT_W]);
        raw_acc_q  <= raw_window[BEAT_W-1:0];
      end else begin
        raw_acc_q <= raw_window[RAW_WINDOW_W-1-:BEAT_W];
      end
    end else if (token_take && token_is_line) begin
      raw_acc_q <= {BEAT_W{1'b0}};
    end
  end

  // header beats
  reg [THRESH_W-1:0] default_factor;
  wire [THRESH_W-1:0] cfg_t1;
  wire [THRESH_W-1:0] cfg_t2;
  wire [THRESH_W-1:0] cfg_t3;
  wire [THRESH_W-1:0] effective_t1;
  wire [THRESH_W-1:0] effective_t2;
  wire [THRESH_W-1:0] effective_t3;
  wire [PKT_LEN_W-1:0] payload_bits;
  wire [BEATS_W-1:0] payload_beats;
  wire [LANE_W-1:0] stripe;
  wire [H1_LANES_W-1:0] lane_count;

  // (min(MAXVAL, 4095) + 128) >> 8 by depth
  always @(*) begin
    case (line_bits_q)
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

  assign payload_bits = line_raw_q ? line_raw_bits_q[PKT_LEN_W-1:0] : coded_count_q[PKT_LEN_W-1:0];
  assign payload_beats = {{(BEATS_W - PKT_LEN_W + BEAT_BITS_LOG) {1'b0}}, payload_bits[PKT_LEN_W-1:BEAT_BITS_LOG]} +
      {{(BEATS_W - 1) {1'b0}}, (payload_bits[BEAT_BITS_LOG-1:0] != {BEAT_BITS_LOG{1'b0}})};
  assign stripe = LANE[LANE_W-1:0];
  assign lane_count = LANES[H1_LANES_W-1:0];

  assign header_beat0 = {
    {(BEAT_W - H0_LEN_LSB - PKT_LEN_W) {1'b0}},
    payload_bits,
    {(H0_LEN_LSB - H0_CTXRST_BIT - 1) {1'b0}},
    line_ctxrst_q,
    line_band_q,
    line_raw_q,
    stripe,
    line_number_q,
    line_frame_q,
    line_near_q,
    PKT_VERSION,
    PKT_SYNC
  };

  assign header_beat1 = {
    {(BEAT_W - H1_P0_LSB - H1_P0_W) {1'b0}},
    line_p0_q,
    effective_t3,
    effective_t2,
    effective_t1,
    {(H1_T1_LSB - H1_LANES_LSB - H1_LANES_W) {1'b0}},
    lane_count,
    {(H1_LANES_LSB - H1_BITS_LSB - BITS_W) {1'b0}},
    line_bits_q,
    {(H1_BITS_LSB - H1_HEIGHT_LSB - HEIGHT_W) {1'b0}},
    line_height,
    {(H1_HEIGHT_LSB - H1_WIDTH_LSB - WIDTH_W) {1'b0}},
    line_width
  };

  // line sequence
  wire line_complete;

  assign line_complete = eol_seen_q && raw_done_q && !coded_pend_q && !raw_pend_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      line_state_q <= LINE_IDLE;
      pack_line_done_o <= 1'b0;
      pack_line_raw_o <= 1'b0;
      pack_line_bits_o <= {PKT_LEN_W{1'b0}};
      pack_line_parity_o <= 1'b0;
    end else begin
      active_q <= 1'b1;

      // the raw decision is final once the end of line is taken
      pack_line_done_o <= token_take && token_is_eol;
      if (token_take && token_is_eol) begin
        pack_line_raw_o <= line_raw_q;
        pack_line_bits_o <= payload_bits;
        pack_line_parity_o <= line_frame_q[0];
      end

      case (line_state_q)
        LINE_IDLE: begin
          if (token_take && token_is_line) begin
            line_state_q <= LINE_ACTIVE;
          end
        end
        LINE_ACTIVE: begin
          if (line_complete) begin
            line_state_q <= LINE_HEADER0;
          end
        end
        LINE_HEADER0: begin
          line_state_q <= LINE_HEADER1;
        end
        default: begin
          line_state_q <= LINE_IDLE;
        end
      endcase
    end
  end

  // half bookkeeping
  wire line_finish;

  assign line_finish = (line_state_q == LINE_HEADER1);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_used_q <= 2'b00;
      half_ready_q <= 2'b00;
      half_raw_q <= 2'b00;
      half_frame_end_q <= 2'b00;
      half_payload_beats_q <= {2 * BEATS_W{1'b0}};
      claim_half_q <= 1'b0;
      fill_half_q <= 1'b0;
    end else begin
      if (ctx_half_claim_i && !half_used_q[claim_half_q]) begin
        half_used_q[claim_half_q] <= 1'b1;
        claim_half_q <= !claim_half_q;
      end
      if (line_finish) begin
        half_ready_q[fill_half_q] <= 1'b1;
        half_raw_q[fill_half_q] <= line_raw_q;
        half_frame_end_q[fill_half_q] <= line_last_q;
        half_payload_beats_q[fill_half_q*BEATS_W+:BEATS_W] <= payload_beats;
        fill_half_q <= !fill_half_q;
      end
      if (read_release) begin
        half_used_q[read_half]  <= 1'b0;
        half_ready_q[read_half] <= 1'b0;
      end
    end
  end

  assign pack_half_free_o = active_q && !half_used_q[claim_half_q];
  assign evt_raw_o = pack_line_done_o && pack_line_raw_o;

  // beats waiting to be sent
  wire [STORE_BEATS_W-1:0] half0_beats;
  wire [STORE_BEATS_W-1:0] half1_beats;

  assign half0_beats = half_ready_q[0] ?
      ({1'b0, half_payload_beats_q[0+:BEATS_W]} + 8'd3) : {STORE_BEATS_W{1'b0}};
  assign half1_beats = half_ready_q[1] ?
      ({1'b0, half_payload_beats_q[BEATS_W+:BEATS_W]} + 8'd3) : {STORE_BEATS_W{1'b0}};
  assign pack_store_beats_o = half0_beats + half1_beats;

  // packet store
  wire store_rd_en;
  wire [STORE_ADDR_W-1:0] store_rd_addr;
  wire [BEAT_W-1:0] store_rd_data;
  wire read_busy;

  fb_ram_1r1w #(
      .WIDTH  (BEAT_W),
      .DEPTH  (STORE_DEPTH),
      .MASK_EN(0)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_en_i(store_wr_en),
      .wr_addr_i(store_wr_addr),
      .wr_data_i(store_wr_data),
      .wr_mask_i({BEAT_W{1'b1}}),
      .rd_en_i(store_rd_en),
      .rd_addr_i(store_rd_addr),
      .rd_data_o(store_rd_data)
  );

  fb_pack_read u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .half_ready_i(half_ready_q),
      .half_raw_i(half_raw_q),
      .half_frame_end_i(half_frame_end_q),
      .half_payload_beats_i(half_payload_beats_q),
      .read_release_o(read_release),
      .read_half_o(read_half),
      .store_rd_en_o(store_rd_en),
      .store_rd_addr_o(store_rd_addr),
      .store_rd_data_i(store_rd_data),
      .pack_tx_tvalid_o(pack_tx_tvalid_o),
      .txm_tx_tready_i(txm_tx_tready_i),
      .pack_tx_tdata_o(pack_tx_tdata_o),
      .pack_tx_tlast_o(pack_tx_tlast_o),
      .pack_tx_frame_end_o(pack_tx_frame_end_o),
      .read_busy_o(read_busy)
  );

  assign pack_busy_o = (line_state_q != LINE_IDLE) || (half_used_q != 2'b00) || read_busy;

endmodule
