module fb_dlanecolor_fv #(
    parameter int MAX_BITS = 8,
    parameter int LANES = 2
) (
    clk_i,
    rst_ni,
    rxp_pkt_valid_i,
    rxp_pkt_desc_i,
    rxp_rd_data_i,
    lb_line_valid_i,
    lb_word_valid_i,
    lb_word_above_i,
    lb_word_base_above_i,
    lb_word_base_i,
    lb_word_last_i,
    dec_en_i,
    rx_quiet_i,
    owe_room_i
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_pkt.vh"

  input logic clk_i;
  input logic rst_ni;
  input logic rxp_pkt_valid_i;
  input logic [PKT_DESC_W-1:0] rxp_pkt_desc_i;
  input logic [BEAT_W-1:0] rxp_rd_data_i;
  input logic lb_line_valid_i;
  input logic lb_word_valid_i;
  input logic [WORD_W-1:0] lb_word_above_i;
  input logic [WORD_W-1:0] lb_word_base_above_i;
  input logic [WORD_W-1:0] lb_word_base_i;
  input logic lb_word_last_i;
  input logic dec_en_i;
  input logic rx_quiet_i;
  input logic owe_room_i;

  // the decoder lane with the sequencer, the line fields, the line state machine and the run unit cut
  // off: the signals they drive into the RUNindex of each component are made free by the sby script,
  // and the ports are free so that nothing behind the cut folds to a constant first
  fb_dlane #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .LANE(0),
      .COLOR(1)
  ) u_dlane (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rxp_pkt_valid_i(rxp_pkt_valid_i),
      .rxp_pkt_desc_i(rxp_pkt_desc_i),
      .dln_pkt_release_o(),
      .dln_rd_en_o(),
      .dln_rd_addr_o(),
      .rxp_rd_data_i(rxp_rd_data_i),
      .lb_line_valid_i(lb_line_valid_i),
      .lb_line_start_o(),
      .lb_line_words_o(),
      .lb_line_comp_o(),
      .lb_line_xform_o(),
      .lb_word_valid_i(lb_word_valid_i),
      .lb_word_ready_o(),
      .lb_word_above_i(lb_word_above_i),
      .lb_word_base_above_i(lb_word_base_above_i),
      .lb_word_base_i(lb_word_base_i),
      .lb_word_last_i(lb_word_last_i),
      .lb_wr_en_o(),
      .lb_wr_word_o(),
      .lb_wr_mask_o(),
      .lb_wr_data_o(),
      .lb_line_done_o(),
      .lb_line_abort_o(),
      .lb_done_desc_o(),
      .dec_en_i(dec_en_i),
      .rx_quiet_i(rx_quiet_i),
      .owe_o(),
      .owe_extend_o(),
      .owe_zero_o(),
      .owe_first_o(),
      .owe_first_comp_o(),
      .owe_first_pos_o(),
      .owe_count_o(),
      .owe_tag_o(),
      .owe_width_o(),
      .owe_height_o(),
      .owe_mode_o(),
      .owe_cancel_o(),
      .owe_room_i(owe_room_i),
      .leave_o(),
      .leave_tag_o(),
      .start_o(),
      .start_tag_o(),
      .stop_o(),
      .retire_i(1'b0),
      .retire_tag_i(2'd0),
      .tag_hold_o(),
      .evt_lost_o(),
      .dlane_busy_o()
  );

  // free signals inside the lane
  logic line_start;
  logic line_close;
  logic [1:0] comp;
  logic color;
  logic raw;
  logic reset;
  logic index_write;
  logic [4:0] index_next;

  assign line_start = u_dlane.line_start;
  assign line_close = u_dlane.line_close;
  assign comp = u_dlane.line_comp_q;
  assign color = u_dlane.line_color_q;
  assign raw = u_dlane.line_raw_q;
  assign reset = u_dlane.line_reset_q;
  assign index_write = u_dlane.run_index_write;
  assign index_next = u_dlane.run_index_next;

  // what the lane shows the run unit and the bit fetch, and its clear
  logic clear;
  logic [4:0] run_index;
  logic [3:0] run_j;
  logic [3:0] run_j_after;

  assign clear = u_dlane.ctx_clear;
  assign run_index = u_dlane.run_index;
  assign run_j = u_dlane.run_j_now;
  assign run_j_after = u_dlane.run_j_after;

  // line history: the fields taken at the last line start, and the cycle after it
  logic first_cycle = 1'b1;
  logic open;
  logic after_start;
  logic lined;
  logic [1:0] comp_line;
  logic color_line;
  logic raw_line;
  logic reset_line;
  logic [1:0] owner;
  logic [4:0] index_before;

  always @(posedge clk_i) begin
    first_cycle <= 1'b0;
    index_before <= run_index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open <= 1'b0;
      after_start <= 1'b0;
      lined <= 1'b0;
      comp_line <= 2'd0;
      color_line <= 1'b0;
      raw_line <= 1'b0;
      reset_line <= 1'b0;
      owner <= 2'd0;
    end else begin
      after_start <= line_start;
      if (line_start) begin
        open <= 1'b1;
        lined <= 1'b1;
        comp_line <= comp;
        color_line <= color;
        raw_line <= raw;
        reset_line <= reset;
        if (!raw || reset) owner <= comp;
      end else if (line_close) begin
        open <= 1'b0;
      end
    end
  end

  // the sequencer, the line state machine and the run unit, as fb_dlanecolor_fv_chk asserts them in
  // simulation: a line starts only after the last one closed, its fields hold until it closes, a
  // grayscale line is component 0, a line whose color flag differs from the last line's begins with a
  // reset, and the RUNindex is written only inside a decoded line and never in the cycle after its start
  always @(*) begin
    if (first_cycle) assume (!rst_ni);
    if (rst_ni) begin
      if (line_start) assume (!open && comp <= 2'd2 && (color || comp == 2'd0));
      if (line_start && lined && color != color_line) assume (reset);
      if (line_close) assume (open);
      if (open) assume (comp == comp_line && color == color_line && raw == raw_line && reset == reset_line);
      if (index_write) assume (open && !raw_line && !after_start);
    end
  end

  // reference: one RUNindex a component, cleared by a line that begins with a reset
  fb_dlanecolor_ref u_ref (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_start_i(line_start),
      .line_reset_i(reset),
      .comp_i(comp),
      .run_index_wr_en_i(index_write),
      .run_index_i(index_next)
  );

  // inside a decoded line the store holds the line's component's own RUNindex, from the cycle after the
  // start, or from the cycle after the clear in a line that begins with a reset; the J values beside it
  // follow it
  logic check;

  assign check = open && !raw_line && !(after_start && reset_line);

  always @(*) begin
    if (rst_ni && check) begin
      assert (run_index == u_ref.current);
      assert (run_j == u_ref.j_current && run_j_after == u_ref.j_after);
    end
  end

  // the clear follows a line that begins with a reset by one cycle, and comes at no other time
  always @(*) begin
    if (rst_ni) assert (clear == (after_start && reset_line));
  end

  // reachability: a nonzero RUNindex of each component swapped in over another value, a clear while
  // all three hold nonzero values, and three different nonzero values at once
  logic [4:0] saved[3];

  assign saved[0] = u_dlane.comp_index_q[0];
  assign saved[1] = u_dlane.comp_index_q[1];
  assign saved[2] = u_dlane.comp_index_q[2];

  logic swapped;
  assign swapped = after_start && color_line && !raw_line && !reset_line && run_index != 5'd0 &&
      run_index != index_before;

  always @(*) begin
    if (rst_ni) begin
      cover (swapped && comp_line == 2'd0);
      cover (swapped && comp_line == 2'd1);
      cover (swapped && comp_line == 2'd2);
      cover (clear && saved[0] != 5'd0 && saved[1] != 5'd0 && saved[2] != 5'd0);
      cover (open && !after_start && u_ref.run_index[0] != 5'd0 && u_ref.run_index[1] != 5'd0 &&
             u_ref.run_index[2] != 5'd0 && u_ref.run_index[0] != u_ref.run_index[1] &&
             u_ref.run_index[0] != u_ref.run_index[2] && u_ref.run_index[1] != u_ref.run_index[2]);
    end
  end

  // inductive strengthening: the saved values against the reference, the store against the reference
  // value of the last component that decoded or reset, and the J values against the store
  logic [4:0] run_index_after;
  assign run_index_after = (run_index == 5'd31) ? run_index : run_index + 5'd1;

  always @(*) begin
    if (rst_ni) begin
      assert (owner <= 2'd2 && comp_line <= 2'd2);
      if (!lined) assert (!open && !after_start && owner == 2'd0);
      if (after_start) assert (open);
      if (lined && !color_line) assert (owner == 2'd0);
      if (open && !raw_line) assert (owner == comp_line);
      if (after_start && reset_line) begin
        assert (u_ref.run_index[0] == 5'd0 && u_ref.run_index[1] == 5'd0 && u_ref.run_index[2] == 5'd0);
      end
      if (!(after_start && reset_line)) begin
        for (int k = 0; k < 3; k++) assert (saved[k] == u_ref.run_index[k]);
        assert (run_index == ((owner == 2'd1) ? u_ref.run_index[1] :
            ((owner == 2'd2) ? u_ref.run_index[2] : u_ref.run_index[0])));
      end
      assert (run_j == u_ref.j_of(run_index) && run_j_after == u_ref.j_of(run_index_after));
    end
  end

endmodule
