module fb_dlane_chk #(
    parameter int MAX_BITS   = 16,
    parameter int PKT_DESC_W = 175,
    parameter int PD_LEN_LSB = 35,
    parameter int PKT_LEN_W  = 13,
    parameter int DLINE_W    = 42,
    parameter int CONCEALED  = 41
) (
    input logic clk_i,
    input logic rst_ni,

    // receive store
    input logic rxp_pkt_valid_i,
    input logic [PKT_DESC_W-1:0] rxp_pkt_desc_i,
    input logic dln_pkt_release_o,
    input logic dln_rd_en_o,
    input logic [5:0] dln_rd_addr_o,

    // line buffer
    input logic lb_line_valid_i,
    input logic lb_line_start_o,
    input logic lb_word_valid_i,
    input logic lb_word_ready_o,
    input logic [8*MAX_BITS-1:0] lb_word_above_i,
    input logic lb_wr_en_o,
    input logic [7:0] lb_wr_mask_o,
    input logic lb_line_done_o,
    input logic lb_line_abort_o,
    input logic [DLINE_W-1:0] lb_done_desc_o,
    input logic owe_o,
    input logic [13:0] owe_count_o,
    input logic [1:0] owe_first_comp_o,
    input logic owe_cancel_o,
    input logic owe_room_i,
    input logic owe_extend_o,
    input logic evt_lost_o,
    input logic dlane_busy_o,
    input logic seq_retire,
    input logic seq_idle
);

  logic line_open;
  logic [PKT_LEN_W-1:0] length;

  assign length = rxp_pkt_desc_i[PD_LEN_LSB+:PKT_LEN_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_open <= 1'b0;
    end else if (lb_line_start_o) begin
      line_open <= 1'b1;
    end else if (lb_line_done_o || lb_line_abort_o) begin
      line_open <= 1'b0;
    end
  end

  // controls are known out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        dln_pkt_release_o,
        dln_rd_en_o,
        lb_line_start_o,
        lb_word_ready_o,
        lb_wr_en_o,
        lb_line_done_o,
        lb_line_abort_o,
        owe_o,
        owe_cancel_o,
        evt_lost_o,
        dlane_busy_o
      }
  ))
  else $error("dlane: unknown control output");

  // packet side: reads and the release only while a packet is committed
  assert property (@(posedge clk_i) disable iff (!rst_ni) dln_rd_en_o |-> rxp_pkt_valid_i)
  else $error("dlane: payload read without a committed packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dln_rd_en_o |-> (dln_rd_addr_o < ((length + 127) >> 7)))
  else $error("dlane: payload read past the packet length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dln_pkt_release_o |-> rxp_pkt_valid_i)
  else $error("dlane: release without a committed packet");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dln_pkt_release_o |=> !dln_pkt_release_o)
  else $error("dlane: release longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rxp_pkt_valid_i && !dln_pkt_release_o |=> rxp_pkt_valid_i && $stable(
      rxp_pkt_desc_i
  ))
  else $error("dlane: committed packet changed before its release");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dln_pkt_release_o |-> !line_open)
  else $error("dlane: packet released with its line open");

  // line buffer side
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_start_o |-> lb_line_valid_i && !line_open)
  else $error("dlane: line started without a free slot or inside a line");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_wr_en_o |-> line_open && (lb_wr_mask_o != 8'd0))
  else $error("dlane: write outside a line or with an empty mask");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_done_o |-> line_open && !lb_done_desc_o[CONCEALED])
  else $error("dlane: line done outside a line or marked concealed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_done_o |=> !lb_line_done_o)
  else $error("dlane: line done longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_line_abort_o |-> line_open && !lb_line_done_o && owe_o)
  else $error("dlane: line dropped outside a line or without its concealment");

  // concealment runs: never empty, and a new run only with room for it
  assert property (@(posedge clk_i) disable iff (!rst_ni) owe_o |-> (owe_count_o != 14'd0))
  else $error("dlane: empty concealment run");
  assert property (@(posedge clk_i) disable iff (!rst_ni) owe_o |-> (owe_first_comp_o <= 2'd2))
  else $error("dlane: concealment run starting at a component past 2");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owe_o |-> owe_room_i || owe_extend_o || owe_cancel_o)
  else $error("dlane: concealment run without room");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_word_valid_i && !lb_word_ready_o |=> lb_word_valid_i && $stable(
      lb_word_above_i
  ))
  else $error("dlane: word stream changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_open |-> dlane_busy_o)
  else $error("dlane: not busy with a line open");

  // a frame start retakes the tag of a lane's frame only while the lane takes no packet
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_retire |-> seq_idle)
  else $error("dlane: frame left for a retaken tag while a packet is in hand");

  // cover the interesting outcomes
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_lost_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_retire);
  cover property (@(posedge clk_i) disable iff (!rst_ni) lb_line_done_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) lb_line_abort_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) lb_wr_en_o && (lb_wr_mask_o == 8'hff));

endmodule

bind fb_dlane fb_dlane_chk #(
    .MAX_BITS  (MAX_BITS),
    .PKT_DESC_W(PKT_DESC_W),
    .PD_LEN_LSB(PD_LEN_LSB),
    .PKT_LEN_W (PKT_LEN_W),
    .DLINE_W   (DLINE_W),
    .CONCEALED (DL_CONCEALED_BIT)
) u_chk (
    .seq_retire(u_seq.retire),
    .seq_idle(u_seq.state_q == 3'd0),
    .*
);
