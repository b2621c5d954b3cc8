module fb_wdma_pack #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    start_i,
    start_lane_i,
    start_offset_i,
    start_words_i,
    start_container_i,
    pack_idle_o,
    pack_free_o,
    wdma_rd_req_o,
    wdma_rd_word_o,
    lb_rd_gnt_i,
    lb_rd_valid_i,
    lb_rd_data_i,
    beat_valid_o,
    beat_ready_i,
    beat_data_o,
    beat_strb_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_dec.vh"

  // the line buffer hands over two words, 16 pixels, a cycle
  localparam integer WORDS_W = WORD_ADDR_W + 1;
  localparam integer PAIRS_W = WB_WORD_ADDR_W + 1;
  localparam integer PAIR_PX = 2 * PX_PER_WORD;
  localparam integer WB_WORD_W = 2 * WORD_W;
  localparam integer WORD_BYTES_MAX = 32;
  localparam integer WORD_BYTES_W = 6;
  localparam integer SPAN_BYTES = AXI_STRB_W + WORD_BYTES_MAX;
  localparam integer SPAN_POS_W = BEAT_OFFSET_W + 1;
  localparam integer BEAT_FIFO_W = AXI_DATA_W + AXI_STRB_W;
  localparam integer BEAT_DEPTH = 8;
  localparam integer BEAT_HALF_DEPTH = BEAT_DEPTH / 2;
  localparam integer BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam integer BEAT_HALF_COUNT_W = $clog2(BEAT_HALF_DEPTH + 1);
  localparam integer FLIGHT_W = 3;
  localparam integer CREDIT_W = BEAT_COUNT_W + 1;
  localparam integer CREDIT_LIMIT_INT = BEAT_DEPTH - 2;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_LIMIT_INT[CREDIT_W-1:0];
  localparam integer PX_FIELD_W = 16;

  input wire clk_i;
  input wire rst_ni;
  input wire start_i;
  input wire [LANE_IDX_W-1:0] start_lane_i;
  input wire [BEAT_OFFSET_W-1:0] start_offset_i;
  input wire [WORDS_W-1:0] start_words_i;
  input wire [CONTAINER_W-1:0] start_container_i;
  output wire pack_idle_o;
  output wire pack_free_o;
  output wire [LANES-1:0] wdma_rd_req_o;
  output wire [WB_WORD_ADDR_W-1:0] wdma_rd_word_o;
  input wire [LANES-1:0] lb_rd_gnt_i;
  input wire [LANES-1:0] lb_rd_valid_i;
  input wire [LANES*WB_WORD_W-1:0] lb_rd_data_i;
  output wire beat_valid_o;
  input wire beat_ready_i;
  output wire [AXI_DATA_W-1:0] beat_data_o;
  output wire [AXI_STRB_W-1:0] beat_strb_o;

  integer i;

  reg [LANE_IDX_W-1:0] fetch_lane_q;
  reg [PAIRS_W-1:0] fetch_pairs_q;
  reg [PAIRS_W-1:0] requested_q;
  reg next_valid_q;
  reg [LANE_IDX_W-1:0] next_lane_q;
  reg [PAIRS_W-1:0] next_pairs_q;
  reg next_odd_q;
  reg [CONTAINER_W-1:0] next_container_q;
  reg [BEAT_OFFSET_W-1:0] next_offset_q;
  reg running_q;
  reg [LANE_IDX_W-1:0] lane_q;
  reg [PAIRS_W-1:0] pairs_q;
  reg odd_q;
  reg [PAIRS_W-1:0] assembled_q;
  reg [CONTAINER_W-1:0] container_q;
  reg [FLIGHT_W-1:0] flight_q;
  reg [BEAT_OFFSET_W-1:0] pos_q;
  reg [AXI_DATA_W-1:0] acc_q;
  reg [AXI_STRB_W-1:0] acc_strb_q;

  wire [BEAT_COUNT_W-1:0] beat_count;
  wire beat_room;
  reg beat_wr_sel_q;
  reg beat_rd_sel_q;
  wire [1:0] beat_in_ready;
  wire [1:0] beat_in_valid;
  wire [1:0] beat_out_valid;
  wire [BEAT_FIFO_W-1:0] beat_out_data[0:1];
  wire [BEAT_HALF_COUNT_W-1:0] beat_half_count[0:1];
  wire [BEAT_FIFO_W-1:0] beat_first;
  wire [BEAT_FIFO_W-1:0] beat_second;
  wire [CREDIT_W-1:0] credit_used;
  wire fetching;
  wire request;
  wire lane_gnt;
  wire grant;
  wire fetch_end;
  wire word_valid;
  wire [WB_WORD_W-1:0] word;
  wire last_word;
  wire half_word;
  wire line_end;
  wire load;
  // only the pair count of the rounded word count is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS_W-1:0] start_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAIRS_W-1:0] start_pairs;
  reg [8*WORD_BYTES_MAX-1:0] word_bytes;
  reg [WORD_BYTES_W-1:0] word_size;
  reg [PX_FIELD_W-1:0] px;
  wire [WORD_BYTES_MAX-1:0] word_strb;
  wire [8*SPAN_BYTES-1:0] span_data;
  wire [SPAN_BYTES-1:0] span_strb;
  wire [SPAN_POS_W-1:0] span_end;
  wire beat_full;
  wire span_rest;
  wire push_first;
  wire push_second;

  // words are read up to one line ahead of packing. the beat buffer keeps room for every word in
  // flight and for the extra beat that the last word of the line packed, and of the line read ahead,
  // can leave
  assign credit_used = {1'b0, beat_count} + {{(CREDIT_W - FLIGHT_W) {1'b0}}, flight_q} +
                       {{(CREDIT_W - 1) {1'b0}}, next_valid_q};
  assign fetching = requested_q != fetch_pairs_q;
  assign request = fetching && beat_room && (credit_used <= CREDIT_LIMIT);
  assign wdma_rd_req_o = request ? ({{(LANES - 1) {1'b0}}, 1'b1} << fetch_lane_q) : {LANES{1'b0}};
  assign wdma_rd_word_o = requested_q[WB_WORD_ADDR_W-1:0];
  assign grant = request && lane_gnt;

  // the next line's reads follow the last read of a line in the next cycle
  assign fetch_end = !fetching || (grant && ((requested_q + 1'b1) == fetch_pairs_q));

  // the lane index has exactly as many values as there are lanes, and one lane needs none
  generate
    if (LANES > 1) begin : g_lane_select
      assign lane_gnt = lb_rd_gnt_i[fetch_lane_q];
      assign word_valid = running_q && lb_rd_valid_i[lane_q];
      assign word = lb_rd_data_i[lane_q*WB_WORD_W+:WB_WORD_W];
    end else begin : g_one_lane
      assign lane_gnt = lb_rd_gnt_i[0];
      assign word_valid = running_q && lb_rd_valid_i[0];
      assign word = lb_rd_data_i;
      // verilator lint_off UNUSEDSIGNAL
      wire lane_unused;
      assign lane_unused = ^{lane_q[0], fetch_lane_q[0], next_lane_q[0]};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate
  assign last_word = (assembled_q + 1'b1) == pairs_q;
  assign start_rounded = start_words_i + 1'b1;
  assign start_pairs = start_rounded[WORDS_W-1:1];

  // an odd word count leaves one word in the last pair
  assign half_word = last_word && odd_q;
  assign pack_idle_o = !running_q && !fetching && !next_valid_q;
  assign pack_free_o = fetch_end && (!next_valid_q || load);

  // a line's last word can leave two beats, so the next line's first word follows it at once
  assign line_end = word_valid && last_word;
  assign load = next_valid_q && (!running_q || line_end);

  // container packing, little endian
  always @* begin
    word_bytes = {(8 * WORD_BYTES_MAX) {1'b0}};
    for (i = 0; i < PAIR_PX; i = i + 1) begin
      px = {PX_FIELD_W{1'b0}};
      if (!half_word || (i < PX_PER_WORD)) begin
        px[MAX_BITS-1:0] = word[i*MAX_BITS+:MAX_BITS];
      end
      case (container_q)
        CONTAINER_8: word_bytes[i*8+:8] = px[7:0];
        CONTAINER_10: word_bytes[i*10+:10] = px[9:0];
        CONTAINER_12: word_bytes[i*12+:12] = px[11:0];
        default: word_bytes[i*16+:16] = px;
      endcase
    end
    case (container_q)
      CONTAINER_8: word_size = 6'd16;
      CONTAINER_10: word_size = 6'd20;
      CONTAINER_12: word_size = 6'd24;
      default: word_size = 6'd32;
    endcase
    if (half_word) begin
      word_size = word_size >> 1;
    end
  end

  assign word_strb = ~({WORD_BYTES_MAX{1'b1}} << word_size);

  // place the word after the bytes already held for the current beat
  assign span_data = {{(8 * WORD_BYTES_MAX) {1'b0}}, acc_q} |
                     ({{(8 * AXI_STRB_W) {1'b0}}, word_bytes} << {pos_q, 3'b000});
  assign span_strb = {{WORD_BYTES_MAX{1'b0}}, acc_strb_q} |
                     ({{AXI_STRB_W{1'b0}}, word_strb} << pos_q);
  assign span_end = {1'b0, pos_q} + word_size;
  assign beat_full = span_end[SPAN_POS_W-1];
  assign span_rest = span_end[BEAT_OFFSET_W-1:0] != {BEAT_OFFSET_W{1'b0}};

  assign push_first = word_valid && (beat_full || last_word);
  assign push_second = word_valid && last_word && beat_full && span_rest;
  assign beat_first = {span_strb[AXI_STRB_W-1:0], span_data[AXI_DATA_W-1:0]};
  assign beat_second = {span_strb[SPAN_BYTES-1:AXI_STRB_W], span_data[8*SPAN_BYTES-1:AXI_DATA_W]};

  // word reads
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pairs_q <= {PAIRS_W{1'b0}};
      requested_q <= {PAIRS_W{1'b0}};
      next_valid_q <= 1'b0;
      flight_q <= {FLIGHT_W{1'b0}};
    end else begin
      if (grant && !word_valid) begin
        flight_q <= flight_q + 1'b1;
      end else if (word_valid && !grant) begin
        flight_q <= flight_q - 1'b1;
      end
      if (start_i) begin
        fetch_pairs_q <= start_pairs;
        requested_q <= {PAIRS_W{1'b0}};
      end else if (grant) begin
        requested_q <= requested_q + 1'b1;
      end
      if (start_i) begin
        next_valid_q <= 1'b1;
      end else if (load) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (start_i) begin
      fetch_lane_q <= start_lane_i;
      next_lane_q <= start_lane_i;
      next_pairs_q <= start_pairs;
      next_odd_q <= start_words_i[0];
      next_container_q <= start_container_i;
      next_offset_q <= start_offset_i;
    end
  end

  // packing
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      assembled_q <= {PAIRS_W{1'b0}};
      pos_q <= {BEAT_OFFSET_W{1'b0}};
      acc_strb_q <= {AXI_STRB_W{1'b0}};
    end else begin
      if (load) begin
        running_q <= 1'b1;
        assembled_q <= {PAIRS_W{1'b0}};
        pos_q <= next_offset_q;
        acc_strb_q <= {AXI_STRB_W{1'b0}};
      end else if (line_end) begin
        running_q <= 1'b0;
        acc_strb_q <= {AXI_STRB_W{1'b0}};
      end else if (word_valid) begin
        assembled_q <= assembled_q + 1'b1;
        pos_q <= span_end[BEAT_OFFSET_W-1:0];
        if (beat_full) begin
          acc_strb_q <= span_strb[SPAN_BYTES-1:AXI_STRB_W];
        end else begin
          acc_strb_q <= span_strb[AXI_STRB_W-1:0];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (load) begin
      lane_q <= next_lane_q;
      pairs_q <= next_pairs_q;
      odd_q <= next_odd_q;
      container_q <= next_container_q;
      acc_q <= {AXI_DATA_W{1'b0}};
    end else if (word_valid) begin
      if (beat_full) begin
        acc_q <= span_data[8*SPAN_BYTES-1:AXI_DATA_W];
      end else begin
        acc_q <= span_data[AXI_DATA_W-1:0];
      end
    end
  end

  // beat buffer: two queues taking beats in turn, so a line's last word can push two beats at once
  assign beat_in_valid[0] = beat_wr_sel_q ? push_second : push_first;
  assign beat_in_valid[1] = beat_wr_sel_q ? push_first : push_second;
  assign beat_room = &beat_in_ready;
  assign beat_count = {1'b0, beat_half_count[0]} + {1'b0, beat_half_count[1]};
  assign beat_valid_o = beat_out_valid[beat_rd_sel_q];
  assign {beat_strb_o, beat_data_o} = beat_out_data[beat_rd_sel_q];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_wr_sel_q <= 1'b0;
      beat_rd_sel_q <= 1'b0;
    end else begin
      if (push_first && !push_second) begin
        beat_wr_sel_q <= !beat_wr_sel_q;
      end
      if (beat_valid_o && beat_ready_i) begin
        beat_rd_sel_q <= !beat_rd_sel_q;
      end
    end
  end

  fb_fifo #(
      .WIDTH(BEAT_FIFO_W),
      .DEPTH(BEAT_HALF_DEPTH)
  ) u_beats_even (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_in_valid[0]),
      .in_ready_o(beat_in_ready[0]),
      .in_data_i(beat_wr_sel_q ? beat_second : beat_first),
      .out_valid_o(beat_out_valid[0]),
      .out_ready_i(beat_ready_i && !beat_rd_sel_q),
      .out_data_o(beat_out_data[0]),
      .count_o(beat_half_count[0])
  );

  fb_fifo #(
      .WIDTH(BEAT_FIFO_W),
      .DEPTH(BEAT_HALF_DEPTH)
  ) u_beats_odd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_in_valid[1]),
      .in_ready_o(beat_in_ready[1]),
      .in_data_i(beat_wr_sel_q ? beat_first : beat_second),
      .out_valid_o(beat_out_valid[1]),
      .out_ready_i(beat_ready_i && beat_rd_sel_q),
      .out_data_o(beat_out_data[1]),
      .count_o(beat_half_count[1])
  );

endmodule
