module fb_dlane_owe #(
    parameter integer COLOR = 1,
    // slots of the line buffer, named by component and index in a color build
    parameter integer SLOT_W = 2
) (
    clk_i,
    rst_ni,
    owe_i,
    owe_extend_i,
    owe_zero_i,
    owe_first_i,
    owe_first_comp_i,
    owe_first_pos_i,
    owe_count_i,
    owe_tag_i,
    owe_width_i,
    owe_height_i,
    owe_mode_i,
    owe_cancel_i,
    retire_i,
    retire_tag_i,
    owe_room_o,
    cancel_last_o,
    above_slot_i,
    pin_mask_o,
    cw_valid_o,
    cw_desc_o,
    cw_height_o,
    cw_slot_o,
    cw_zero_o,
    cw_take_i,
    owe_busy_o
);

  `include "fb_defs.vh"
  `include "fb_bus.vh"
  `include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer DLINE_BASE_W = 1 + WIDTH_W + LINE_W + DEC_TAG_W;
  localparam integer DLINE_COLOR = ((COLOR != 0) && (DLINE_W >= DLINE_BASE_W + COMP_W + 1)) ? 1 : 0;
  localparam integer POS_W = OWE_COUNT_W;
  localparam integer SLOTS = 1 << SLOT_W;

  input wire clk_i;
  input wire rst_ni;

  // component-lines to conceal, from the line sequencer
  input wire owe_i;
  input wire owe_extend_i;
  input wire [COMPONENTS-1:0] owe_zero_i;
  input wire [LINE_W-1:0] owe_first_i;
  input wire [COMP_W-1:0] owe_first_comp_i;
  input wire [POS_W-1:0] owe_first_pos_i;
  input wire [OWE_COUNT_W-1:0] owe_count_i;
  input wire [DEC_TAG_W-1:0] owe_tag_i;
  input wire [WIDTH_W-1:0] owe_width_i;
  input wire [HEIGHT_W-1:0] owe_height_i;
  input wire [MODE_W-1:0] owe_mode_i;
  input wire owe_cancel_i;
  // a decoder frame start that retakes the tag of the runs drops them
  input wire retire_i;
  input wire [DEC_TAG_W-1:0] retire_tag_i;
  output wire owe_room_o;
  output wire cancel_last_o;

  // copies held in the line buffer, one row above for each component
  input wire [COMPONENTS*SLOT_W-1:0] above_slot_i;
  output reg [SLOTS-1:0] pin_mask_o;

  // next concealed component-line for the write dma
  output wire cw_valid_o;
  output wire [DLINE_W-1:0] cw_desc_o;
  output wire [HEIGHT_W-1:0] cw_height_o;
  output wire [SLOT_W-1:0] cw_slot_o;
  output wire cw_zero_o;
  input wire cw_take_i;
  output wire owe_busy_o;

  localparam integer COPY_W = COMPONENTS * SLOT_W;

  integer r;
  integer k;

  reg [OWE_RUNS-1:0] valid_q;
  reg [LINE_W-1:0] next_q[0:OWE_RUNS-1];
  reg [COMP_W-1:0] comp_q[0:OWE_RUNS-1];
  reg [POS_W-1:0] pos_q[0:OWE_RUNS-1];
  reg [OWE_COUNT_W-1:0] left_q[0:OWE_RUNS-1];
  reg [COMPONENTS-1:0] zero_q[0:OWE_RUNS-1];
  reg [COPY_W-1:0] slot_q[0:OWE_RUNS-1];
  reg [DEC_TAG_W-1:0] tag_q;
  reg [WIDTH_W-1:0] width_q;
  reg [HEIGHT_W-1:0] height_q;
  reg [POS_W-1:0] total_q;
  reg color_q;

  reg [OWE_RUNS-1:0] valid_d;
  reg [LINE_W-1:0] next_d[0:OWE_RUNS-1];
  reg [COMP_W-1:0] comp_d[0:OWE_RUNS-1];
  reg [POS_W-1:0] pos_d[0:OWE_RUNS-1];
  reg [OWE_COUNT_W-1:0] left_d[0:OWE_RUNS-1];
  reg [COMPONENTS-1:0] zero_d[0:OWE_RUNS-1];
  reg [COPY_W-1:0] slot_d[0:OWE_RUNS-1];

  // outcome 0 holds the head run, outcome 1 takes its next component-line
  reg [OWE_RUNS-1:0] valid_c[0:1];
  reg [LINE_W-1:0] next_c[0:2*OWE_RUNS-1];
  reg [COMP_W-1:0] comp_c[0:2*OWE_RUNS-1];
  reg [POS_W-1:0] pos_c[0:2*OWE_RUNS-1];
  reg [OWE_COUNT_W-1:0] left_c[0:2*OWE_RUNS-1];
  reg [COMPONENTS-1:0] zero_c[0:2*OWE_RUNS-1];
  reg [COPY_W-1:0] slot_c[0:2*OWE_RUNS-1];

  integer t;
  integer b;

  wire head_last;
  wire head_line_end;
  wire drop;

  assign drop = owe_cancel_i || (retire_i && (tag_q == retire_tag_i));

  assign head_last = left_q[0] == {{(OWE_COUNT_W - 1) {1'b0}}, 1'b1};
  assign head_line_end = !color_q || (comp_q[0] == 2'd2);

  // runs are written oldest first; a run that follows the newest with no decoded component-line
  // between only lengthens it
  always @* begin
    for (t = 0; t < 2; t = t + 1) begin
      b = t * OWE_RUNS;
      valid_c[t] = valid_q;
      for (r = 0; r < OWE_RUNS; r = r + 1) begin
        next_c[b+r] = next_q[r];
        comp_c[b+r] = comp_q[r];
        pos_c[b+r]  = pos_q[r];
        left_c[b+r] = left_q[r];
        zero_c[b+r] = zero_q[r];
        slot_c[b+r] = slot_q[r];
      end

      // head component-line taken
      if (t == 1) begin
        next_c[b] = head_line_end ? next_q[0] + 1'b1 : next_q[0];
        comp_c[b] = head_line_end ? {COMP_W{1'b0}} : comp_q[0] + 1'b1;
        pos_c[b]  = pos_q[0] + 1'b1;
        left_c[b] = left_q[0] - 1'b1;
        if (head_last) begin
          valid_c[t] = {1'b0, valid_q[1]};
          next_c[b] = next_q[1];
          comp_c[b] = comp_q[1];
          pos_c[b] = pos_q[1];
          left_c[b] = left_q[1];
          zero_c[b] = zero_q[1];
          slot_c[b] = slot_q[1];
        end
      end

      // a new frame drops what is still owed
      if (drop) begin
        valid_c[t] = {OWE_RUNS{1'b0}};
      end

      if (owe_i) begin
        if (owe_extend_i && valid_c[t][1]) begin
          left_c[b+1] = left_c[b+1] + owe_count_i;
        end else if (owe_extend_i && valid_c[t][0]) begin
          left_c[b] = left_c[b] + owe_count_i;
        end else if (!valid_c[t][0]) begin
          valid_c[t][0] = 1'b1;
          next_c[b] = owe_first_i;
          comp_c[b] = owe_first_comp_i;
          pos_c[b] = owe_first_pos_i;
          left_c[b] = owe_count_i;
          zero_c[b] = owe_zero_i;
          slot_c[b] = above_slot_i;
        end else begin
          valid_c[t][1] = 1'b1;
          next_c[b+1] = owe_first_i;
          comp_c[b+1] = owe_first_comp_i;
          pos_c[b+1] = owe_first_pos_i;
          left_c[b+1] = owe_count_i;
          zero_c[b+1] = owe_zero_i;
          slot_c[b+1] = above_slot_i;
        end
      end
    end
  end

  // the take comes late through the write dma's pick, so it selects last
  always @* begin
    valid_d = cw_take_i ? valid_c[1] : valid_c[0];
    for (r = 0; r < OWE_RUNS; r = r + 1) begin
      next_d[r] = cw_take_i ? next_c[OWE_RUNS+r] : next_c[r];
      comp_d[r] = cw_take_i ? comp_c[OWE_RUNS+r] : comp_c[r];
      pos_d[r]  = cw_take_i ? pos_c[OWE_RUNS+r] : pos_c[r];
      left_d[r] = cw_take_i ? left_c[OWE_RUNS+r] : left_c[r];
      zero_d[r] = cw_take_i ? zero_c[OWE_RUNS+r] : zero_c[r];
      slot_d[r] = cw_take_i ? slot_c[OWE_RUNS+r] : slot_c[r];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {OWE_RUNS{1'b0}};
    end else begin
      valid_q <= valid_d;
    end
  end

  always @(posedge clk_i) begin
    for (r = 0; r < OWE_RUNS; r = r + 1) begin
      next_q[r] <= next_d[r];
      comp_q[r] <= comp_d[r];
      pos_q[r]  <= pos_d[r];
      left_q[r] <= left_d[r];
      zero_q[r] <= zero_d[r];
      slot_q[r] <= slot_d[r];
    end
    if (owe_i) begin
      tag_q    <= owe_tag_i;
      width_q  <= owe_width_i;
      height_q <= owe_height_i;
      color_q  <= (COLOR != 0) && (owe_mode_i != MODE_GRAY);
      total_q  <= ((COLOR != 0) && (owe_mode_i != MODE_GRAY)) ?
          ({{(POS_W - HEIGHT_W) {1'b0}}, owe_height_i} +
           ({{(POS_W - HEIGHT_W) {1'b0}}, owe_height_i} << 1)) :
          {{(POS_W - HEIGHT_W) {1'b0}}, owe_height_i};
    end
  end

  // slots held as copies
  always @* begin
    pin_mask_o = {SLOTS{1'b0}};
    for (r = 0; r < OWE_RUNS; r = r + 1) begin
      for (k = 0; k < COMPONENTS; k = k + 1) begin
        if (valid_q[r] && !zero_q[r][k]) begin
          pin_mask_o[slot_q[r][k*SLOT_W+:SLOT_W]] = 1'b1;
        end
      end
    end
  end

  // a cancel drops the frame's last component-line when the newest run still holds it untaken
  wire newest;
  wire [POS_W-1:0] newest_end;
  wire cancel_hold;
  wire cancel_take;

  assign newest = valid_q[1];
  assign newest_end = pos_q[newest] + left_q[newest];
  assign cancel_hold = owe_cancel_i && valid_q[newest] && (newest_end == total_q);
  assign cancel_take = cancel_hold && !(!newest && head_last);
  assign cancel_last_o = cw_take_i ? cancel_take : cancel_hold;

  generate
    if (DLINE_COLOR != 0) begin : g_desc_color
      wire [DLINE_BASE_W+COMP_W:0] color_desc;
      assign color_desc = {
        color_q,
        comp_q[0],
        1'b1,
        width_q,
        next_q[0],
        tag_q
      };
      if (DLINE_W > DLINE_BASE_W + COMP_W + 1) begin : g_pad
        assign cw_desc_o = {{(DLINE_W - DLINE_BASE_W - COMP_W - 1) {1'b0}}, color_desc};
      end else begin : g_exact
        assign cw_desc_o = color_desc;
      end
    end else begin : g_desc_gray
      if (DLINE_W > DLINE_BASE_W) begin : g_pad
        assign cw_desc_o = {{(DLINE_W - DLINE_BASE_W) {1'b0}}, 1'b1, width_q, next_q[0], tag_q};
      end else begin : g_exact
        assign cw_desc_o = {1'b1, width_q, next_q[0], tag_q};
      end
    end
  endgenerate

  assign owe_room_o  = !valid_q[1];
  assign cw_valid_o  = valid_q[0];
  assign cw_height_o = height_q;
  assign cw_slot_o = (comp_q[0] == 2'd2) ? slot_q[0][2*SLOT_W+:SLOT_W] :
      ((comp_q[0] == 2'd1) ? slot_q[0][SLOT_W+:SLOT_W] : slot_q[0][0+:SLOT_W]);
  assign cw_zero_o = (comp_q[0] == 2'd2) ? zero_q[0][2] : ((comp_q[0] == 2'd1) ? zero_q[0][1] : zero_q[0][0]);
  assign owe_busy_o  = |valid_q;

endmodule
