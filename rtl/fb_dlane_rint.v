module fb_dlane_rint #(
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    enter_i,
    running_i,
    code_i,
    ra_i,
    d_rb_i,
    d_rb_eff_i,
    d_rb_own_i,
    d_step_i,
    d_gp_i,
    d_g_i,
    rb_now_i,
    g_now_i,
    word_ok_i,
    x_i,
    target_i,
    fill_i,
    chunk_end_i,
    settle_i,
    bits_done_i,
    end_of_line_i,
    near_i,
    run_j_i,
    limit_i,
    qbpp_i,
    maxval_i,
    range_scaled_i,
    ri_a_i,
    ri_n_i,
    ri_nn_i,
    window_i,
    zeros_i,
    setup_o,
    run_diff_o,
    rx_o,
    length_o,
    error_o,
    ri_type_o,
    ri_a_o,
    ri_n_o,
    ri_nn_o
);

  `include "fb_defs.vh"

  localparam integer PX_W = MAX_BITS;
  localparam integer X_W = PX_X_W + 1;
  localparam integer TARGET_W = 17;
  localparam integer ZEROS_W = 7;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer XF = (COLOR != 0) ? 1 : 0;
  localparam integer NB_W = PX_W + XF;
  localparam integer EFF_W = PX_W + 1 + XF;
  localparam integer WIDE_W = PX_W + 2 + 2 * XF;
  localparam integer DIFF_W = PX_W + 2 + XF;

  input wire clk_i;
  input wire rst_ni;

  // run state
  input wire enter_i;
  input wire running_i;
  input wire code_i;
  input wire [PX_W-1:0] ra_i;
  // Rb of the decode stage and at the run's end; under the transform these are differences with
  // component 0, and the decode stage also gives Rb' + g(x - 1), Rb' + g(x), g(x) - g(x - 1), g(x - 1)
  // and g(x)
  input wire [NB_W-1:0] d_rb_i;
  input wire [EFF_W-1:0] d_rb_eff_i;
  input wire [WIDE_W-1:0] d_rb_own_i;
  input wire [WIDE_W-1:0] d_step_i;
  input wire [PX_W-1:0] d_gp_i;
  input wire [PX_W-1:0] d_g_i;
  input wire [NB_W-1:0] rb_now_i;
  input wire [PX_W-1:0] g_now_i;
  input wire word_ok_i;
  input wire [X_W-1:0] x_i;
  input wire [TARGET_W-1:0] target_i;
  input wire fill_i;
  input wire [X_W-1:0] chunk_end_i;
  input wire settle_i;
  input wire bits_done_i;
  input wire end_of_line_i;

  // line constants, contexts and the code
  input wire [NEAR_W-1:0] near_i;
  input wire [RUN_J_W-1:0] run_j_i;
  input wire [ZEROS_W-1:0] limit_i;
  input wire [GOLOMB_K_W-1:0] qbpp_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [2*CTX_A_W-1:0] ri_a_i;
  input wire [2*CTX_N_W-1:0] ri_n_i;
  input wire [2*CTX_N_W-1:0] ri_nn_i;
  input wire [63:0] window_i;
  input wire [ZEROS_W-1:0] zeros_i;

  output wire setup_o;
  output wire [NB_W-1:0] run_diff_o;
  output wire [PX_W-1:0] rx_o;
  output wire [ZEROS_W-1:0] length_o;
  output wire error_o;
  output wire ri_type_o;
  output wire [CTX_A_W-1:0] ri_a_o;
  output wire [CTX_N_W-1:0] ri_n_o;
  output wire [CTX_N_W-1:0] ri_nn_o;

  wire ri_setup;
  reg [NB_W-1:0] ri_rb_q;
  reg [PX_W-1:0] ri_g_q;
  reg [X_W-1:0] ri_rb_x_q;
  reg ri_rb_valid_q;
  wire ri_type;
  wire ri_ready;
  wire ri_ra_above;
  wire [PX_W-1:0] ri_px_ra;
  wire [PX_W-1:0] ri_px_rb;

  // Rb at the run's end, taken every run cycle and on entry; it serves once the length is known and
  // the end has not moved since
  wire run_enter;

  assign run_enter = enter_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ri_rb_valid_q <= 1'b0;
    end else begin
      ri_rb_valid_q <= (running_i && word_ok_i) || run_enter;
    end
  end

  always @(posedge clk_i) begin
    if (running_i && word_ok_i) begin
      ri_rb_q   <= rb_now_i;
      ri_g_q    <= g_now_i;
      ri_rb_x_q <= target_i[X_W-1:0];
    end else if (run_enter) begin
      ri_rb_q   <= d_rb_i;
      ri_g_q    <= d_g_i;
      ri_rb_x_q <= x_i;
    end
  end

  // Rb at the run's end is taken straight from the row above when the registered copy is stale
  wire ri_rb_ok;
  wire [NB_W-1:0] rb_end;
  wire [PX_W-1:0] g_end;

  assign ri_rb_ok = ri_ready || word_ok_i;
  assign ri_ready = ri_rb_valid_q && ({{(TARGET_W - X_W) {1'b0}}, ri_rb_x_q} == target_i);
  assign rb_end = ri_ready ? ri_rb_q : rb_now_i;
  assign g_end = ri_ready ? ri_g_q : g_now_i;

  generate
    if (XF != 0) begin : g_xform
      // the run value is Ra' = Ra - g(x - 1), kept for the run; RItype from |Ra' - Rb'| and the
      // prediction clamp(Ra' + g(x)) or clamp(Rb' + g(x)), each from sums formed with Ra last, as in
      // the decode loop; a run that ends in its entry cycle takes them from the decode stage
      reg [NB_W-1:0] run_diff_q;
      wire [DIFF_W-1:0] ra_wide;
      wire [DIFF_W-1:0] difference;
      wire [DIFF_W-1:0] magnitude;
      wire [WIDE_W-1:0] sum_ra;
      wire [WIDE_W-1:0] sum_rb;
      wire [WIDE_W-1:0] run_diff_wide;
      wire [WIDE_W-1:0] rb_end_wide;
      wire [WIDE_W-1:0] g_end_wide;
      wire [WIDE_W-1:0] maxval_wide;
      wire [NB_W-1:0] enter_diff;

      assign enter_diff = {1'b0, ra_i} - {1'b0, d_gp_i};

      always @(posedge clk_i) begin
        if (enter_i) begin
          run_diff_q <= enter_diff;
        end
      end

      assign ra_wide = {{(DIFF_W - PX_W) {1'b0}}, ra_i};
      assign run_diff_wide = {{(WIDE_W - NB_W) {run_diff_q[NB_W-1]}}, run_diff_q};
      assign rb_end_wide = {{(WIDE_W - NB_W) {rb_end[NB_W-1]}}, rb_end};
      assign g_end_wide = {{(WIDE_W - PX_W) {1'b0}}, g_end};
      assign maxval_wide = {{(WIDE_W - PX_W) {1'b0}}, maxval_i};
      assign difference = run_enter ?
          (ra_wide - {{(DIFF_W - EFF_W) {d_rb_eff_i[EFF_W-1]}}, d_rb_eff_i}) :
          (run_diff_wide[DIFF_W-1:0] - rb_end_wide[DIFF_W-1:0]);
      assign magnitude = difference[DIFF_W-1] ? -difference : difference;
      assign ri_type = magnitude <= {{(DIFF_W - NEAR_W) {1'b0}}, near_i};
      assign ri_ra_above = !difference[DIFF_W-1] && (difference != {DIFF_W{1'b0}});
      assign sum_ra = run_enter ? ({{(WIDE_W - PX_W) {1'b0}}, ra_i} + d_step_i) :
          (run_diff_wide + g_end_wide);
      assign sum_rb = run_enter ? d_rb_own_i : (rb_end_wide + g_end_wide);
      assign ri_px_ra = sum_ra[WIDE_W-1] ? {PX_W{1'b0}} :
          (($signed(sum_ra) > $signed(maxval_wide)) ? maxval_i : sum_ra[PX_W-1:0]);
      assign ri_px_rb = sum_rb[WIDE_W-1] ? {PX_W{1'b0}} :
          (($signed(sum_rb) > $signed(maxval_wide)) ? maxval_i : sum_rb[PX_W-1:0]);
      assign run_diff_o = run_diff_q;

      wire unused_value;
      assign unused_value = ^{run_diff_wide[WIDE_W-1:DIFF_W], rb_end_wide[WIDE_W-1:DIFF_W]};
    end else begin : g_plain
      // RItype from |Ra - Rb| against NEAR, with Ra the run value; a run that ends in its entry cycle
      // has neither registered yet, so both come from the decode stage
      reg [PX_W-1:0] run_value_q;
      wire [PX_W-1:0] ri_ra;
      wire [PX_W-1:0] ri_rb;
      wire [PX_W:0] ri_difference;

      // a copy of Ra for the run, away from the loads of the decode loop
      always @(posedge clk_i) begin
        if (enter_i) begin
          run_value_q <= ra_i;
        end
      end

      assign ri_ra = run_enter ? ra_i : run_value_q;
      assign ri_rb = run_enter ? d_rb_i : rb_end;
      assign ri_difference = (ri_ra > ri_rb) ? ({1'b0, ri_ra} - {1'b0, ri_rb}) :
          ({1'b0, ri_rb} - {1'b0, ri_ra});
      assign ri_type = ri_difference <= {{(PX_W + 1 - NEAR_W) {1'b0}}, near_i};
      assign ri_ra_above = ri_ra > ri_rb;
      assign ri_px_ra = ri_ra;
      assign ri_px_rb = ri_rb;
      assign run_diff_o = run_value_q;

      wire unused_xform;
      assign unused_xform = ^{d_rb_eff_i, d_rb_own_i, d_step_i, d_gp_i, d_g_i, g_end};
    end
  endgenerate

  // interruption set-up in the run's last cycle, which may write the run's last pixels
  wire run_filled;

  assign run_filled = fill_i ? ({{(TARGET_W - X_W) {1'b0}}, chunk_end_i} == target_i) :
      ({{(TARGET_W - X_W) {1'b0}}, x_i} == target_i);
  assign ri_setup = (run_enter && settle_i) || (running_i && ri_rb_ok && (settle_i ||
      (bits_done_i && !end_of_line_i && run_filled)));
  assign setup_o = ri_setup;

  fb_dlane_ri #(
      .MAX_BITS(MAX_BITS)
  ) u_ri (
      .clk_i(clk_i),
      .setup_i(ri_setup),
      .code_i(code_i),
      .px_ra_i(ri_px_ra),
      .px_rb_i(ri_px_rb),
      .ra_above_i(ri_ra_above),
      .ritype_i(ri_type),
      .near_i(near_i),
      .run_j_i(run_j_i),
      .limit_i(limit_i),
      .qbpp_i(qbpp_i),
      .maxval_i(maxval_i),
      .range_scaled_i(range_scaled_i),
      .ri_a_i(ri_a_i),
      .ri_n_i(ri_n_i),
      .ri_nn_i(ri_nn_i),
      .window_i(window_i),
      .zeros_i(zeros_i),
      .rx_o(rx_o),
      .length_o(length_o),
      .error_o(error_o),
      .ri_type_o(ri_type_o),
      .ri_a_o(ri_a_o),
      .ri_n_o(ri_n_o),
      .ri_nn_o(ri_nn_o)
  );


endmodule
