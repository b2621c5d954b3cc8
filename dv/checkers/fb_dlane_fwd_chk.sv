module fb_dlane_fwd_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic pend_valid_q,
    input logic [3:0] pend_bank_q,
    input logic [5:0] pend_row_q,
    input logic [5:0] d_row_i,
    input logic [8:0] forward_hit_o,
    input logic upd_en_i,
    input logic [3:0] upd_bank_i,
    input logic pend_halve,
    input logic [4:0] run_index_o,
    input logic [3:0] run_j_q,
    input logic [3:0] run_j_after_q,
    input logic [4:0] pend_k_q,
    input logic [16:0] pend_slot_q
);

  logic [8:0] hit_direct;

  always_comb begin
    for (int bank = 0; bank < 9; bank++) begin
      hit_direct[bank] = pend_valid_q && (pend_bank_q == bank) && (pend_row_q == d_row_i);
    end
  end

  // J of the run index and of the next index, registered beside the store's index, equal the table
  logic [3:0] j_direct;
  logic [3:0] j_after_direct;

  fb_jtab u_jtab_direct (
      .index_i(run_index_o),
      .j_o(j_direct)
  );

  fb_jtab u_jtab_after_direct (
      .index_i((run_index_o == 5'd31) ? run_index_o : run_index_o + 5'd1),
      .j_o(j_after_direct)
  );

  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_j_q == j_direct) && (run_j_after_q == j_after_direct))
  else $error("dlane fwd: registered J differs from the table at the run index");

  // the hit found a cycle ahead equals the direct compare, so the decode row only moves with a read
  assert property (@(posedge clk_i) disable iff (!rst_ni) forward_hit_o == hit_direct)
  else $error("dlane fwd: forwarding hit differs from the pending update's bank and row");

  cover property (@(posedge clk_i) disable iff (!rst_ni) |forward_hit_o);

  // the forwarded k's slot, registered with it, is its decode: one slot a k below 16, the last above
  logic [16:0] slot_direct;

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      slot_direct[k] = pend_k_q == k;
    end
    slot_direct[16] = pend_k_q >= 16;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) |forward_hit_o |-> pend_slot_q == slot_direct)
  else $error("dlane fwd: forwarded k slot differs from the forwarded k");

  // a pixel decoded with the forwarded context whose update halves A, B and N
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      upd_en_i && (upd_bank_i < 4'd9) && forward_hit_o[upd_bank_i] && pend_halve);

endmodule

bind fb_dlane_fwd fb_dlane_fwd_chk u_fwd_chk (.*);
