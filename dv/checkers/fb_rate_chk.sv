module fb_rate_chk #(
    parameter int LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enc_start_i,
    input logic [LANES-1:0] ctx_near_req_i,
    input logic [LANES-1:0] rate_near_ack_o,
    input logic [LANES*4-1:0] rate_near_o
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // the request is a level held until its ack
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_near_req_i[lane] && !rate_near_ack_o[lane] |=> ctx_near_req_i[lane]);

    a_ack_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rate_near_ack_o[lane] |=> !rate_near_ack_o[lane]);

    a_ack_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rate_near_ack_o[lane] |-> $past(
        ctx_near_req_i[lane]
    ));

    a_answer_soon :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        ctx_near_req_i[lane]
    ) |-> ##[0:3] rate_near_ack_o[lane]);
  end

  a_no_ack_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> rate_near_ack_o == '0);

endmodule

bind fb_rate fb_rate_chk #(
    .LANES(LANES)
) u_rate_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .enc_start_i(enc_start_i),
    .ctx_near_req_i(ctx_near_req_i),
    .rate_near_ack_o(rate_near_ack_o),
    .rate_near_o(rate_near_o)
);
