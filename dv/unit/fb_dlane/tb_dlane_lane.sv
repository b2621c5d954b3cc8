// one decoder lane with behavioural stand-ins for its receive store and line buffer
module tb_dlane_lane #(
    parameter int LANES = 2,
    parameter int MAX_BITS = 16,
    parameter int LANE = 0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic busy_o
);

  import fb_tb_pkg::*;
  import tb_dlane_pkg::*;
  `include "tb_dlane_dpi.svh"
  `include "fb_defs.vh"
  `include "fb_pkt.vh"

  localparam int PX_W = MAX_BITS;
  localparam int WORD_W = 8 * MAX_BITS;

  // receive store stand-in
  logic [127:0] packet[$];
  logic held;
  logic rxp_pkt_valid;
  logic [PKT_DESC_W-1:0] desc;
  logic dln_pkt_release;
  logic dln_rd_en;
  logic [PKT_BEAT_ADDR_W-1:0] dln_rd_addr;
  logic [BEAT_W-1:0] rxp_rd_data;
  int presented_at;
  bit line_decoded;
  bit last_decoded;

  // line buffer stand-in
  logic lb_line_valid;
  logic lb_line_start;
  logic [WORD_ADDR_W:0] lb_line_words;
  logic lb_word_valid;
  logic lb_word_ready;
  logic [WORD_W-1:0] lb_word_above;
  logic [WORD_W-1:0] lb_word_base_above;
  logic [WORD_W-1:0] lb_word_base;
  logic lb_word_last;
  logic lb_wr_en;
  logic [WORD_ADDR_W-1:0] lb_wr_word;
  logic [7:0] lb_wr_mask;
  logic [WORD_W-1:0] lb_wr_data;
  logic lb_line_done;
  logic lb_line_abort;
  logic [`FB_DLINE_W-1:0] lb_done_desc;
  logic evt_lost;
  logic dlane_busy;

  fb_dlane #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .LANE(LANE)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rxp_pkt_valid_i(rxp_pkt_valid),
      .rxp_pkt_desc_i(desc),
      .dln_pkt_release_o(dln_pkt_release),
      .dln_rd_en_o(dln_rd_en),
      .dln_rd_addr_o(dln_rd_addr),
      .rxp_rd_data_i(rxp_rd_data),
      .lb_line_valid_i(lb_line_valid),
      .lb_line_start_o(lb_line_start),
      .lb_line_words_o(lb_line_words),
      .lb_word_valid_i(lb_word_valid),
      .lb_word_ready_o(lb_word_ready),
      .lb_word_above_i(lb_word_above),
      .lb_word_base_above_i(lb_word_base_above),
      .lb_word_base_i(lb_word_base),
      .lb_word_last_i(lb_word_last),
      .lb_wr_en_o(lb_wr_en),
      .lb_wr_word_o(lb_wr_word),
      .lb_wr_mask_o(lb_wr_mask),
      .lb_wr_data_o(lb_wr_data),
      .lb_line_done_o(lb_line_done),
      .lb_line_abort_o(lb_line_abort),
      .lb_done_desc_o(lb_done_desc),
      .dec_en_i(1'b1),
      .rx_quiet_i(1'b0),
      .owe_o(),
      .owe_extend_o(),
      .owe_zero_o(),
      .owe_first_o(),
      .owe_count_o(),
      .owe_tag_o(),
      .owe_width_o(),
      .owe_height_o(),
      .owe_cancel_o(),
      .owe_room_i(1'b1),
      .leave_o(),
      .leave_tag_o(),
      .start_o(),
      .start_tag_o(),
      .stop_o(),
      .retire_i(1'b0),
      .retire_tag_i(2'd0),
      .tag_hold_o(),
      .evt_lost_o(evt_lost),
      .dlane_busy_o(dlane_busy)
  );

  assign busy_o = held || dlane_busy || (lane_beats[LANE].size() != 0);

  // header fields of the held packet
  function automatic logic [PKT_DESC_W-1:0] make_desc(input logic [127:0] beat0,
                                                      input logic [127:0] beat1);
    logic [PKT_DESC_W-1:0] d;
    d = '0;
    d[PD_FRAME_LSB+:FRAME_W] = beat0[H0_FRAME_LSB+:FRAME_W];
    d[PD_LINE_LSB+:LINE_W] = beat0[H0_LINE_LSB+:LINE_W];
    d[PD_NEAR_LSB+:NEAR_W] = beat0[H0_NEAR_LSB+:NEAR_W];
    d[PD_RAW_BIT] = beat0[H0_RAW_BIT];
    d[PD_BAND_BIT] = beat0[H0_BAND_BIT];
    d[PD_CTXRST_BIT] = beat0[H0_CTXRST_BIT];
    d[PD_LEN_LSB+:PKT_LEN_W] = beat0[H0_LEN_LSB+:PKT_LEN_W];
    d[PD_WIDTH_LSB+:WIDTH_W] = beat1[H1_WIDTH_LSB+:WIDTH_W];
    d[PD_HEIGHT_LSB+:HEIGHT_W] = beat1[H1_HEIGHT_LSB+:HEIGHT_W];
    d[PD_BITS_LSB+:BITS_W] = beat1[H1_BITS_LSB+:BITS_W];
    d[PD_T1_LSB+:THRESH_W] = beat1[H1_T1_LSB+:THRESH_W];
    d[PD_T2_LSB+:THRESH_W] = beat1[H1_T2_LSB+:THRESH_W];
    d[PD_T3_LSB+:THRESH_W] = beat1[H1_T3_LSB+:THRESH_W];
    d[PD_P0_LSB+:H1_P0_W] = beat1[H1_P0_LSB+:H1_P0_W];
    // a decoder frame tag of the stand-in's own choosing, one a frame number
    d[PD_TAG_LSB+:2] = 2'(beat0[H0_FRAME_LSB+:FRAME_W] + 1);
`ifdef TB_COLOR
    if (beat0[H0_VERSION_LSB+:H0_VERSION_W] == PKT_VERSION_COLOR) begin
      d[PD_COMP_LSB+:COMP_W] = beat0[H0_COMP_LSB+:H0_COMP_W];
      d[PD_MODE_LSB+:MODE_W] = beat0[H0_MODE_LSB+:H0_MODE_W];
    end
`endif
    return d;
  endfunction

  int cycle;
  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // where the decoder's cycles go, by state and stall
  int unsigned state_cycles[16];
  int unsigned bit_stalls;
  int unsigned bubbles;
  always_ff @(posedge clk_i) begin
    // the loop's own form of the updated context equals the context update leaf
    if (rst_ni && u_dut.u_fwd.pend_valid_q && (u_dut.u_fwd.forward_ctx !== u_dut.u_fwd.pend_updated)) begin
      fail($sformatf("lane %0d", LANE), $sformatf(
           "forwarded context %h, update leaf %h", u_dut.u_fwd.forward_ctx, u_dut.u_fwd.pend_updated
           ));
    end
    state_cycles[u_dut.u_ctl.state_q]++;
    if (u_dut.u_ctl.state_q == 2 && u_dut.u_loop.d_valid_q && !u_dut.fetch_ready) bit_stalls++;
    if (u_dut.u_ctl.state_q == 2 && !u_dut.u_loop.d_valid_q) bubbles++;
  end

  function automatic string profile();
    string text;
    text = $sformatf("bit stalls %0d, bubbles %0d, states", bit_stalls, bubbles);
    for (int i = 0; i < 10; i++) text = {text, $sformatf(" %0d", state_cycles[i])};
    foreach (state_cycles[i]) state_cycles[i] = 0;
    bit_stalls = 0;
    bubbles = 0;
    return text;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held <= 1'b0;
      rxp_pkt_valid <= 1'b0;
      rxp_rd_data <= '0;
    end else begin
      if (dln_rd_en) begin
        if (!held || (int'(dln_rd_addr) + 2 >= packet.size() - 1)) begin
          fail($sformatf("lane %0d", LANE), $sformatf(
               "payload beat %0d read outside the packet", dln_rd_addr));
          rxp_rd_data <= 'x;
        end else begin
          rxp_rd_data <= packet[dln_rd_addr+2];
        end
      end else begin
        rxp_rd_data <= 'x;
      end
      if (dln_pkt_release) begin
        last_decoded = line_decoded;
        held <= 1'b0;
        rxp_pkt_valid <= 1'b0;
        line_decoded = 1'b0;
        if (last_decoded) begin
          perf_cycles[LANE] += cycle - presented_at;
          perf_pixels[LANE] += desc[PD_WIDTH_LSB+:WIDTH_W] / LANES;
        end
      end else if (!held && lane_beats[LANE].size() != 0 && !chance(rx_gap_percent)) begin
        logic [128:0] beat;
        packet.delete();
        do begin
          beat = lane_beats[LANE].pop_front();
          packet.push_back(beat[127:0]);
        end while (!beat[128]);
        desc <= make_desc(packet[0], packet[1]);
        held <= 1'b1;
        rxp_pkt_valid <= 1'b1;
        presented_at <= cycle + 1;
      end
    end
  end

  // line buffer: two reconstructed slots, the row above is the last finished line of the same
  // component; under the transform component 0's row above and current row go beside it
  logic [PX_W-1:0] above_line[3][480];
  logic [PX_W-1:0] base_above_line[480];
  logic [PX_W-1:0] current_line[480];
  int line_comp;
  bit line_xform;
  int write_count[480];
  int slots_free;
  int release_at[$];
  int words;
  int word_index;
  bit line_open;

  assign lb_line_valid = slots_free > 0;

  // one word of the rows the line reads; rows a line does not read are left random
  task automatic put_word(input int index);
    for (int p = 0; p < 8; p++) begin
      lb_word_above[p*PX_W+:PX_W] <= above_line[line_comp][index*8+p];
      lb_word_base_above[p*PX_W+:PX_W] <= line_xform ? base_above_line[index*8+p] : PX_W'($urandom);
      lb_word_base[p*PX_W+:PX_W] <= line_xform ? above_line[0][index*8+p] : PX_W'($urandom);
    end
  endtask
  assign lb_word_last  = lb_word_valid && (word_index == words - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_free <= 2;
      release_at.delete();
      lb_word_valid <= 1'b0;
      line_open <= 1'b0;
      word_index <= 0;
      words <= 0;
      foreach (above_line[c, x]) above_line[c][x] <= $urandom;
      foreach (base_above_line[x]) base_above_line[x] <= $urandom;
      line_comp <= 0;
      line_xform <= 1'b0;
    end else begin
      int freed;
      freed = 0;
      while (release_at.size() != 0 && release_at[0] <= cycle) begin
        void'(release_at.pop_front());
        freed++;
      end

      if (lb_line_start) begin
        if (line_open) fail($sformatf("lane %0d", LANE), "line started inside a line");
        line_open <= 1'b1;
        words <= lb_line_words;
        word_index <= 0;
        lb_word_valid <= 1'b0;
        foreach (write_count[x]) write_count[x] = 0;
        foreach (current_line[x]) current_line[x] = 'x;
        line_comp <= 0;
        line_xform <= 1'b0;
`ifdef TB_COLOR
        line_comp <= int'(desc[PD_COMP_LSB+:COMP_W]);
        line_xform <= (desc[PD_MODE_LSB+:MODE_W] == MODE_XFORM) && (desc[PD_COMP_LSB+:COMP_W] != 0);
`endif
      end else if (line_open && word_index < words) begin
        if (lb_word_valid && lb_word_ready) begin
          word_index <= word_index + 1;
          lb_word_valid <= 1'b0;
          if (word_index + 1 < words && !chance(word_gap_percent)) begin
            lb_word_valid <= 1'b1;
            put_word(word_index + 1);
          end
        end else if (!lb_word_valid && !chance(word_gap_percent)) begin
          lb_word_valid <= 1'b1;
          put_word(word_index);
        end
      end

      if (lb_wr_en) begin
        for (int p = 0; p < 8; p++) begin
          if (lb_wr_mask[p]) begin
            current_line[lb_wr_word*8+p] = lb_wr_data[p*PX_W+:PX_W];
            write_count[lb_wr_word*8+p]++;
          end
        end
      end

      // a line found malformed is dropped with its slot
      if (lb_line_abort) begin
        line_open <= 1'b0;
        release_at.push_back(cycle + 1);
      end

      if (lb_line_done) begin
        int tag;
        int line;
        int width;
        int sw;
        tag = lb_done_desc[1:0];
        line = lb_done_desc[13:2];
        width = lb_done_desc[26:14];
        sw = width / LANES;
        line_open <= 1'b0;
        if (!held || line != desc[PD_LINE_LSB+:LINE_W] || tag != desc[PD_TAG_LSB+:2] ||
            width != desc[PD_WIDTH_LSB+:WIDTH_W]) begin
          fail($sformatf("lane %0d", LANE), $sformatf(
               "line %0d done with a descriptor unlike its packet", line));
        end
        if (word_index != words) begin
          fail($sformatf("lane %0d", LANE), $sformatf(
               "line %0d done with %0d of %0d words taken", line, word_index, words));
        end
        for (int x = 0; x < sw; x++) begin
          int expected;
          // a malformed line has no expected pixels
          if (line < LINES_MAX && frame_index < FRAMES_MAX &&
              line_malformed[frame_index][line][LANE]) begin
            above_line[line_comp][x] <= current_line[x];
            if (line_comp == 0) base_above_line[x] <= above_line[0][x];
            continue;
          end
          if (write_count[x] != 1) begin
            fail($sformatf("lane %0d", LANE), $sformatf(
                 "line %0d pixel %0d written %0d times", line, x, write_count[x]));
          end
          expected = fbref_dpi_recon_pixel(LANE * sw + x, line);
`ifdef TB_COLOR
          if (color_mode != 0) expected = fbref_dpi_recon_sample(line_comp, LANE * sw + x, line);
`endif
          if (current_line[x] !== PX_W'(expected)) begin
            fail($sformatf("lane %0d", LANE), $sformatf(
                 "frame %0d line %0d component %0d x %0d: got %0d, model %0d",
                 desc[PD_FRAME_LSB+:FRAME_W],
                 line,
                 line_comp,
                 x,
                 current_line[x],
                 expected
                 ));
          end
          pixels_checked[LANE]++;
          above_line[line_comp][x] <= current_line[x];
          if (line_comp == 0) base_above_line[x] <= above_line[0][x];
        end
        lines_checked[LANE]++;
        line_decoded = 1'b1;
        if (line < LINES_MAX && frame_index < FRAMES_MAX && line_comp == 0) begin
          line_done[frame_index][line][LANE] = 1'b1;
        end
        if (line < COLOR_LINES_MAX && frame_index < FRAMES_MAX) begin
          comp_line_done[frame_index][line][line_comp][LANE] = 1'b1;
        end
        release_at.push_back(cycle + 1 + rand_range(0, slot_delay_max));
      end

      slots_free <= slots_free - (lb_line_start ? 1 : 0) + freed;
      if (evt_lost) lost_events[LANE]++;
    end
  end

endmodule
