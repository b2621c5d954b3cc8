module fb_dlane_kmem_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_en_i,
    input logic [3:0] wr_bank_i,
    input logic [5:0] wr_row_i,
    input logic [5:0] view_row_q,
    input logic [8:0] write_view_q,
    input logic [4:0] wr_k_i,
    input logic [16:0] wr_slot_q,
    input logic [8:0] override_valid_q,
    input logic [8:0] rd_valid_q,
    input logic [8:0] override_view_q,
    input logic [8:0] array_view_q,
    input logic [8:0] init_view_q
);

  logic [8:0] write_direct;

  always_comb begin
    for (int bank = 0; bank < 9; bank++) begin
      write_direct[bank] = wr_en_i && (wr_bank_i == bank) && (wr_row_i == view_row_q);
    end
  end

  // this cycle's write on the row in view, found a cycle ahead, equals the direct compare
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_view_q == write_direct)
  else $error("dlane kmem: write on the row in view differs from the write's bank and row");

  // the written k's slot, registered a cycle ahead, is its decode wherever the view or the
  // override takes it
  logic [16:0] slot_direct;

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      slot_direct[k] = wr_k_i == k;
    end
    slot_direct[16] = wr_k_i >= 16;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|write_view_q || wr_en_i) |-> wr_slot_q == slot_direct)
  else $error("dlane kmem: written k slot differs from the written k");

  // the registered view selects are the flags' priority, one source a bank
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      override_view_q == (~write_view_q & override_valid_q) &&
      array_view_q == (~write_view_q & ~override_valid_q & rd_valid_q) &&
      init_view_q == (~write_view_q & ~override_valid_q & ~rd_valid_q))
  else $error("dlane kmem: view select differs from the write, override and read flags");

  cover property (@(posedge clk_i) disable iff (!rst_ni) |write_view_q);

endmodule

bind fb_dlane_kmem fb_dlane_kmem_chk u_kmem_chk (.*);
