module fb_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer COUNT_W = $clog2(DEPTH + 1),
    parameter integer FLOP_BITS_MAX = 4096
) (
    input wire clk_i,
    input wire rst_ni,

    input wire in_valid_i,
    output wire in_ready_o,
    input wire [WIDTH-1:0] in_data_i,

    output wire out_valid_o,
    input wire out_ready_i,
    output wire [WIDTH-1:0] out_data_o,

    output wire [COUNT_W-1:0] count_o
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer PTR_LAST = DEPTH - 1;

  reg active_q;
  reg [COUNT_W-1:0] count_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  wire push;
  wire pop;
  wire advance_read;

  assign in_ready_o = active_q && (count_q != DEPTH[COUNT_W-1:0]);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;

  // occupancy
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      count_q  <= {COUNT_W{1'b0}};
    end else begin
      active_q <= 1'b1;
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // pointers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (advance_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
    end
  end

  generate
    if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];

      assign advance_read = pop;
      assign out_valid_o  = (count_q != {COUNT_W{1'b0}});
      assign out_data_o   = mem_q[rd_ptr_q];

      always @(posedge clk_i) begin
        if (push) begin
          mem_q[wr_ptr_q] <= in_data_i;
        end
      end
      // the output buffer adds two cycles of latency and keeps one transfer a cycle
    end else begin : g_ram
      reg [COUNT_W-1:0] stored_q;
      reg read_pending_q;
      reg [1:0] buffer_count_q;
      reg buffer_head_q;
      reg buffer_tail_q;
      reg [WIDTH-1:0] buffer_q[0:1];
      wire [WIDTH-1:0] ram_data;
      wire buffer_room;

      // a read is issued only when the output buffer has room for it as it lands
      assign buffer_room = ({1'b0, buffer_count_q} + {2'b00, read_pending_q}) < (3'd2 + {2'b00, pop});
      assign advance_read = (stored_q != {COUNT_W{1'b0}}) && buffer_room;
      assign out_valid_o = (buffer_count_q != 2'd0);
      assign out_data_o = buffer_q[buffer_head_q];

      fb_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .MASK_EN(0),
          .FLOP_BITS_MAX(FLOP_BITS_MAX)
      ) u_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(push),
          .wr_addr_i(wr_ptr_q),
          .wr_data_i(in_data_i),
          .wr_mask_i({WIDTH{1'b1}}),
          .rd_en_i(advance_read),
          .rd_addr_i(rd_ptr_q),
          .rd_data_o(ram_data)
      );

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stored_q <= {COUNT_W{1'b0}};
          read_pending_q <= 1'b0;
          buffer_count_q <= 2'd0;
          buffer_head_q <= 1'b0;
          buffer_tail_q <= 1'b0;
        end else begin
          if (push && !advance_read) begin
            stored_q <= stored_q + 1'b1;
          end else if (advance_read && !push) begin
            stored_q <= stored_q - 1'b1;
          end
          read_pending_q <= advance_read;
          if (read_pending_q && !pop) begin
            buffer_count_q <= buffer_count_q + 1'b1;
          end else if (pop && !read_pending_q) begin
            buffer_count_q <= buffer_count_q - 1'b1;
          end
          if (read_pending_q) begin
            buffer_tail_q <= !buffer_tail_q;
          end
          if (pop) begin
            buffer_head_q <= !buffer_head_q;
          end
        end
      end

      always @(posedge clk_i) begin
        if (read_pending_q) begin
          buffer_q[buffer_tail_q] <= ram_data;
        end
      end
    end
  endgenerate

endmodule
