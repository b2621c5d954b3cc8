module fb_wdma_chk #(
    parameter int LANES  = 8,
    parameter int ADDR_W = 32,
    parameter int COPIES = 4,
    parameter int END_COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] axi_awid_o,
    input logic [ADDR_W-1:0] axi_awaddr_o,
    input logic [7:0] axi_awlen_o,
    input logic [2:0] axi_awsize_o,
    input logic [1:0] axi_awburst_o,
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic [255:0] axi_wdata_o,
    input logic [31:0] axi_wstrb_o,
    input logic axi_wlast_o,
    input logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic axi_bvalid_i,
    input logic axi_bready_o,
    input logic [LANES-1:0] wdma_rd_req_o,
    input logic [LANES-1:0] wdma_wb_done_o,
    input logic [LANES-1:0] lb_wb_valid_i,
    input logic [LANES-1:0] wdma_wb_take_o,
    input logic evt_dec_line_o,
    input logic evt_dec_frame_o,
    input logic evt_wr_err_o,
    input logic evt_conceal_o,
    input logic dec_frame_start_i,
    input logic [END_COUNT_W-1:0] end_lines_q[COPIES],
    input logic [END_COUNT_W-1:0] stale_ends_q[COPIES]
);

  localparam int BURSTS_MAX = 8;

  logic aw_beat;
  logic w_beat;
  logic b_beat;
  logic aw_new;
  logic aw_held_q;
  int unsigned in_flight;
  int unsigned w_count;
  int unsigned lengths[$];

  assign aw_beat = axi_awvalid_o && axi_awready_i;
  assign w_beat  = axi_wvalid_o && axi_wready_i;
  assign b_beat  = axi_bvalid_i && axi_bready_o;
  assign aw_new  = axi_awvalid_o && !aw_held_q;

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // nothing is offered or accepted in reset
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !axi_awvalid_o && !axi_wvalid_o && !axi_bready_o &&
                   wdma_rd_req_o == '0 && wdma_wb_done_o == '0 && !evt_dec_line_o &&
                   !evt_dec_frame_o && !evt_wr_err_o && !evt_conceal_o);

  // write address and data handshakes
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      axi_awaddr_o
  ) && $stable(
      axi_awlen_o
  ) && $stable(
      axi_awsize_o
  ) && $stable(
      axi_awburst_o
  ) && $stable(
      axi_awid_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      axi_wdata_o
  ) && $stable(
      axi_wstrb_o
  ) && $stable(
      axi_wlast_o
  ));

  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o |-> axi_awlen_o < 8'd16 && axi_awsize_o == 3'd5 && axi_awburst_o == 2'b01 &&
      axi_awid_o == 4'd0 && axi_awaddr_o[4:0] == 5'd0);

  a_aw_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o |-> {1'b0, axi_awaddr_o[11:5]} + axi_awlen_o[6:0] < 8'd128);

  a_strobe_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |-> axi_wstrb_o != '0);

  // wlast ends each burst after exactly its length; data never runs ahead of its address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      in_flight <= 0;
      w_count   <= 0;
      lengths.delete();
    end else begin
      aw_held_q <= axi_awvalid_o && !axi_awready_i;
      in_flight <= in_flight + aw_beat - b_beat;
      if (aw_new) begin
        lengths.push_back(axi_awlen_o + 1);
      end
      if (w_beat) begin
        if (lengths.size() == 0 && !aw_new) begin
          $error("%m: write data without an address");
        end else begin
          int unsigned length;
          length = (lengths.size() != 0) ? lengths[0] : axi_awlen_o + 1;
          if (axi_wlast_o != (w_count + 1 == length)) begin
            $error("%m: wlast %0d at beat %0d of %0d", axi_wlast_o, w_count, length);
          end
          if (axi_wlast_o) begin
            w_count <= 0;
            void'(lengths.pop_front());
          end else begin
            w_count <= w_count + 1;
          end
        end
      end
    end
  end

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= BURSTS_MAX);

  a_no_response_without_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_beat |-> in_flight != 0);

  // line ownership towards the decoder lanes
  a_one_read_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wdma_rd_req_o));

  // a lane's line is taken while offered, then read and released before the lane's next take
  logic [LANES-1:0] taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken <= '0;
    else taken <= (taken | wdma_wb_take_o) & ~wdma_wb_done_o;
  end

  a_take_offered_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(wdma_wb_take_o) && ((wdma_wb_take_o & ~lb_wb_valid_i) == '0));

  a_take_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wdma_wb_take_o & taken) == '0);

  a_read_taken_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wdma_rd_req_o & ~taken) == '0);

  a_release_taken_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wdma_wb_done_o & ~taken) == '0);

  c_in_flight_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_flight == BURSTS_MAX);

  c_frame_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_dec_frame_o);

  // each decoder frame ends once, so frame events never outnumber frame starts
  longint unsigned frame_starts;
  longint unsigned frame_ends;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_starts <= 0;
      frame_ends   <= 0;
    end else begin
      frame_starts <= frame_starts + dec_frame_start_i;
      frame_ends   <= frame_ends + evt_dec_frame_o;
    end
  end

  a_frame_ends_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_ends <= frame_starts);

  // last lines in flight: at most the response queue, the address stage and setup hold them, and the lines
  // of older frames are among them
  localparam int END_LINES_MAX = BURSTS_MAX + 2;

  for (genvar t = 0; t < COPIES; t++) begin : g_tag
    a_end_lines_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_lines_q[t] <= END_LINES_MAX);

    a_stale_within_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale_ends_q[t] <= end_lines_q[t]);
  end

  // no line is taken in the cycle of a frame start, whose copy its fields step would read
  a_no_take_at_frame_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_frame_start_i |-> wdma_wb_take_o == '0);

endmodule

bind fb_wdma fb_wdma_chk #(
    .LANES (LANES),
    .ADDR_W(ADDR_W),
    .COPIES(DEC_COPIES),
    .END_COUNT_W(END_COUNT_W)
) u_wdma_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi_awid_o(axi_awid_o),
    .axi_awaddr_o(axi_awaddr_o),
    .axi_awlen_o(axi_awlen_o),
    .axi_awsize_o(axi_awsize_o),
    .axi_awburst_o(axi_awburst_o),
    .axi_awvalid_o(axi_awvalid_o),
    .axi_awready_i(axi_awready_i),
    .axi_wdata_o(axi_wdata_o),
    .axi_wstrb_o(axi_wstrb_o),
    .axi_wlast_o(axi_wlast_o),
    .axi_wvalid_o(axi_wvalid_o),
    .axi_wready_i(axi_wready_i),
    .axi_bvalid_i(axi_bvalid_i),
    .axi_bready_o(axi_bready_o),
    .wdma_rd_req_o(wdma_rd_req_o),
    .wdma_wb_done_o(wdma_wb_done_o),
    .lb_wb_valid_i(lb_wb_valid_i),
    .wdma_wb_take_o(wdma_wb_take_o),
    .evt_dec_line_o(evt_dec_line_o),
    .evt_dec_frame_o(evt_dec_frame_o),
    .evt_wr_err_o(evt_wr_err_o),
    .evt_conceal_o(evt_conceal_o),
    .dec_frame_start_i(dec_frame_start_i),
    .end_lines_q(end_lines_q),
    .stale_ends_q(stale_ends_q)
);
