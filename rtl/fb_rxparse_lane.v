`include "fb_bus.vh"

module fb_rxparse_lane (
    input wire clk_i,
    input wire rst_ni,

    // parser side
    input wire fill_write_i,
    input wire [5:0] fill_addr_i,
    input wire [127:0] fill_data_i,
    input wire commit_i,
    input wire [`FB_PKT_DESC_W-1:0] commit_desc_i,
    output wire full_o,

    // lane side
    output wire pkt_valid_o,
    output wire [`FB_PKT_DESC_W-1:0] pkt_desc_o,
    input wire release_i,
    input wire rd_en_i,
    input wire [5:0] rd_addr_i,
    output wire [127:0] rd_data_o
);

  `include "fb_defs.vh"
  `include "fb_pkt.vh"

  localparam integer STORE_DEPTH = 2 * (1 << PKT_BEAT_ADDR_W);

  reg head_q;
  reg [1:0] committed_q;
  reg [PKT_DESC_W-1:0] desc0_q;
  reg [PKT_DESC_W-1:0] desc1_q;
  wire fill_half;
  wire do_release;

  assign fill_half = head_q ^ committed_q[0];
  assign full_o = committed_q[1];
  assign pkt_valid_o = (committed_q != 2'd0);
  assign pkt_desc_o = head_q ? desc1_q : desc0_q;
  assign do_release = release_i && pkt_valid_o;

  // halves are committed and released in arrival order, and the parser fills
  // the half after the committed ones, so a release never moves that half
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= 1'b0;
      committed_q <= 2'd0;
    end else begin
      if (do_release) begin
        head_q <= !head_q;
      end
      if (commit_i && !do_release) begin
        committed_q <= committed_q + 2'd1;
      end else if (do_release && !commit_i) begin
        committed_q <= committed_q - 2'd1;
      end
    end
  end

  // descriptors of the two halves
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc0_q <= {PKT_DESC_W{1'b0}};
      desc1_q <= {PKT_DESC_W{1'b0}};
    end else if (commit_i) begin
      if (fill_half) begin
        desc1_q <= commit_desc_i;
      end else begin
        desc0_q <= commit_desc_i;
      end
    end
  end

  fb_ram_1r1w #(
      .WIDTH  (BEAT_W),
      .DEPTH  (STORE_DEPTH),
      .MASK_EN(0)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_en_i(fill_write_i),
      .wr_addr_i({fill_half, fill_addr_i}),
      .wr_data_i(fill_data_i),
      .wr_mask_i({BEAT_W{1'b1}}),
      .rd_en_i(rd_en_i),
      .rd_addr_i({head_q, rd_addr_i}),
      .rd_data_o(rd_data_o)
  );

endmodule
