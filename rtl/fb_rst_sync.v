module fb_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk_i,
    input  wire rst_ni,
    output wire rst_no
);

  reg [STAGES-1:0] sync_q;

  // asserted at once, released after STAGES rising edges (STAGES >= 2)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
