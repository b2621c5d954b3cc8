module fb_pack_raw #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer INDEX_W = 7
) (
    clk_i,
    rst_ni,
    line_start_i,
    line_open_i,
    line_bits_i,
    line_sw_i,
    ctx_px_valid_i,
    pack_px_ready_o,
    ctx_px_count_i,
    ctx_px_data_i,
    raw_write_i,
    raw_pend_o,
    raw_word_o,
    raw_index_o,
    raw_done_o,
    px_count_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"

  localparam integer FILL_W = 7;
  localparam integer SHIFT_W = 8;
  localparam integer RAW_WINDOW_W = 2 * BEAT_W;
  localparam integer CHUNK_LEN_W = 8;
  localparam integer SW_W = PX_X_W;
  localparam integer DEPTHS = MAX_BITS - BITS_MIN + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire line_start_i;
  input wire line_open_i;
  input wire [BITS_W-1:0] line_bits_i;
  input wire [SW_W-1:0] line_sw_i;
  input wire ctx_px_valid_i;
  output wire pack_px_ready_o;
  input wire [PX_COUNT_W-1:0] ctx_px_count_i;
  input wire [WORD_W-1:0] ctx_px_data_i;
  input wire raw_write_i;
  output reg raw_pend_o;
  output reg [BEAT_W-1:0] raw_word_o;
  output reg [INDEX_W-1:0] raw_index_o;
  output reg raw_done_o;
  output reg [SW_W-1:0] px_count_o;

  reg chunk_valid_q;
  reg [BEAT_W-1:0] chunk_q;
  reg [CHUNK_LEN_W-1:0] chunk_len_q;
  reg chunk_last_q;
  reg px_done_q;
  reg [BEAT_W-1:0] raw_acc_q;
  reg [FILL_W-1:0] raw_fill_q;
  // a copy of the fill for the word-full add, so the add does not wait for the shifter's fan-out
  (* keep *) reg [FILL_W-1:0] raw_sum_fill_q;
  reg raw_tail_q;

  // raw pixels at B bits each
  wire px_take;
  wire chunk_advance;
  wire raw_slot_free;
  wire [SW_W-1:0] px_count_next;
  reg [BEAT_W-1:0] chunk_next;
  integer depth_select;
  wire [DEPTHS*BEAT_W-1:0] chunk_by_depth;
  wire [WORD_W-1:0] px_masked;

  assign raw_slot_free = !raw_pend_o || raw_write_i;
  assign chunk_advance = !chunk_valid_q || (raw_slot_free && !raw_tail_q);
  assign pack_px_ready_o = line_open_i && !px_done_q && chunk_advance;
  assign px_take = ctx_px_valid_i && pack_px_ready_o;
  assign px_count_next = px_count_o + {{(SW_W - PX_COUNT_W) {1'b0}}, ctx_px_count_i};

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
      if (line_bits_i == BITS_MIN[BITS_W-1:0] + depth_select[BITS_W-1:0]) begin
        chunk_next = chunk_by_depth[depth_select*BEAT_W+:BEAT_W];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
      px_count_o <= {SW_W{1'b0}};
      px_done_q <= 1'b0;
    end else begin
      if (line_start_i) begin
        px_count_o <= {SW_W{1'b0}};
        px_done_q  <= 1'b0;
      end else if (px_take) begin
        px_count_o <= px_count_next;
        px_done_q  <= (px_count_next >= line_sw_i);
      end
      if (chunk_advance) begin
        chunk_valid_q <= px_take;
      end
    end
  end

  always @(posedge clk_i) begin
    if (px_take) begin
      chunk_q <= chunk_next;
      chunk_len_q <= ctx_px_count_i * line_bits_i;
      chunk_last_q <= (px_count_next >= line_sw_i);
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
  assign raw_fill_next = {2'b00, raw_sum_fill_q} + {1'b0, chunk_len_q};
  assign raw_word_full = raw_fill_next[FILL_W];
  assign raw_fill_left = raw_fill_next[FILL_W-1:0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_fill_q  <= {FILL_W{1'b0}};
      raw_sum_fill_q <= {FILL_W{1'b0}};
      raw_tail_q  <= 1'b0;
      raw_done_o  <= 1'b0;
      raw_pend_o  <= 1'b0;
      raw_index_o <= {INDEX_W{1'b0}};
    end else begin
      if (raw_write_i) begin
        raw_pend_o  <= 1'b0;
        raw_index_o <= raw_index_o + 1'b1;
      end
      if (line_start_i) begin
        raw_fill_q  <= {FILL_W{1'b0}};
        raw_sum_fill_q <= {FILL_W{1'b0}};
        raw_tail_q  <= 1'b0;
        raw_done_o  <= 1'b0;
        raw_index_o <= {INDEX_W{1'b0}};
      end else if (tail_take) begin
        raw_pend_o <= 1'b1;
        raw_tail_q <= 1'b0;
        raw_done_o <= 1'b1;
        raw_fill_q <= {FILL_W{1'b0}};
        raw_sum_fill_q <= {FILL_W{1'b0}};
      end else if (chunk_take) begin
        raw_fill_q <= raw_fill_left;
        raw_sum_fill_q <= raw_fill_left;
        if (raw_word_full) begin
          raw_pend_o <= 1'b1;
        end
        if (chunk_last_q) begin
          if (raw_fill_left != {FILL_W{1'b0}}) begin
            raw_tail_q <= 1'b1;
          end else begin
            raw_done_o <= 1'b1;
          end
        end
      end
    end
  end

  // words leave in stream order
  always @(posedge clk_i) begin
    if (tail_take) begin
      raw_word_o <= raw_acc_q;
    end else if (chunk_take) begin
      if (raw_word_full) begin
        raw_word_o <= raw_window[RAW_WINDOW_W-1-:BEAT_W];
        raw_acc_q  <= raw_window[BEAT_W-1:0];
      end else begin
        raw_acc_q <= raw_window[RAW_WINDOW_W-1-:BEAT_W];
      end
    end else if (line_start_i) begin
      raw_acc_q <= {BEAT_W{1'b0}};
    end
  end

endmodule
