module fb_pack_coded #(
    parameter integer INDEX_W = 7
) (
    clk_i,
    rst_ni,
    line_start_i,
    eol_take_i,
    code_take_i,
    genc_tok_bits_i,
    genc_tok_len_i,
    line_raw_bits_i,
    coded_write_i,
    coded_pend_o,
    coded_word_o,
    coded_index_o,
    coded_count_o,
    line_raw_o,
    eol_seen_o
);

  `include "fb_defs.vh"

  localparam integer COUNT_W = PKT_LEN_W + 1;
  localparam integer FILL_W = 7;
  localparam integer CODED_WINDOW_W = BEAT_W + TOKEN_W;
  localparam integer SHIFT_W = 8;

  input wire clk_i;
  input wire rst_ni;
  input wire line_start_i;
  input wire eol_take_i;
  input wire code_take_i;
  input wire [TOKEN_W-1:0] genc_tok_bits_i;
  input wire [TOKEN_LEN_W-1:0] genc_tok_len_i;
  input wire [COUNT_W-1:0] line_raw_bits_i;
  input wire coded_write_i;
  output reg coded_pend_o;
  output reg [BEAT_W-1:0] coded_word_o;
  output reg [INDEX_W-1:0] coded_index_o;
  output reg [COUNT_W-1:0] coded_count_o;
  output reg line_raw_o;
  output reg eol_seen_o;

  reg [BEAT_W-1:0] coded_acc_q;
  reg [FILL_W-1:0] coded_fill_q;
  reg [COUNT_W-1:0] room_q;

  // token placed after the bits already held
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
  assign coded_count_next = coded_count_o + {{(COUNT_W - TOKEN_LEN_W) {1'b0}}, genc_tok_len_i};
  // room_q is the raw size less the coded count, kept beside the count so the check is short
  assign coded_overflow = ({{(COUNT_W - TOKEN_LEN_W) {1'b0}}, genc_tok_len_i} > room_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_pend_o <= 1'b0;
      coded_index_o <= {INDEX_W{1'b0}};
      coded_fill_q <= {FILL_W{1'b0}};
      coded_count_o <= {COUNT_W{1'b0}};
      room_q <= {COUNT_W{1'b0}};
      line_raw_o <= 1'b0;
      eol_seen_o <= 1'b0;
    end else begin
      if (coded_write_i) begin
        coded_pend_o  <= 1'b0;
        coded_index_o <= coded_index_o + 1'b1;
      end
      if (line_start_i) begin
        coded_index_o <= {INDEX_W{1'b0}};
        coded_fill_q <= {FILL_W{1'b0}};
        coded_count_o <= {COUNT_W{1'b0}};
        room_q <= line_raw_bits_i;
        line_raw_o <= 1'b0;
        eol_seen_o <= 1'b0;
      end else if (eol_take_i) begin
        eol_seen_o <= 1'b1;
        if (!line_raw_o && coded_fill_q != {FILL_W{1'b0}}) begin
          coded_pend_o <= 1'b1;
        end
      end else if (code_take_i && !line_raw_o) begin
        if (coded_overflow) begin
          line_raw_o <= 1'b1;
        end else begin
          coded_count_o <= coded_count_next;
          room_q <= room_q - {{(COUNT_W - TOKEN_LEN_W) {1'b0}}, genc_tok_len_i};
          coded_fill_q  <= coded_fill_next[FILL_W-1:0];
          if (coded_word_full) begin
            coded_pend_o <= 1'b1;
          end
        end
      end
    end
  end

  // words leave in stream order
  always @(posedge clk_i) begin
    if (eol_take_i) begin
      coded_word_o <= coded_acc_q;
    end else if (code_take_i && !line_raw_o && !coded_overflow) begin
      if (coded_word_full) begin
        coded_word_o <= coded_window[CODED_WINDOW_W-1-:BEAT_W];
        coded_acc_q  <= {coded_window[TOKEN_W-1:0], {(BEAT_W - TOKEN_W) {1'b0}}};
      end else begin
        coded_acc_q <= coded_window[CODED_WINDOW_W-1-:BEAT_W];
      end
    end else if (line_start_i) begin
      coded_acc_q <= {BEAT_W{1'b0}};
    end
  end

endmodule
