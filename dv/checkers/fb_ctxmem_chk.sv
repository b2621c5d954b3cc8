module fb_ctxmem_chk #(
    parameter int MAX_BITS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic rd_en_i,
    input logic [5:0] rd_row_i,
    input logic wr_en_i,
    input logic [3:0] wr_bank_i,
    input logic [5:0] wr_row_i,
    input logic [43:0] wr_ctx_i,
    input logic [9*44-1:0] rd_ctx_o
);

  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int N_LSB = 37;
  localparam int B_LSB = 21;
  localparam int C_LSB = 29;

  logic [5:0] view_row;
  logic view_known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_row   <= '0;
      view_known <= 1'b0;
    end else if (rd_en_i) begin
      view_row   <= rd_row_i;
      view_known <= 1'b1;
    end
  end

  // controls are known and addresses in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clear_i, rd_en_i, wr_en_i}))
  else $error("ctxmem: unknown control");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> rd_row_i < ROWS)
  else $error("ctxmem: read row out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en_i |-> (wr_row_i < ROWS) && (wr_bank_i < BANKS))
  else $error("ctxmem: write address out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> !$isunknown(wr_ctx_i))
  else $error("ctxmem: unknown write data");

  // a clear leaves every context of the viewed row in its initial state
  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          clear_i && !rd_en_i ##1 !(wr_en_i && wr_bank_i == bank && wr_row_i == view_row) |->
          rd_ctx_o[bank*CTX_W+N_LSB+:7] == 7'd1 && rd_ctx_o[bank*CTX_W+B_LSB+:8] == 8'd0 &&
          rd_ctx_o[bank*CTX_W+C_LSB+:8] == 8'd0)
      else $error("ctxmem: context %0d not initial after a clear", bank);

      // a write to the viewed row shows at once and stays until replaced
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          view_known && wr_en_i && !clear_i && wr_bank_i == bank && wr_row_i == view_row |->
          rd_ctx_o[bank*CTX_W+:CTX_W] == wr_ctx_i)
      else $error("ctxmem: write to context %0d not forwarded", bank);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          view_known && wr_en_i && !clear_i && !rd_en_i && wr_bank_i == bank &&
          wr_row_i == view_row ##1 !clear_i && !(wr_en_i && wr_bank_i == bank) |->
          rd_ctx_o[bank*CTX_W+:CTX_W] == $past(
          wr_ctx_i
      ))
      else $error("ctxmem: forwarded context %0d lost", bank);
    end
  endgenerate

endmodule

bind fb_ctxmem fb_ctxmem_chk #(.MAX_BITS(MAX_BITS)) u_ctxmem_chk (.*);
