module fb_dlane_seq #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    rxp_pkt_valid_i,
    rxp_pkt_desc_i,
    dln_pkt_release_o,
    dec_en_i,
    rx_quiet_i,
    desc_o,
    load_o,
    line_go_o,
    line_end_i,
    line_malformed_i,
    line_close_o,
    lb_line_done_o,
    lb_line_abort_o,
    lb_done_desc_o,
    owe_o,
    owe_extend_o,
    owe_zero_o,
    owe_first_o,
    owe_first_comp_o,
    owe_first_pos_o,
    owe_count_o,
    owe_tag_o,
    owe_width_o,
    owe_height_o,
    owe_mode_o,
    owe_cancel_o,
    owe_room_i,
    leave_o,
    leave_tag_o,
    start_o,
    start_tag_o,
    stop_o,
    retire_i,
    retire_tag_i,
    tag_hold_o,
    evt_lost_o,
    seq_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_pkt.vh"
  `include "fb_dec.vh"

  localparam integer DLINE_W = `FB_DLINE_W;
  localparam integer DLINE_BASE_W = 1 + WIDTH_W + LINE_W + DEC_TAG_W;
  localparam integer OWED_W = OWE_COUNT_W;
  localparam integer POS_W = OWE_COUNT_W;
  // a frame cut short and the lines owed by the packet that cuts it
  localparam integer LOST_ADD_W = OWE_COUNT_W + 1;
  // the component and mode fields are read once the descriptors carry them
  localparam integer DESC_COLOR = ((COLOR != 0) && (PKT_DESC_W >= PD_MODE_LSB + MODE_W)) ? 1 : 0;
  localparam integer DLINE_COLOR = ((COLOR != 0) && (DLINE_W >= DLINE_BASE_W + COMP_W + 1)) ? 1 : 0;

  localparam [2:0] Q_IDLE = 3'd0;
  localparam [2:0] Q_CHECK = 3'd1;
  localparam [2:0] Q_LINE = 3'd2;
  localparam [2:0] Q_RELEASE = 3'd3;
  localparam [2:0] Q_GAP = 3'd4;

  input wire clk_i;
  input wire rst_ni;

  input wire rxp_pkt_valid_i;
  input wire [PKT_DESC_W-1:0] rxp_pkt_desc_i;
  output wire dln_pkt_release_o;
  input wire dec_en_i;
  input wire rx_quiet_i;

  // line hand-over to the pixel datapath
  output reg [PKT_DESC_W-1:0] desc_o;
  output wire load_o;
  output wire line_go_o;
  input wire line_end_i;
  input wire line_malformed_i;
  output wire line_close_o;

  output wire lb_line_done_o;
  output wire lb_line_abort_o;
  output wire [DLINE_W-1:0] lb_done_desc_o;

  // lines to conceal
  output wire owe_o;
  output wire owe_extend_o;
  output wire [COMPONENTS-1:0] owe_zero_o;
  output wire [LINE_W-1:0] owe_first_o;
  output wire [COMP_W-1:0] owe_first_comp_o;
  output wire [POS_W-1:0] owe_first_pos_o;
  output wire [OWE_COUNT_W-1:0] owe_count_o;
  output wire [DEC_TAG_W-1:0] owe_tag_o;
  output wire [WIDTH_W-1:0] owe_width_o;
  output wire [HEIGHT_W-1:0] owe_height_o;
  output wire [MODE_W-1:0] owe_mode_o;
  output wire owe_cancel_o;
  input wire owe_room_i;

  // a frame left for a newer one before its last line, a frame started, and a frame forgotten at a stop
  output wire leave_o;
  output wire [DEC_TAG_W-1:0] leave_tag_o;
  output wire start_o;
  output wire [DEC_TAG_W-1:0] start_tag_o;
  output wire stop_o;

  // a decoder frame start that retakes a tag, and the tags this lane still decodes for
  input wire retire_i;
  input wire [DEC_TAG_W-1:0] retire_tag_i;
  output wire [DEC_COPIES-1:0] tag_hold_o;

  output wire evt_lost_o;
  output wire seq_busy_o;

  reg [2:0] state_q;

  // packet descriptor fields
  wire [DEC_TAG_W-1:0] desc_tag;
  wire [LINE_W-1:0] desc_line;
  wire desc_band;
  wire [WIDTH_W-1:0] desc_width;
  wire [HEIGHT_W-1:0] desc_height;
  wire [BITS_W-1:0] desc_bits;
  wire [COMP_W-1:0] take_comp;
  wire [MODE_W-1:0] take_mode;
  wire [COMP_W-1:0] desc_comp;
  wire [MODE_W-1:0] desc_mode;

  assign desc_tag = desc_o[PD_TAG_LSB+:DEC_TAG_W];
  assign desc_line = desc_o[PD_LINE_LSB+:LINE_W];
  assign desc_band = desc_o[PD_BAND_BIT];
  assign desc_width = desc_o[PD_WIDTH_LSB+:WIDTH_W];
  assign desc_height = desc_o[PD_HEIGHT_LSB+:HEIGHT_W];
  assign desc_bits = desc_o[PD_BITS_LSB+:BITS_W];

  generate
    if (DESC_COLOR != 0) begin : g_desc_color
      assign take_comp = rxp_pkt_desc_i[PD_COMP_LSB+:COMP_W];
      assign take_mode = rxp_pkt_desc_i[PD_MODE_LSB+:MODE_W];
      assign desc_comp = desc_o[PD_COMP_LSB+:COMP_W];
      assign desc_mode = desc_o[PD_MODE_LSB+:MODE_W];
    end else begin : g_desc_gray
      assign take_comp = {COMP_W{1'b0}};
      assign take_mode = MODE_GRAY;
      assign desc_comp = {COMP_W{1'b0}};
      assign desc_mode = MODE_GRAY;
    end
  endgenerate

  // frame and component-line tracking; a position counts component-lines in coding order, which
  // in a grayscale frame are the lines
  reg have_frame_q;
  reg [FRAME_W-1:0] frame_q;
  reg [DEC_TAG_W-1:0] tag_q;
  reg [LINE_W-1:0] expect_q;
  reg [COMP_W-1:0] expect_comp_q;
  reg [POS_W-1:0] expect_pos_q;
  reg [POS_W-1:0] total_q;
  reg [HEIGHT_W-1:0] height_q;
  reg [WIDTH_W-1:0] width_q;
  reg [BITS_W-1:0] bits_q;
  reg [MODE_W-1:0] mode_q;
  reg [LINE_W-1:0] line_num_q;
  reg [COMP_W-1:0] comp_num_q;
  reg in_step_q;
  reg [COMPONENTS-1:0] decoded_q;
  reg last_lost_q;
  reg [LOST_W-1:0] lost_q;
  reg lost_pulse_q;

  // frame whose tag is retaken
  wire retire;
  wire have_frame;

  assign retire = retire_i && have_frame_q && (tag_q == retire_tag_i);
  assign have_frame = have_frame_q && !retire;

  wire accept;
  wire check;
  wire new_frame;
  wire [LINE_W-1:0] expect_base;
  wire [COMP_W-1:0] expect_base_comp;
  wire [POS_W-1:0] expect_base_pos;
  wire [OWED_W-1:0] old_rest;
  wire [OWED_W-1:0] skipped;
  wire band_start;
  wire step_ok;
  wire [OWED_W-1:0] check_owed;
  wire [LOST_ADD_W-1:0] lost_add;
  wire check_go;
  wire malformed_go;
  wire stop;
  wire [OWED_W-1:0] stop_owed;
  wire stop_go;
  wire desc_color;
  wire desc_last_comp;
  wire [POS_W-1:0] desc_total;

  // a packet starts a new frame on another frame number, geometry or mode, or a component-line before
  // the expected one; the tests are made on the packet as it is taken and registered for the check
  // that follows, when none of the state they read has moved
  wire [FRAME_W-1:0] take_frame;
  wire [LINE_W-1:0] take_line;
  wire [POS_W-1:0] take_line_wide;
  wire [POS_W-1:0] take_pos;
  wire take_new_frame;
  wire [POS_W-1:0] take_base;
  wire [OWED_W-1:0] take_skipped;
  reg new_frame_q;
  reg [LINE_W-1:0] expect_base_q;
  reg [COMP_W-1:0] expect_base_comp_q;
  reg [POS_W-1:0] expect_base_pos_q;
  reg [POS_W-1:0] take_pos_q;
  reg [OWED_W-1:0] old_rest_q;
  reg [OWED_W-1:0] skipped_q;
  reg old_rest_any_q;

  assign take_frame = rxp_pkt_desc_i[PD_FRAME_LSB+:FRAME_W];
  assign take_line = rxp_pkt_desc_i[PD_LINE_LSB+:LINE_W];
  assign take_line_wide = {{(POS_W - LINE_W) {1'b0}}, take_line};
  assign take_pos = (take_mode != MODE_GRAY) ?
      (take_line_wide + (take_line_wide << 1) + {{(POS_W - COMP_W) {1'b0}}, take_comp}) :
      take_line_wide;
  assign take_new_frame = !have_frame || (take_frame != frame_q) || (take_pos < expect_pos_q) ||
      (rxp_pkt_desc_i[PD_WIDTH_LSB+:WIDTH_W] != width_q) ||
      (rxp_pkt_desc_i[PD_HEIGHT_LSB+:HEIGHT_W] != height_q) ||
      (rxp_pkt_desc_i[PD_BITS_LSB+:BITS_W] != bits_q) || (take_mode != mode_q);
  assign take_base = take_new_frame ? {POS_W{1'b0}} : expect_pos_q;
  assign take_skipped = take_pos - take_base;

  always @(posedge clk_i) begin
    if (accept) begin
      new_frame_q <= take_new_frame;
      expect_base_q <= take_new_frame ? {LINE_W{1'b0}} : expect_q;
      expect_base_comp_q <= take_new_frame ? {COMP_W{1'b0}} : expect_comp_q;
      expect_base_pos_q <= take_base;
      take_pos_q <= take_pos;
      skipped_q <= take_skipped;
      old_rest_q <= (have_frame && take_new_frame && (total_q > expect_pos_q)) ?
          (total_q - expect_pos_q) : {OWED_W{1'b0}};
      old_rest_any_q <= have_frame && take_new_frame && (total_q > expect_pos_q);
    end
  end

  assign accept = (state_q == Q_IDLE) && rxp_pkt_valid_i;
  assign check = state_q == Q_CHECK;
  assign new_frame = new_frame_q;
  assign expect_base = expect_base_q;
  assign expect_base_comp = expect_base_comp_q;
  assign expect_base_pos = expect_base_pos_q;
  assign old_rest = old_rest_q;
  assign skipped = skipped_q;

  // component 0 of a band's first line is the only band start of a color frame
  assign band_start = desc_band && (desc_comp == {COMP_W{1'b0}});
  assign step_ok = band_start || (in_step_q && !new_frame && (skipped == {OWED_W{1'b0}}));
  assign check_owed = skipped + {{(OWED_W - 1) {1'b0}}, !step_ok};
  assign lost_add = {1'b0, old_rest} + {1'b0, check_owed};

  // component-lines of the packet's frame, and the last component of a line
  assign desc_color = desc_mode != MODE_GRAY;
  assign desc_total = desc_color ?
      ({{(POS_W - HEIGHT_W) {1'b0}}, desc_height} + ({{(POS_W - HEIGHT_W) {1'b0}}, desc_height} << 1)) :
      {{(POS_W - HEIGHT_W) {1'b0}}, desc_height};
  assign desc_last_comp = !desc_color || (desc_comp == 2'd2);

  // a run of lines to conceal waits for room only when it cannot lengthen the newest run
  assign check_go = check && ((check_owed == {OWED_W{1'b0}}) || owe_room_i || new_frame ||
                              last_lost_q);

  // decoder disabled with the link quiet: the rest of the frame is concealed
  assign stop = (state_q == Q_IDLE) && !rxp_pkt_valid_i && !dec_en_i && rx_quiet_i && have_frame_q;
  assign stop_owed = (total_q > expect_pos_q) ? (total_q - expect_pos_q) : {OWED_W{1'b0}};
  assign stop_go = stop && ((stop_owed == {OWED_W{1'b0}}) || owe_room_i || last_lost_q);

  // line hand-over; a payload that cannot be decoded ends the line as lost
  assign load_o = check_go;
  assign line_go_o = check_go && step_ok;
  assign line_close_o = (state_q == Q_LINE) && line_end_i &&
      (!line_malformed_i || owe_room_i || last_lost_q);
  assign malformed_go = line_close_o && line_malformed_i;
  assign lb_line_done_o = line_close_o && !line_malformed_i;
  assign lb_line_abort_o = malformed_go;
  assign dln_pkt_release_o = state_q == Q_RELEASE;

  generate
    if (DLINE_COLOR != 0) begin : g_dline_color
      wire [DLINE_BASE_W+COMP_W:0] color_desc;
      assign color_desc = {
        mode_q != MODE_GRAY,
        comp_num_q,
        1'b0,
        width_q,
        line_num_q,
        tag_q
      };
      if (DLINE_W > DLINE_BASE_W + COMP_W + 1) begin : g_pad
        assign lb_done_desc_o = {{(DLINE_W - DLINE_BASE_W - COMP_W - 1) {1'b0}}, color_desc};
      end else begin : g_exact
        assign lb_done_desc_o = color_desc;
      end
    end else begin : g_dline_gray
      if (DLINE_W > DLINE_BASE_W) begin : g_pad
        assign lb_done_desc_o = {{(DLINE_W - DLINE_BASE_W) {1'b0}}, 1'b0, width_q, line_num_q, tag_q};
      end else begin : g_exact
        assign lb_done_desc_o = {1'b0, width_q, line_num_q, tag_q};
      end
    end
  endgenerate

  // component-lines to conceal
  assign owe_o = (check_go && (check_owed != {OWED_W{1'b0}})) || malformed_go ||
      (stop_go && (stop_owed != {OWED_W{1'b0}}));
  assign owe_extend_o = check ? (!new_frame && last_lost_q) : last_lost_q;
  assign owe_zero_o = (check && new_frame) ? {COMPONENTS{1'b1}} : ~decoded_q;
  assign owe_first_o = check ? expect_base[LINE_W-1:0] :
      ((state_q == Q_LINE) ? line_num_q : expect_q);
  assign owe_first_comp_o = check ? expect_base_comp :
      ((state_q == Q_LINE) ? comp_num_q : expect_comp_q);
  assign owe_first_pos_o = check ? expect_base_pos : ((state_q == Q_LINE) ? expect_pos_q - 1'b1 :
      expect_pos_q);
  assign owe_count_o = check ? check_owed :
      ((state_q == Q_LINE) ? {{(OWED_W - 1) {1'b0}}, 1'b1} : stop_owed);
  assign owe_tag_o = (check && new_frame) ? desc_tag : tag_q;
  assign owe_width_o = check ? desc_width : width_q;
  assign owe_height_o = check ? desc_height : height_q;
  assign owe_mode_o = check ? desc_mode : mode_q;
  // a new frame drops the runs still owed, also those of a frame ended by a stop
  assign owe_cancel_o = check_go && new_frame;
  assign leave_o = check_go && old_rest_any_q;
  assign leave_tag_o = tag_q;
  assign start_o = check_go && new_frame;
  assign start_tag_o = desc_tag;
  assign stop_o = stop_go;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Q_IDLE;
      have_frame_q <= 1'b0;
      frame_q <= {FRAME_W{1'b0}};
      tag_q <= {DEC_TAG_W{1'b0}};
      expect_q <= {LINE_W{1'b0}};
      expect_comp_q <= {COMP_W{1'b0}};
      expect_pos_q <= {POS_W{1'b0}};
      total_q <= {POS_W{1'b0}};
      height_q <= {HEIGHT_W{1'b0}};
      width_q <= {WIDTH_W{1'b0}};
      bits_q <= {BITS_W{1'b0}};
      mode_q <= MODE_GRAY;
      in_step_q <= 1'b0;
      decoded_q <= {COMPONENTS{1'b0}};
      last_lost_q <= 1'b0;
      lost_q <= {LOST_W{1'b0}};
      lost_pulse_q <= 1'b0;
    end else begin
      // lost component-line events, one pulse a cycle
      lost_pulse_q <= lost_q != {LOST_W{1'b0}};
      lost_q <= lost_q - {{(LOST_W - 1) {1'b0}}, (lost_q != {LOST_W{1'b0}})} +
          (check_go ? {{(LOST_W - LOST_ADD_W) {1'b0}}, lost_add} : {LOST_W{1'b0}}) +
          (malformed_go ? {{(LOST_W - 1) {1'b0}}, 1'b1} : {LOST_W{1'b0}}) +
          ((stop_go || retire) ? {{(LOST_W - OWED_W) {1'b0}}, stop_owed} : {LOST_W{1'b0}});

      if (retire) begin
        have_frame_q <= 1'b0;
      end

      case (state_q)
        Q_IDLE: begin
          if (accept) begin
            state_q <= Q_CHECK;
          end else if (stop_go) begin
            have_frame_q <= 1'b0;
            last_lost_q  <= 1'b0;
          end
        end

        Q_CHECK: begin
          if (check_go) begin
            have_frame_q <= 1'b1;
            frame_q <= desc_o[PD_FRAME_LSB+:FRAME_W];
            if (new_frame) begin
              tag_q <= desc_tag;
            end
            expect_q <= desc_line + desc_last_comp;
            expect_comp_q <= desc_last_comp ? {COMP_W{1'b0}} : desc_comp + 1'b1;
            expect_pos_q <= take_pos_q + 1'b1;
            total_q <= desc_total;
            height_q <= desc_height;
            width_q <= desc_width;
            bits_q <= desc_bits;
            mode_q <= desc_mode;
            in_step_q <= step_ok;
            if (new_frame) begin
              decoded_q <= {COMPONENTS{1'b0}};
            end
            if (check_owed != {OWED_W{1'b0}}) begin
              last_lost_q <= 1'b1;
            end else if (new_frame) begin
              last_lost_q <= 1'b0;
            end
            state_q <= step_ok ? Q_LINE : Q_RELEASE;
          end
        end

        Q_LINE: begin
          if (line_close_o) begin
            if (line_malformed_i) begin
              in_step_q <= 1'b0;
              last_lost_q <= 1'b1;
            end else begin
              decoded_q[comp_num_q] <= 1'b1;
              last_lost_q <= 1'b0;
            end
            state_q <= Q_RELEASE;
          end
        end

        Q_RELEASE: begin
          state_q <= Q_GAP;
        end

        default: begin
          state_q <= Q_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk_i) begin
    if (accept) begin
      desc_o <= rxp_pkt_desc_i;
    end
    if (check_go) begin
      line_num_q <= desc_line;
      comp_num_q <= desc_comp;
    end
  end

  // tags of the lane's frame while it takes a packet, and of the packet it holds
  genvar t;
  generate
    for (t = 0; t < DEC_COPIES; t = t + 1) begin : g_hold
      localparam [DEC_TAG_W-1:0] TAG = t;
      assign tag_hold_o[t] = ((tag_q == TAG) && ((state_q != Q_IDLE) || rxp_pkt_valid_i)) ||
          (rxp_pkt_valid_i && (rxp_pkt_desc_i[PD_TAG_LSB+:DEC_TAG_W] == TAG));
    end
  endgenerate

  assign evt_lost_o = lost_pulse_q;
  assign seq_busy_o = (state_q != Q_IDLE) || (lost_q != {LOST_W{1'b0}}) || lost_pulse_q || stop;

endmodule
