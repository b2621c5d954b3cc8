module fb_linebuf_chk #(
    parameter int MAX_BITS = 16,
    parameter int DECODER  = 0,
    parameter int SLOT_W   = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lb_line_valid_o,
    input logic lb_line_start_i,
    input logic lb_word_valid_o,
    input logic lb_word_ready_i,
    input logic [8*MAX_BITS-1:0] lb_word_src_o,
    input logic [8*MAX_BITS-1:0] lb_word_above_o,
    input logic lb_word_last_o,
    input logic lb_wr_en_i,
    input logic lb_line_done_i,
    input logic lb_src_free_o,
    input logic rdma_alloc_i,
    input logic rdma_wr_en_i,
    input logic rdma_wr_slot_i,
    input logic lb_wb_valid_o,
    input logic wdma_rd_req_i,
    input logic lb_rd_gnt_o,
    input logic lb_rd_valid_o,
    input logic wdma_wb_done_i,
    input logic active_q,
    input logic above_q,
    input logic [1:0] src_valid_q,
    input logic [(1<<SLOT_W)-1:0] queued_q,
    input logic [SLOT_W-1:0] wr_slot_q,
    input logic [3*SLOT_W-1:0] above_slots_q,
    input logic [SLOT_W-1:0] prev0_slot_q,
    input logic prev0_valid_q,
    input logic line_shift,
    input logic [(1<<SLOT_W)-1:0] pin_mask_i,
    input logic svc_valid_q,
    input logic svc_conceal_q,
    input logic [2:0] out_count_q
);

  logic word_taken;
  logic last_taken;

  assign word_taken = lb_word_valid_o && lb_word_ready_i;

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // nothing offered in reset
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !lb_line_valid_o && !lb_word_valid_o &&
                   !lb_rd_valid_o && !lb_rd_gnt_o);

  // word stream handshake
  a_word_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_word_valid_o && !lb_word_ready_i && !lb_line_done_i |=> lb_word_valid_o &&
      $stable(
      lb_word_src_o
  ) && $stable(
      lb_word_above_o
  ) && $stable(
      lb_word_last_o
  ));

  a_output_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_q <= 3'd4);

  // no word of a line after its last one
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken <= 1'b0;
    end else if (lb_line_start_i) begin
      last_taken <= 1'b0;
    end else if (word_taken && lb_word_last_o) begin
      last_taken <= 1'b1;
    end
  end

  a_nothing_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_taken |-> !lb_word_valid_o);

  // line ownership on the lane side
  a_start_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_start_i |-> lb_line_valid_o);

  a_done_when_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_done_i |-> active_q);

  a_start_not_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lb_line_start_i && lb_line_done_i));

  a_write_when_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_wr_en_i |-> active_q);

  // source slots belong to the read dma from allocation to line done
  if (DECODER == 0) begin : g_encoder
    a_alloc_when_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rdma_alloc_i |-> lb_src_free_o);

    a_landing_into_allocated_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rdma_wr_en_i |-> src_valid_q[rdma_wr_slot_i]);

    c_both_slots_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni) src_valid_q == 2'b11 && word_taken);
  end else begin : g_decoder
    // the slot being written is no component's row above, nor component 0's previous row, nor
    // queued for the write dma, nor a copy
    a_write_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active_q |-> !queued_q[wr_slot_q] && (wr_slot_q != above_slots_q[0+:SLOT_W]) &&
        ((SLOT_W == 2) || ((wr_slot_q != above_slots_q[SLOT_W+:SLOT_W]) &&
        (wr_slot_q != above_slots_q[2*SLOT_W+:SLOT_W]))) &&
        !(prev0_valid_q && (wr_slot_q == prev0_slot_q)) && !pin_mask_i[wr_slot_q]);

    // under the transform component 0's two rows lie in the two groups of its slots
    if (SLOT_W > 2) begin : g_color
      a_base_rows_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          active_q && line_shift |-> prev0_valid_q && (above_slots_q[0] != prev0_slot_q[0]));
    end

    a_wdma_reads_line_in_service :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wdma_rd_req_i |-> svc_valid_q);

    a_wdma_done_line_in_service :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wdma_wb_done_i |-> svc_valid_q);

    // a decoded line's read is never refused
    a_decoded_read_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wdma_rd_req_i && !svc_conceal_q |-> lb_rd_gnt_o);

    c_concealed_read_refused :
    cover property (@(posedge clk_i) disable iff (!rst_ni) wdma_rd_req_i && !lb_rd_gnt_o);

    a_grant_only_on_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lb_rd_gnt_o |-> wdma_rd_req_i);

    a_read_returns :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lb_rd_gnt_o |-> ##2 lb_rd_valid_o);

    c_two_lines_queued :
    cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(queued_q) >= 2);
  end

endmodule

bind fb_linebuf fb_linebuf_chk #(
    .MAX_BITS(MAX_BITS),
    .DECODER (DECODER),
    .SLOT_W  (LB_SLOT_W)
) u_linebuf_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .lb_line_valid_o(lb_line_valid_o),
    .lb_line_start_i(lb_line_start_i),
    .lb_word_valid_o(lb_word_valid_o),
    .lb_word_ready_i(lb_word_ready_i),
    .lb_word_src_o(lb_word_src_o),
    .lb_word_above_o(lb_word_above_o),
    .lb_word_last_o(lb_word_last_o),
    .lb_wr_en_i(lb_wr_en_i),
    .lb_line_done_i(lb_line_done_i),
    .lb_src_free_o(lb_src_free_o),
    .rdma_alloc_i(rdma_alloc_i),
    .rdma_wr_en_i(rdma_wr_en_i),
    .rdma_wr_slot_i(rdma_wr_slot_i),
    .lb_wb_valid_o(lb_wb_valid_o),
    .wdma_rd_req_i(wdma_rd_req_i),
    .lb_rd_gnt_o(lb_rd_gnt_o),
    .lb_rd_valid_o(lb_rd_valid_o),
    .wdma_wb_done_i(wdma_wb_done_i),
    .active_q(active_q),
    .above_q(above_q),
    .src_valid_q(src_valid_q),
    .queued_q(queued_q),
    .wr_slot_q(wr_slot_q),
    .above_slots_q(above_slots_q),
    .prev0_slot_q(prev0_slot_q),
    .prev0_valid_q(prev0_valid_q),
    .line_shift(line_shift),
    .pin_mask_i(pin_mask_i),
    .svc_valid_q(svc_valid_q),
    .svc_conceal_q(svc_conceal_q),
    .out_count_q(out_count_q)
);
