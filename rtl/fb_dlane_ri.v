module fb_dlane_ri #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    setup_i,
    code_i,
    px_ra_i,
    px_rb_i,
    ra_above_i,
    ritype_i,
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
  localparam integer WIN_W = 64;
  localparam integer ZEROS_W = 7;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer K_MAX = 16;
  localparam integer TEMP_W = CTX_A_W + 1;

  input wire clk_i;

  input wire setup_i;
  input wire code_i;
  // the prediction of either type, and Ra above Rb
  input wire [PX_W-1:0] px_ra_i;
  input wire [PX_W-1:0] px_rb_i;
  input wire ra_above_i;
  input wire ritype_i;
  input wire [NEAR_W-1:0] near_i;
  input wire [RUN_J_W-1:0] run_j_i;
  input wire [ZEROS_W-1:0] limit_i;
  input wire [GOLOMB_K_W-1:0] qbpp_i;
  input wire [PX_W-1:0] maxval_i;
  input wire [SCALED_W-1:0] range_scaled_i;
  input wire [2*CTX_A_W-1:0] ri_a_i;
  input wire [2*CTX_N_W-1:0] ri_n_i;
  input wire [2*CTX_N_W-1:0] ri_nn_i;

  input wire [WIN_W-1:0] window_i;
  input wire [ZEROS_W-1:0] zeros_i;

  output wire [PX_W-1:0] rx_o;
  output wire [ZEROS_W-1:0] length_o;
  output wire error_o;
  output wire ri_type_o;
  output wire [CTX_A_W-1:0] ri_a_o;
  output wire [CTX_N_W-1:0] ri_n_o;
  output wire [CTX_N_W-1:0] ri_nn_o;

  // line constants, copied beside the interruption pixel's logic
  (* keep *) reg [NEAR_W-1:0] near_q;
  (* keep *) reg [ZEROS_W-1:0] line_limit_q;
  (* keep *) reg [GOLOMB_K_W-1:0] qbpp_q;
  (* keep *) reg [SCALED_W-1:0] range_scaled_q;

  always @(posedge clk_i) begin
    near_q <= near_i;
    line_limit_q <= limit_i;
    qbpp_q <= qbpp_i;
    range_scaled_q <= range_scaled_i;
  end

  wire [PX_W-1:0] maxval_q;

  fb_maxval_copy #(
      .MAX_BITS(PX_W)
  ) u_maxval (
      .clk_i(clk_i),
      .maxval_i(maxval_i),
      .maxval_o(maxval_q)
  );

  // set up in the first cycle of the interruption pixel
  reg ritype_q;
  reg negative_q;
  reg [PX_W-1:0] px_q;
  reg [GOLOMB_K_W-1:0] k_q;
  reg [ZEROS_W-1:0] limit_q;
  reg [ZEROS_W-1:0] escape_zeros_q;
  reg [ZEROS_W-1:0] escape_shift_q;
  reg [ERR_W-1:0] errval_q;
  reg [CTX_A_W-1:0] a_q;
  reg [CTX_N_W-1:0] n_q;
  reg [CTX_N_W-1:0] nn_q;

  wire ritype;
  wire [CTX_A_W-1:0] a_now;
  wire [CTX_N_W-1:0] n_now;
  wire [CTX_N_W-1:0] nn_now;
  wire [TEMP_W-1:0] temp_plain;
  wire [TEMP_W-1:0] temp_run;
  wire [GOLOMB_K_W-1:0] k_plain;
  wire [GOLOMB_K_W-1:0] k_run;
  wire [GOLOMB_K_W-1:0] k_now;
  wire [ZEROS_W-1:0] limit_ri;

  assign ritype = ritype_i;
  assign a_now = ri_a_i[ritype*CTX_A_W+:CTX_A_W];
  assign n_now = ri_n_i[ritype*CTX_N_W+:CTX_N_W];
  assign nn_now = ri_nn_i[ritype*CTX_N_W+:CTX_N_W];
  // k of both contexts side by side
  assign temp_plain = {1'b0, ri_a_i[0+:CTX_A_W]};
  assign temp_run = {1'b0, ri_a_i[CTX_A_W+:CTX_A_W]} +
      {{(TEMP_W - CTX_N_W + 1) {1'b0}}, ri_n_i[CTX_N_W+1+:CTX_N_W-1]};
  assign limit_ri = line_limit_q - {{(ZEROS_W - RUN_J_W) {1'b0}}, run_j_i} - 1'b1;

  fb_ksel u_ksel_plain (
      .a_i(temp_plain),
      .n_i(ri_n_i[0+:CTX_N_W]),
      .k_o(k_plain)
  );

  fb_ksel u_ksel_run (
      .a_i(temp_run),
      .n_i(ri_n_i[CTX_N_W+:CTX_N_W]),
      .k_o(k_run)
  );

  // the contexts change only with an interruption pixel, so k of both is kept in registers and only
  // chosen in the set-up cycle
  reg [GOLOMB_K_W-1:0] k_plain_q;
  reg [GOLOMB_K_W-1:0] k_run_q;

  always @(posedge clk_i) begin
    k_plain_q <= k_plain;
    k_run_q   <= k_run;
  end

  assign k_now = ritype ? k_run_q : k_plain_q;

  always @(posedge clk_i) begin
    if (setup_i) begin
      ritype_q <= ritype;
      negative_q <= !ritype && ra_above_i;
      px_q <= ritype ? px_ra_i : px_rb_i;
      k_q <= k_now;
      limit_q <= limit_ri;
      escape_zeros_q <= limit_ri - {2'b00, qbpp_q} - 1'b1;
      escape_shift_q <= 7'd64 - limit_ri;
      a_q <= a_now;
      n_q <= n_now;
      nn_q <= nn_now;
    end
  end

  // code of the interruption pixel
  wire escape;
  wire [WIN_W-1:0] tail;
  wire [GOLOMB_K_W-1:0] k_used;
  wire [K_MAX-1:0] low_bits;
  wire [ERR_W+K_MAX-1:0] regular_value;
  wire [WIN_W-1:0] escape_window;
  wire [K_MAX-1:0] qbpp_mask;
  wire [ERR_W-1:0] escape_value;
  wire [ERR_W-1:0] merrval;
  wire [ERR_W-1:0] errval;
  wire [SCALED_W-1:0] scaled;

  assign escape = zeros_i >= escape_zeros_q;
  assign error_o = zeros_i > escape_zeros_q;
  assign tail = (window_i << zeros_i) << 1;
  assign k_used = (k_q > K_MAX[GOLOMB_K_W-1:0]) ? K_MAX[GOLOMB_K_W-1:0] : k_q;
  assign low_bits = (k_used == 0) ? {K_MAX{1'b0}} :
      (tail[WIN_W-1-:K_MAX] >> (K_MAX[GOLOMB_K_W-1:0] - k_used));
  assign regular_value = ({{(ERR_W + K_MAX - ZEROS_W) {1'b0}}, zeros_i} << k_used) |
      {{ERR_W{1'b0}}, low_bits};
  assign qbpp_mask = ~({K_MAX{1'b1}} << qbpp_q);
  assign escape_window = window_i >> escape_shift_q;
  assign escape_value = {1'b0, escape_window[K_MAX-1:0] & qbpp_mask} + 1'b1;
  assign merrval = escape ? escape_value : regular_value[ERR_W-1:0];
  assign length_o = escape ? limit_q : zeros_i + 1'b1 + {2'b00, k_used};

  // bits of the windows past the code
  wire unused_bits;
  assign unused_bits = ^{tail[WIN_W-K_MAX-1:0], regular_value[ERR_W+K_MAX-1:ERR_W],
                         escape_window[WIN_W-1:K_MAX]};

  fb_errunmap u_unmap (
      .merrval_i(merrval),
      .k_i(k_q),
      .ctx_n_i(n_q),
      .ctx_nn_i(nn_q),
      .ritype_i(ritype_q),
      .errval_o(errval)
  );

  // the error is registered, reconstruction and update follow in the next cycle
  always @(posedge clk_i) begin
    if (code_i) begin
      errval_q <= errval;
    end
  end

  fb_nearmul #(
      .MAX_BITS(MAX_BITS)
  ) u_nearmul (
      .err_i(errval_q),
      .near_i(near_q),
      .err_scaled_o(scaled)
  );

  fb_nearrec #(
      .MAX_BITS(MAX_BITS)
  ) u_rec (
      .px_i(px_q),
      .err_scaled_i(scaled),
      .negative_i(negative_q),
      .near_i(near_q),
      .maxval_i(maxval_q),
      .range_scaled_i(range_scaled_q),
      .rx_o(rx_o)
  );

  fb_riupd u_update (
      .a_i(a_q),
      .n_i(n_q),
      .nn_i(nn_q),
      .err_i(errval_q),
      .ritype_i(ritype_q),
      .a_o(ri_a_o),
      .n_o(ri_n_o),
      .nn_o(ri_nn_o)
  );

  assign ri_type_o = ritype_q;

endmodule
