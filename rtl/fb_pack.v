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
  localparam integer COUNT_W = PKT_LEN_W + 1;
  localparam integer SW_W = PX_X_W;
  localparam integer LANE_SHIFT = (LANES > 1) ? $clog2(LANES) : 0;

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
  reg [COMP_W-1:0] line_comp_q;
  reg [MODE_W-1:0] line_mode_q;
  reg [BITS_W-1:0] line_bits_q;
  reg [SW_W-1:0] line_sw_q;
  // the top bit is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COUNT_W-1:0] line_raw_bits_q;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // coded and raw paths
  wire coded_pend;
  wire [BEAT_W-1:0] coded_word;
  wire [BEAT_ADDR_W-1:0] coded_index;
  wire line_raw;
  wire eol_seen;
  wire raw_pend;
  wire [BEAT_W-1:0] raw_word;
  wire [BEAT_ADDR_W-1:0] raw_index;
  wire raw_done;
  // the count's top bit and the pixel count are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] coded_count;
  wire [SW_W-1:0] px_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration copy of the token's frame
  wire token_parity;
  wire [BITS_W-1:0] token_bits;
  wire [SW_W-1:0] token_sw;
  wire [COUNT_W-1:0] token_raw_bits;

  assign token_parity = genc_tok_line_i[SYM_FRAME_LSB];
  assign token_bits = enc_cfg_i[token_parity*ENC_CFG_W+EC_BITS_LSB+:BITS_W];
  assign token_sw = enc_cfg_i[token_parity*ENC_CFG_W+EC_WIDTH_LSB+LANE_SHIFT+:SW_W];
  assign token_raw_bits = token_sw * token_bits;

  // store write port, coded words first
  wire write_coded;
  wire write_raw;
  wire write_header;
  reg store_wr_en;
  reg [STORE_ADDR_W-1:0] store_wr_addr;
  reg [BEAT_W-1:0] store_wr_data;
  wire [BEAT_W-1:0] header_beat0;
  wire [BEAT_W-1:0] header_beat1;

  assign write_coded = coded_pend;
  assign write_raw = raw_pend && !coded_pend;
  assign write_header = (line_state_q == LINE_HEADER0) || (line_state_q == LINE_HEADER1);

  always @(*) begin
    store_wr_en   = 1'b0;
    store_wr_addr = {STORE_ADDR_W{1'b0}};
    store_wr_data = stream_to_beat(coded_word);
    if (write_coded) begin
      store_wr_en   = 1'b1;
      store_wr_addr = {fill_half_q, coded_index + CODED_BASE[BEAT_ADDR_W-1:0]};
      store_wr_data = stream_to_beat(coded_word);
    end else if (write_raw) begin
      store_wr_en   = 1'b1;
      store_wr_addr = {fill_half_q, raw_index + RAW_BASE[BEAT_ADDR_W-1:0]};
      store_wr_data = stream_to_beat(raw_word);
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
  wire line_start;
  wire eol_take;
  wire code_take;
  wire line_open;

  assign coded_slot_free = !coded_pend || write_coded;
  assign token_is_line = (genc_tok_type_i == SYM_LINE);
  assign token_is_eol = (genc_tok_type_i == SYM_EOL);
  assign token_is_code = !token_is_line && !token_is_eol;
  assign pack_tok_ready_o = active_q && (token_is_line ? (line_state_q == LINE_IDLE) :
      ((line_state_q == LINE_ACTIVE) && !eol_seen && coded_slot_free));
  assign token_take = genc_tok_valid_i && pack_tok_ready_o;
  assign line_start = token_take && token_is_line;
  assign eol_take = token_take && token_is_eol;
  assign code_take = token_take && token_is_code;
  assign line_open = active_q && (line_state_q == LINE_ACTIVE);

  fb_pack_coded #(
      .INDEX_W(BEAT_ADDR_W)
  ) u_coded (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_start_i(line_start),
      .eol_take_i(eol_take),
      .code_take_i(code_take),
      .genc_tok_bits_i(genc_tok_bits_i),
      .genc_tok_len_i(genc_tok_len_i),
      .line_raw_bits_i(token_raw_bits),
      .coded_write_i(write_coded),
      .coded_pend_o(coded_pend),
      .coded_word_o(coded_word),
      .coded_index_o(coded_index),
      .coded_count_o(coded_count),
      .line_raw_o(line_raw),
      .eol_seen_o(eol_seen)
  );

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
      line_comp_q <= {COMP_W{1'b0}};
      line_mode_q <= MODE_GRAY;
      line_bits_q <= BITS_MIN[BITS_W-1:0];
      line_sw_q <= {SW_W{1'b0}};
      line_raw_bits_q <= {COUNT_W{1'b0}};
    end else if (line_start) begin
      line_frame_q <= genc_tok_line_i[SYM_FRAME_LSB+:FRAME_W];
      line_number_q <= genc_tok_line_i[SYM_LINE_LSB+:LINE_W];
      line_near_q <= genc_tok_line_i[SYM_NEAR_LSB+:NEAR_W];
      line_band_q <= genc_tok_line_i[SYM_BAND_BIT];
      line_ctxrst_q <= genc_tok_line_i[SYM_CTXRST_BIT];
      line_p0_q <= genc_tok_line_i[SYM_BAND_BIT] ? genc_tok_line_i[SYM_P0_LSB+:H1_P0_W] :
          {H1_P0_W{1'b0}};
      line_last_q <= genc_tok_line_i[SYM_LAST_BIT];
      line_comp_q <= genc_tok_line_i[SYM_COMP_LSB+:COMP_W];
      line_mode_q <= genc_tok_line_i[SYM_MODE_LSB+:MODE_W];
      line_bits_q <= token_bits;
      line_sw_q <= token_sw;
      line_raw_bits_q <= token_raw_bits;
    end
  end

  fb_pack_raw #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .INDEX_W(BEAT_ADDR_W)
  ) u_raw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_start_i(line_start),
      .line_open_i(line_open),
      .line_bits_i(line_bits_q),
      .line_sw_i(line_sw_q),
      .ctx_px_valid_i(ctx_px_valid_i),
      .pack_px_ready_o(pack_px_ready_o),
      .ctx_px_count_i(ctx_px_count_i),
      .ctx_px_data_i(ctx_px_data_i),
      .raw_write_i(write_raw),
      .raw_pend_o(raw_pend),
      .raw_word_o(raw_word),
      .raw_index_o(raw_index),
      .raw_done_o(raw_done),
      .px_count_o(px_count)
  );

  // header beats
  wire [PKT_LEN_W-1:0] payload_bits;
  wire [BEATS_W-1:0] payload_beats;

  fb_pack_header #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .LANE(LANE)
  ) u_header (
      .enc_cfg_i(enc_cfg_i),
      .line_frame_i(line_frame_q),
      .line_number_i(line_number_q),
      .line_near_i(line_near_q),
      .line_band_i(line_band_q),
      .line_ctxrst_i(line_ctxrst_q),
      .line_p0_i(line_p0_q),
      .line_comp_i(line_comp_q),
      .line_mode_i(line_mode_q),
      .line_bits_i(line_bits_q),
      .line_raw_i(line_raw),
      .line_raw_bits_i(line_raw_bits_q[PKT_LEN_W-1:0]),
      .coded_count_i(coded_count[PKT_LEN_W-1:0]),
      .payload_bits_o(payload_bits),
      .payload_beats_o(payload_beats),
      .header_beat0_o(header_beat0),
      .header_beat1_o(header_beat1)
  );

  // line sequence
  wire line_complete;

  assign line_complete = eol_seen && raw_done && !coded_pend && !raw_pend;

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
      pack_line_done_o <= eol_take;
      if (eol_take) begin
        pack_line_raw_o <= line_raw;
        pack_line_bits_o <= payload_bits;
        pack_line_parity_o <= line_frame_q[0];
      end

      case (line_state_q)
        LINE_IDLE: begin
          if (line_start) begin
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
        half_raw_q[fill_half_q] <= line_raw;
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
