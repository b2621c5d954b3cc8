module fb_dlane_above #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    start_i,
    band_i,
    p0_i,
    xform_i,
    c0_i,
    words_i,
    sw_i,
    drop_i,
    active_i,
    lb_word_valid_i,
    lb_word_ready_o,
    lb_word_above_i,
    lb_word_base_above_i,
    lb_word_base_i,
    low_x_i,
    next_x_i,
    target_x_i,
    base_o,
    shift_o,
    taken_all_o,
    n_rb_o,
    n_rc_o,
    n_rd_o,
    n_gp_o,
    n_g_o,
    n_ra0_o,
    n_words_ok_o,
    ri_rb_o,
    ri_g_o,
    ri_word_ok_o,
    fill_x_i,
    fill_base_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"

  localparam integer X_W = PX_X_W + 1;
  localparam integer SLOT_PX = 4 * PX_PER_WORD;
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer NB_W = PX_W + XF;
  localparam integer NB_WORD_W = PX_PER_WORD * NB_W;

  input wire clk_i;
  input wire rst_ni;

  input wire start_i;
  input wire band_i;
  input wire [PX_W-1:0] p0_i;
  input wire xform_i;
  input wire [PX_W-1:0] c0_i;
  input wire [WORD_ADDR_W:0] words_i;
  input wire [X_W-1:0] sw_i;
  input wire drop_i;
  input wire active_i;

  input wire lb_word_valid_i;
  output wire lb_word_ready_o;
  input wire [WORD_W-1:0] lb_word_above_i;
  input wire [WORD_W-1:0] lb_word_base_above_i;
  input wire [WORD_W-1:0] lb_word_base_i;

  input wire [X_W-1:0] low_x_i;
  input wire [X_W-1:0] next_x_i;
  input wire [X_W-1:0] target_x_i;
  output wire [WORD_ADDR_W:0] base_o;
  output wire shift_o;
  output wire taken_all_o;
  output wire [NB_W-1:0] n_rb_o;
  output wire [NB_W-1:0] n_rc_o;
  output wire [NB_W-1:0] n_rd_o;
  output wire [PX_W-1:0] n_gp_o;
  output wire [PX_W-1:0] n_g_o;
  output reg [PX_W-1:0] n_ra0_o;
  output wire n_words_ok_o;
  output wire [NB_W-1:0] ri_rb_o;
  output wire [PX_W-1:0] ri_g_o;
  input wire [X_W-1:0] fill_x_i;
  output wire [WORD_W-1:0] fill_base_o;
  output wire ri_word_ok_o;

  // row above: four word slots, slot 1 holds word base_q; under the transform a slot holds the
  // differences with component 0's row above, and a second set holds component 0's current row
  reg [NB_WORD_W-1:0] slot_q[0:3];
  reg [3:0] slot_valid_q;
  reg [WORD_ADDR_W:0] base_q;
  reg [WORD_ADDR_W:0] taken_q;

  wire [SLOT_PX*NB_W-1:0] slot_pixels;
  wire slot_shift;
  wire word_take;
  reg [3:0] valid_next;
  reg [NB_WORD_W-1:0] slot_next[0:3];
  reg [NB_WORD_W-1:0] word_value;
  reg [3:0] place_hot;
  reg placed;
  integer s;

  assign slot_pixels = {slot_q[3], slot_q[2], slot_q[1], slot_q[0]};
  assign slot_shift = (low_x_i[X_W-1:3] > {{(X_W - 4 - WORD_ADDR_W) {1'b0}}, base_q}) && slot_valid_q[2];
  assign lb_word_ready_o = (taken_q < words_i) && (drop_i || !slot_valid_q[3]) && active_i;
  assign word_take = lb_word_ready_o && lb_word_valid_i;

  function automatic [NB_W-1:0] window_pixel;
    input [SLOT_PX*NB_W-1:0] pixels;
    input [4:0] x;
    input [1:0] base;
    reg [4:0] index;
    begin
      index = x + 5'd8 - {base, 3'b000};
      window_pixel = pixels[index*NB_W+:NB_W];
    end
  endfunction

  function automatic [4:0] window_index;
    input [4:0] x;
    input [1:0] base;
    begin
      window_index = x + 5'd8 - {base, 3'b000};
    end
  endfunction

  // the word as it is placed: own values, or differences under the transform; on a band's first line
  // the row above of every component is its constant, so the difference is c(k) - c(0)
  wire [WORD_W-1:0] own_word;
  wire [WORD_W-1:0] base_above_word;

  assign own_word = band_i ? {PX_PER_WORD{p0_i}} : lb_word_above_i;
  assign base_above_word = band_i ? {PX_PER_WORD{c0_i}} : lb_word_base_above_i;

  generate
    if (XF != 0) begin : g_diff
      integer p;
      always @(*) begin
        for (p = 0; p < PX_PER_WORD; p = p + 1) begin
          word_value[p*NB_W+:NB_W] = xform_i ?
              ({1'b0, own_word[p*PX_W+:PX_W]} - {1'b0, base_above_word[p*PX_W+:PX_W]}) :
              {1'b0, own_word[p*PX_W+:PX_W]};
        end
      end
    end else begin : g_own
      wire unused_base;
      assign unused_base = ^{xform_i, base_above_word};
      always @(*) begin
        word_value = own_word;
      end
    end
  endgenerate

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
    place_hot = 4'd0;
    for (s = 1; s < 4; s = s + 1) begin
      if (word_take && !drop_i && !placed && !valid_next[s]) begin
        slot_next[s] = word_value;
        valid_next[s] = 1'b1;
        placed = 1'b1;
        place_hot[s] = 1'b1;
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
  wire [NB_W-1:0] n_rb_raw;
  wire [NB_W-1:0] n_rc_raw;
  wire [NB_W-1:0] n_rd_raw;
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

  // component 0 at x and x - 1 under the transform, and at x - 1 = -1 its row above at 0, which
  // makes Ra at x = 0 the own row above; Ra' is then Rb' as the edge rule says
  wire first_take;

  assign first_take = word_take && !drop_i && (taken_q == {(WORD_ADDR_W + 1) {1'b0}});

  always @(posedge clk_i) begin
    if (first_take) begin
      n_ra0_o <= own_word[PX_W-1:0];
    end
  end

  generate
    if (XF != 0) begin : g_base
      integer p;
      reg [WORD_W-1:0] g_slot_q[0:3];
      reg [WORD_W-1:0] g_next[0:3];
      reg [PX_W-1:0] gp0_q;
      wire [SLOT_PX*PX_W-1:0] g_pixels;
      wire [PX_W-1:0] g_left;

      always @(*) begin
        for (p = 0; p < 4; p = p + 1) begin
          g_next[p] = g_slot_q[p];
        end
        if (slot_shift) begin
          for (p = 0; p < 3; p = p + 1) begin
            g_next[p] = g_slot_q[p+1];
          end
        end
        for (p = 1; p < 4; p = p + 1) begin
          if (place_hot[p]) begin
            g_next[p] = xform_i ? lb_word_base_i : {WORD_W{1'b0}};
          end
        end
      end

      always @(posedge clk_i) begin
        for (p = 0; p < 4; p = p + 1) begin
          g_slot_q[p] <= g_next[p];
        end
        if (first_take) begin
          gp0_q <= xform_i ? base_above_word[PX_W-1:0] : {PX_W{1'b0}};
        end
      end

      assign g_pixels = {g_slot_q[3], g_slot_q[2], g_slot_q[1], g_slot_q[0]};
      assign n_g_o = g_pixels[window_index(next_x_i[4:0], base_q[1:0])*PX_W+:PX_W];
      assign g_left = g_pixels[window_index(n_left_x[4:0], base_q[1:0])*PX_W+:PX_W];
      assign n_gp_o = (next_x_i == {X_W{1'b0}}) ? gp0_q : g_left;
      assign ri_g_o = g_pixels[window_index(target_x_i[4:0], base_q[1:0])*PX_W+:PX_W];

      // component 0's word under a run's fill, slot 1 or the one after it
      wire [1:0] fill_slot;
      assign fill_slot = fill_x_i[4:3] - base_q[1:0] + 2'd1;
      assign fill_base_o = g_slot_q[fill_slot];
    end else begin : g_no_base
      wire unused_base_row;
      assign unused_base_row = ^{lb_word_base_i, place_hot, fill_x_i};
      assign fill_base_o = {WORD_W{1'b0}};
      assign n_g_o  = {PX_W{1'b0}};
      assign n_gp_o = {PX_W{1'b0}};
      assign ri_g_o = {PX_W{1'b0}};
    end
  endgenerate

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
  assign unused_x = ^{
    low_x_i[2:0], n_right_x[2:0], n_left_x[X_W-1:5], n_next_x[X_W-1:5], fill_x_i[X_W-1:5], fill_x_i[2:0]
  };

endmodule
