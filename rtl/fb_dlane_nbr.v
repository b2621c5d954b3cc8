module fb_dlane_nbr #(
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    rb_i,
    rc_i,
    rd_i,
    t1_i,
    t2_i,
    t3_i,
    near_i,
    q1_o,
    q2_o,
    bounds_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer NB_W = PX_W + XF;
  // under the transform the neighbours are signed differences, and the quantizers are built one bit
  // wider for them
  localparam integer Q_BITS = MAX_BITS + XF;
  localparam integer DIFF_W = Q_BITS + 1;
  localparam integer CMP_W = ((MAX_BITS > THRESH_W) ? MAX_BITS : THRESH_W) + 2 + XF;
  localparam integer BOUND_W = ((Q_BITS > THRESH_W) ? Q_BITS : THRESH_W) + 2;
  localparam integer Q_W = 4;

  input wire clk_i;
  input wire [NB_W-1:0] rb_i;
  input wire [NB_W-1:0] rc_i;
  input wire [NB_W-1:0] rd_i;
  input wire [THRESH_W-1:0] t1_i;
  input wire [THRESH_W-1:0] t2_i;
  input wire [THRESH_W-1:0] t3_i;
  input wire [NEAR_W-1:0] near_i;
  output wire [Q_W-1:0] q1_o;
  output wire [Q_W-1:0] q2_o;
  output wire [8*CMP_W-1:0] bounds_o;

  wire [DIFF_W-1:0] d1;
  wire [DIFF_W-1:0] d2;

  // thresholds and NEAR, one copy for each of the three quantizers
  (* keep *) reg [THRESH_W-1:0] t1_q[0:2];
  (* keep *) reg [THRESH_W-1:0] t2_q[0:2];
  (* keep *) reg [THRESH_W-1:0] t3_q[0:2];
  (* keep *) reg [NEAR_W-1:0] near_q[0:2];
  integer i;

  always @(posedge clk_i) begin
    for (i = 0; i < 3; i = i + 1) begin
      t1_q[i]   <= t1_i;
      t2_q[i]   <= t2_i;
      t3_q[i]   <= t3_i;
      near_q[i] <= near_i;
    end
  end

  wire [DIFF_W-1:0] rb_wide;
  wire [DIFF_W-1:0] rc_wide;
  wire [DIFF_W-1:0] rd_wide;
  wire [Q_BITS-1:0] bound_ref;
  wire [8*BOUND_W-1:0] bounds;

  assign rb_wide = {rb_i[NB_W-1] & (XF != 0), rb_i};
  assign rc_wide = {rc_i[NB_W-1] & (XF != 0), rc_i};
  assign rd_wide = {rd_i[NB_W-1] & (XF != 0), rd_i};
  assign d1 = rd_wide - rb_wide;
  assign d2 = rb_wide - rc_wide;

  // a difference Rc' is taken as Rc' + 2^B, which the bounds carry until the loop moves them
  generate
    if (XF != 0) begin : g_offset
      assign bound_ref = {~rc_i[NB_W-1], rc_i[PX_W-1:0]};
    end else begin : g_plain
      assign bound_ref = rc_i;
    end
  endgenerate

  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_bound
      if (CMP_W > BOUND_W) begin : g_extend
        assign bounds_o[b*CMP_W+:CMP_W] = {
          {(CMP_W - BOUND_W) {bounds[b*BOUND_W+BOUND_W-1]}}, bounds[b*BOUND_W+:BOUND_W]
        };
      end else begin : g_same
        assign bounds_o[b*CMP_W+:CMP_W] = bounds[b*BOUND_W+:CMP_W];
      end
    end
  endgenerate

  fb_gradq #(
      .MAX_BITS(Q_BITS)
  ) u_q1 (
      .diff_i(d1),
      .near_i(near_q[0]),
      .t1_i(t1_q[0]),
      .t2_i(t2_q[0]),
      .t3_i(t3_q[0]),
      .q_o(q1_o)
  );

  fb_gradq #(
      .MAX_BITS(Q_BITS)
  ) u_q2 (
      .diff_i(d2),
      .near_i(near_q[1]),
      .t1_i(t1_q[1]),
      .t2_i(t2_q[1]),
      .t3_i(t3_q[1]),
      .q_o(q2_o)
  );

  // q3 bounds against Ra, from Rc
  fb_gradq_bound #(
      .MAX_BITS(Q_BITS)
  ) u_bounds (
      .ref_i(bound_ref),
      .near_i(near_q[2]),
      .t1_i(t1_q[2]),
      .t2_i(t2_q[2]),
      .t3_i(t3_q[2]),
      .bounds_o(bounds)
  );

endmodule
