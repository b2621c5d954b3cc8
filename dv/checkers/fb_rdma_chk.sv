module fb_rdma_chk #(
    parameter int LANES  = 8,
    parameter int ADDR_W = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] axi_arid_o,
    input logic [ADDR_W-1:0] axi_araddr_o,
    input logic [7:0] axi_arlen_o,
    input logic [2:0] axi_arsize_o,
    input logic [1:0] axi_arburst_o,
    input logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic axi_rready_o,
    input logic enc_start_i,
    input logic rdma_frame_start_o,
    input logic rdma_frame_parity_o,
    input logic evt_sync_err_o,
    input logic evt_cfg_err_o,
    input logic evt_rd_err_o,
    input logic [LANES-1:0] lb_src_free_i,
    input logic [LANES-1:0] rdma_alloc_o,
    input logic [11:0] rdma_alloc_line_o,
    input logic [1:0] rdma_alloc_comp_o,
    input logic rdma_alloc_last_o,
    input logic [LANES-1:0] rdma_wr_en_o
);

  localparam int BURSTS_MAX = 16;

  logic ar_beat;
  logic r_last;
  int unsigned in_flight;

  assign ar_beat = axi_arvalid_o && axi_arready_i;
  assign r_last  = axi_rvalid_i && axi_rready_o && axi_rlast_i;

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // nothing is offered or accepted in reset
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !axi_arvalid_o && !axi_rready_o &&
                   rdma_alloc_o == '0 && rdma_wr_en_o == '0 && !rdma_frame_start_o &&
                   !evt_sync_err_o && !evt_cfg_err_o && !evt_rd_err_o);

  // read address handshake
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      axi_araddr_o
  ) && $stable(
      axi_arlen_o
  ) && $stable(
      axi_arsize_o
  ) && $stable(
      axi_arburst_o
  ) && $stable(
      axi_arid_o
  ));

  a_ar_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o |-> axi_arlen_o < 8'd16 && axi_arsize_o == 3'd5 && axi_arburst_o == 2'b01 &&
      axi_arid_o == 4'd0 && axi_araddr_o[4:0] == 5'd0);

  a_ar_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o |-> {1'b0, axi_araddr_o[11:5]} + axi_arlen_o[6:0] < 8'd128);

  // read data is never refused outside reset
  a_rready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> axi_rready_o);

  // bursts in flight
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + ar_beat - r_last;
    end
  end

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= BURSTS_MAX);

  a_no_data_without_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rvalid_i |-> in_flight != 0 || ar_beat);

  // landing space: a line is given to the lanes only when each has a free source slot
  a_alloc_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdma_alloc_o != '0 |-> rdma_alloc_o == '1 && lb_src_free_i == '1);

  // component-lines of one line are given in coding order, and only a frame's last one is marked last
  logic alloc_seen;
  logic [11:0] alloc_line_q;
  logic [1:0] alloc_comp_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seen <= 1'b0;
    end else if (rdma_alloc_o != '0) begin
      alloc_seen   <= 1'b1;
      alloc_line_q <= rdma_alloc_line_o;
      alloc_comp_q <= rdma_alloc_comp_o;
    end
  end

  a_comp_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdma_alloc_o != '0 |-> rdma_alloc_comp_o <= 2'd2);

  a_comp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdma_alloc_o != '0 && rdma_alloc_comp_o != 2'd0 |->
      alloc_seen && alloc_line_q == rdma_alloc_line_o && alloc_comp_q + 2'd1 == rdma_alloc_comp_o);

  a_comp_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdma_alloc_o != '0 && alloc_seen && alloc_comp_q != 2'd0 && alloc_comp_q != 2'd2 |->
      rdma_alloc_comp_o != 2'd0);

  a_last_on_final_comp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdma_alloc_o != '0 && rdma_alloc_last_o && rdma_alloc_comp_o != 2'd0 |-> rdma_alloc_comp_o == 2'd2);

  c_comp_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rdma_alloc_o != '0 && rdma_alloc_comp_o == 2'd2);

  a_one_lane_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rdma_wr_en_o));

  a_frame_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdma_frame_start_o |=> !rdma_frame_start_o);

  // frame parity alternates from one enable from idle to the next, so frames in flight never share a copy
  logic parity_seen;
  logic parity_last;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_seen <= 1'b0;
    end else if (enc_start_i) begin
      parity_seen <= 1'b0;
    end else if (rdma_frame_start_o) begin
      parity_seen <= 1'b1;
      parity_last <= rdma_frame_parity_o;
    end
  end

  a_first_frame_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdma_frame_start_o && !parity_seen |-> !rdma_frame_parity_o);

  a_parity_alternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdma_frame_start_o && parity_seen |-> rdma_frame_parity_o != parity_last);

  c_in_flight_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_flight == BURSTS_MAX);

  c_sync_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_sync_err_o);

endmodule

bind fb_rdma fb_rdma_chk #(
    .LANES (LANES),
    .ADDR_W(ADDR_W)
) u_rdma_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi_arid_o(axi_arid_o),
    .axi_araddr_o(axi_araddr_o),
    .axi_arlen_o(axi_arlen_o),
    .axi_arsize_o(axi_arsize_o),
    .axi_arburst_o(axi_arburst_o),
    .axi_arvalid_o(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_rlast_i(axi_rlast_i),
    .axi_rvalid_i(axi_rvalid_i),
    .axi_rready_o(axi_rready_o),
    .enc_start_i(enc_start_i),
    .rdma_frame_start_o(rdma_frame_start_o),
    .rdma_frame_parity_o(rdma_frame_parity_o),
    .evt_sync_err_o(evt_sync_err_o),
    .evt_cfg_err_o(evt_cfg_err_o),
    .evt_rd_err_o(evt_rd_err_o),
    .lb_src_free_i(lb_src_free_i),
    .rdma_alloc_o(rdma_alloc_o),
    .rdma_alloc_line_o(rdma_alloc_line_o),
    .rdma_alloc_comp_o(rdma_alloc_comp_o),
    .rdma_alloc_last_o(rdma_alloc_last_o),
    .rdma_wr_en_o(rdma_wr_en_o)
);
