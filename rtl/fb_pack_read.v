module fb_pack_read (
    clk_i,
    rst_ni,
    half_ready_i,
    half_raw_i,
    half_frame_end_i,
    half_payload_beats_i,
    read_release_o,
    read_half_o,
    store_rd_en_o,
    store_rd_addr_o,
    store_rd_data_i,
    pack_tx_tvalid_o,
    txm_tx_tready_i,
    pack_tx_tdata_o,
    pack_tx_tlast_o,
    pack_tx_frame_end_o,
    read_busy_o
);

  `include "fb_defs.vh"
  `include "fb_pkt.vh"

  localparam integer STORE_ADDR_W = 8;
  localparam integer BEATS_W = 7;
  localparam integer RAW_OFFSET = 62;
  localparam integer HEADER_BEATS = 2;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;
  localparam integer OUT_W = BEAT_W + 2;

  input wire clk_i;
  input wire rst_ni;

  input wire [1:0] half_ready_i;
  input wire [1:0] half_raw_i;
  input wire [1:0] half_frame_end_i;
  input wire [2*BEATS_W-1:0] half_payload_beats_i;
  output wire read_release_o;
  output wire read_half_o;

  output wire store_rd_en_o;
  output wire [STORE_ADDR_W-1:0] store_rd_addr_o;
  input wire [BEAT_W-1:0] store_rd_data_i;

  output wire pack_tx_tvalid_o;
  input wire txm_tx_tready_i;
  output wire [BEAT_W-1:0] pack_tx_tdata_o;
  output wire pack_tx_tlast_o;
  output wire pack_tx_frame_end_o;
  output wire read_busy_o;

  reg read_half_q;
  reg [BEATS_W-1:0] beat_q;
  wire [BEATS_W-1:0] trailer_beat;
  wire head_ready;
  wire head_raw;
  wire issue;
  wire issue_trailer;
  wire [OUT_COUNT_W-1:0] out_count;
  wire [OUT_COUNT_W:0] out_committed;

  // store read, data register, crc
  reg fetch_valid_q;
  reg fetch_trailer_q;
  reg fetch_first_q;
  reg fetch_frame_end_q;
  reg data_valid_q;
  reg data_trailer_q;
  reg data_first_q;
  reg data_frame_end_q;
  reg [BEAT_W-1:0] data_q;
  reg [CRC_W-1:0] crc_q;

  assign head_ready = half_ready_i[read_half_q];
  assign head_raw = half_raw_i[read_half_q];
  assign trailer_beat = half_payload_beats_i[read_half_q*BEATS_W+:BEATS_W] + HEADER_BEATS[BEATS_W-1:0];

  // a beat is issued only when the output buffer has room for it, so none is dropped
  assign out_committed = {1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, fetch_valid_q} +
      {{OUT_COUNT_W{1'b0}}, data_valid_q};
  assign issue = head_ready && (out_committed < OUT_DEPTH[OUT_COUNT_W:0]);
  assign issue_trailer = issue && (beat_q == trailer_beat);

  assign store_rd_en_o = issue && !issue_trailer;
  assign store_rd_addr_o = {
    read_half_q,
    ((head_raw && beat_q >= HEADER_BEATS[BEATS_W-1:0]) ?
      (beat_q + RAW_OFFSET[BEATS_W-1:0]) : beat_q)
  };
  assign read_release_o = issue_trailer;
  assign read_half_o = read_half_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
      beat_q <= {BEATS_W{1'b0}};
      fetch_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      if (issue_trailer) begin
        beat_q <= {BEATS_W{1'b0}};
        read_half_q <= !read_half_q;
      end else if (issue) begin
        beat_q <= beat_q + 1'b1;
      end
      fetch_valid_q <= issue;
      data_valid_q  <= fetch_valid_q;
    end
  end

  always @(posedge clk_i) begin
    if (issue) begin
      fetch_trailer_q <= issue_trailer;
      fetch_first_q <= (beat_q == {BEATS_W{1'b0}});
      fetch_frame_end_q <= half_frame_end_i[read_half_q];
    end
    if (fetch_valid_q) begin
      data_trailer_q <= fetch_trailer_q;
      data_first_q <= fetch_first_q;
      data_frame_end_q <= fetch_frame_end_q;
      data_q <= store_rd_data_i;
    end
  end

  // crc of header and payload
  wire [ CRC_W-1:0] crc_start;
  wire [ CRC_W-1:0] crc_next;
  wire [BEAT_W-1:0] out_beat;

  assign crc_start = data_first_q ? CRC_INIT : crc_q;
  assign out_beat  = data_trailer_q ? {{(BEAT_W - CRC_W) {1'b0}}, crc_q ^ CRC_XOR_OUT} : data_q;

  fb_crc32 u_crc (
      .crc_i (crc_start),
      .data_i(data_q),
      .crc_o (crc_next)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else if (data_valid_q && !data_trailer_q) begin
      crc_q <= crc_next;
    end
  end

  wire [OUT_W-1:0] out_data;

  fb_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(data_valid_q),
      .in_ready_o(),
      .in_data_i({data_frame_end_q, data_trailer_q, out_beat}),
      .out_valid_o(pack_tx_tvalid_o),
      .out_ready_i(txm_tx_tready_i),
      .out_data_o(out_data),
      .count_o(out_count)
  );

  assign pack_tx_tdata_o = out_data[BEAT_W-1:0];
  assign pack_tx_tlast_o = out_data[BEAT_W];
  assign pack_tx_frame_end_o = out_data[BEAT_W+1];
  assign read_busy_o = head_ready || fetch_valid_q || data_valid_q || pack_tx_tvalid_o;

endmodule
