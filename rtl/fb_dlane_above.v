module fb_dlane_above #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    start_i,
    band_i,
    p0_i,
    words_i,
    sw_i,
    drop_i,
    active_i,
    lb_word_valid_i,
    lb_word_ready_o,
    lb_word_above_i,
    low_x_i,
    next_x_i,
    target_x_i,
    base_o,
    shift_o,
    taken_all_o,
    n_rb_o,
    n_rc_o,
    n_rd_o,
    n_words_ok_o,
    ri_rb_o,
    ri_word_ok_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"

  localparam integer X_W = PX_X_W + 1;
  localparam integer SLOT_PX = 4 * PX_PER_WORD;

  input wire clk_i;
  input wire rst_ni;

  input wire start_i;
  input wire band_i;
  input wire [PX_W-1:0] p0_i;
  input wire [WORD_ADDR_W:0] words_i;
  input wire [X_W-1:0] sw_i;
  input wire drop_i;
  input wire active_i;

  input wire lb_word_valid_i;
  output wire lb_word_ready_o;
  input wire [WORD_W-1:0] lb_word_above_i;

  input wire [X_W-1:0] low_x_i;
  input wire [X_W-1:0] next_x_i;
  input wire [X_W-1:0] target_x_i;
  output wire [WORD_ADDR_W:0] base_o;
  output wire shift_o;
  output wire taken_all_o;
  output wire [PX_W-1:0] n_rb_o;
  output wire [PX_W-1:0] n_rc_o;
  output wire [PX_W-1:0] n_rd_o;
  output wire n_words_ok_o;
  output wire [PX_W-1:0] ri_rb_o;
  output wire ri_word_ok_o;

  // row above: four word slots, slot 1 holds word base_q
  reg [WORD_W-1:0] slot_q[0:3];
  reg [3:0] slot_valid_q;
  reg [WORD_ADDR_W:0] base_q;
  reg [WORD_ADDR_W:0] taken_q;

  wire [SLOT_PX*PX_W-1:0] slot_pixels;
  wire slot_shift;
  wire word_take;
  reg [3:0] valid_next;
  reg [WORD_W-1:0] slot_next[0:3];
  reg placed;
  integer s;

  assign slot_pixels = {slot_q[3], slot_q[2], slot_q[1], slot_q[0]};
  assign slot_shift = (low_x_i[X_W-1:3] > {{(X_W - 4 - WORD_ADDR_W) {1'b0}}, base_q}) && slot_valid_q[2];
  assign lb_word_ready_o = (taken_q < words_i) && (drop_i || !slot_valid_q[3]) && active_i;
  assign word_take = lb_word_ready_o && lb_word_valid_i;

  function automatic [PX_W-1:0] window_pixel;
    input [SLOT_PX*PX_W-1:0] pixels;
    input [4:0] x;
    input [1:0] base;
    reg [4:0] index;
    begin
      index = x + 5'd8 - {base, 3'b000};
      window_pixel = pixels[index*PX_W+:PX_W];
    end
  endfunction

  always @(*) begin
    for (s = 0; s < 4; s = s + 1) begin
      slot_next[s] = slot_q[s];
    end
    valid_next = slot_valid_q;
    if (slot_shift) begin
      for (s = 0; s < 3; s = s + 1) begin
        slot_next[s] = slot_q[s+1];
      end
      valid_next = {1'b0, slot_valid_q[3:1]};
    end
    placed = 1'b0;
    for (s = 1; s < 4; s = s + 1) begin
      if (word_take && !drop_i && !placed && !valid_next[s]) begin
        slot_next[s] = band_i ? {PX_PER_WORD{p0_i}} : lb_word_above_i;
        valid_next[s] = 1'b1;
        placed = 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 4'd0;
      base_q <= {(WORD_ADDR_W + 1) {1'b0}};
      taken_q <= {(WORD_ADDR_W + 1) {1'b0}};
    end else if (start_i) begin
      slot_valid_q <= 4'd0;
      base_q <= {(WORD_ADDR_W + 1) {1'b0}};
      taken_q <= {(WORD_ADDR_W + 1) {1'b0}};
    end else begin
      slot_valid_q <= valid_next;
      if (slot_shift) begin
        base_q <= base_q + 1'b1;
      end
      if (word_take) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    for (s = 0; s < 4; s = s + 1) begin
      slot_q[s] <= slot_next[s];
    end
  end

  // neighbourhood of next_x_i
  wire [PX_W-1:0] n_rb_raw;
  wire [PX_W-1:0] n_rc_raw;
  wire [PX_W-1:0] n_rd_raw;
  wire [ X_W-1:0] n_right_x;
  wire [ X_W-4:0] n_right_word;
  wire [ X_W-1:0] n_left_x;
  wire [ X_W-1:0] n_next_x;

  assign n_left_x = next_x_i - 1'b1;
  assign n_next_x = next_x_i + 1'b1;
  assign n_rb_raw = window_pixel(slot_pixels, next_x_i[4:0], base_q[1:0]);
  assign n_rc_raw = window_pixel(slot_pixels, n_left_x[4:0], base_q[1:0]);
  assign n_rd_raw = window_pixel(slot_pixels, n_next_x[4:0], base_q[1:0]);
  assign n_rb_o = n_rb_raw;
  assign n_rc_o = (next_x_i == {X_W{1'b0}}) ? n_rb_raw : n_rc_raw;
  assign n_rd_o = (next_x_i == sw_i - 1'b1) ? n_rb_raw : n_rd_raw;
  assign n_right_x = (next_x_i == sw_i - 1'b1) ? next_x_i : next_x_i + 1'b1;
  assign n_right_word = n_right_x[X_W-1:3] - {{(X_W - 4 - WORD_ADDR_W) {1'b0}}, base_q};
  assign n_words_ok_o = ((n_right_word == 7'd0) && slot_valid_q[1]) ||
      ((n_right_word == 7'd1) && slot_valid_q[2]) || ((n_right_word == 7'd2) && slot_valid_q[3]);

  // Rb at the end of a run
  wire [X_W-4:0] ri_word;

  assign ri_word = target_x_i[X_W-1:3] - {{(X_W - 4 - WORD_ADDR_W) {1'b0}}, base_q};
  assign ri_word_ok_o = ((ri_word == 7'd0) && slot_valid_q[1]) || ((ri_word == 7'd1) && slot_valid_q[2]) ||
      ((ri_word == 7'd2) && slot_valid_q[3]);
  assign ri_rb_o = window_pixel(slot_pixels, target_x_i[4:0], base_q[1:0]);

  assign base_o = base_q;
  assign shift_o = slot_shift;
  assign taken_all_o = taken_q == words_i;

  wire unused_x;
  assign unused_x = ^{low_x_i[2:0], n_right_x[2:0], n_left_x[X_W-1:5], n_next_x[X_W-1:5]};

endmodule
