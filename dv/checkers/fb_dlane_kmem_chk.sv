module fb_dlane_kmem_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_en_i,
    input logic [3:0] wr_bank_i,
    input logic [5:0] wr_row_i,
    input logic [5:0] view_row_q,
    input logic [8:0] write_view_q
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

  cover property (@(posedge clk_i) disable iff (!rst_ni) |write_view_q);

endmodule

bind fb_dlane_kmem fb_dlane_kmem_chk u_kmem_chk (.*);
