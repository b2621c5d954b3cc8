module fb_dlane_line #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer COLOR = 1
) (
    clk_i,
    load_i,
    desc_i,
    raw_pending_i,
    raw_o,
    band_o,
    reset_o,
    length_o,
    bits_o,
    near_o,
    t1_o,
    t2_o,
    t3_o,
    p0_o,
    maxval_o,
    range_scaled_o,
    qbpp_o,
    limit_o,
    escape_shift_o,
    escape_zeros_o,
    init_a_o,
    sw_o,
    words_o,
    comp_o,
    color_o,
    xform_o,
    xform_frame_o,
    c0_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_pkt.vh"

  localparam integer LANES_LOG2 = (LANES > 1) ? $clog2(LANES) : 0;
  localparam integer ZEROS_W = 7;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam integer X_W = PX_X_W + 1;
  localparam integer DESC_COLOR = ((COLOR != 0) && (PKT_DESC_W >= PD_MODE_LSB + MODE_W)) ? 1 : 0;

  input wire clk_i;
  input wire load_i;
  input wire [PKT_DESC_W-1:0] desc_i;
  input wire raw_pending_i;

  output reg raw_o;
  output reg band_o;
  output reg reset_o;
  output reg [PKT_LEN_W-1:0] length_o;
  output reg [BITS_W-1:0] bits_o;
  output reg [NEAR_W-1:0] near_o;
  output reg [THRESH_W-1:0] t1_o;
  output reg [THRESH_W-1:0] t2_o;
  output reg [THRESH_W-1:0] t3_o;
  output reg [PX_W-1:0] p0_o;
  output reg [PX_W-1:0] maxval_o;
  output reg [SCALED_W-1:0] range_scaled_o;
  output reg [GOLOMB_K_W-1:0] qbpp_o;
  output reg [ZEROS_W-1:0] limit_o;
  output reg [ZEROS_W-1:0] escape_shift_o;
  output reg [ZEROS_W-1:0] escape_zeros_o;
  output reg [CTX_A_W-1:0] init_a_o;
  output reg [X_W-1:0] sw_o;
  output reg [WORD_ADDR_W:0] words_o;
  output reg [COMP_W-1:0] comp_o;
  output reg color_o;
  output reg xform_o;
  output reg xform_frame_o;
  output reg [PX_W-1:0] c0_o;

  // packet fields of the line
  wire [NEAR_W-1:0] desc_near;
  wire [WIDTH_W-1:0] desc_width;
  wire [BITS_W-1:0] desc_bits;
  wire [WIDTH_W-1:0] stripe_width;

  assign desc_near = desc_i[PD_NEAR_LSB+:NEAR_W];
  assign desc_width = desc_i[PD_WIDTH_LSB+:WIDTH_W];
  assign desc_bits = desc_i[PD_BITS_LSB+:BITS_W];
  assign stripe_width = desc_width >> LANES_LOG2;

  wire [COMP_W-1:0] desc_comp;
  wire [MODE_W-1:0] desc_mode;

  generate
    if (DESC_COLOR != 0) begin : g_desc_color
      assign desc_comp = desc_i[PD_COMP_LSB+:COMP_W];
      assign desc_mode = desc_i[PD_MODE_LSB+:MODE_W];
    end else begin : g_desc_gray
      assign desc_comp = {COMP_W{1'b0}};
      assign desc_mode = MODE_GRAY;
    end
  endgenerate

  // range table
  wire [PX_W-1:0] table_maxval;
  wire [MOD_W-1:0] table_mod;
  wire [RANGE_W-1:0] table_range;
  wire [RANGE_W-1:0] table_range_half;
  wire [SCALED_W-1:0] table_range_scaled;
  wire [SCALED_W-1:0] table_half_scaled;
  wire [GOLOMB_K_W-1:0] table_qbpp;
  wire [ZEROS_W-1:0] table_limit;
  wire [CTX_A_W-1:0] table_init_a;
  wire [SCALED_W-1:0] table_inverse;

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(desc_bits),
      .near_i(desc_near),
      .maxval_o(table_maxval),
      .mod_o(table_mod),
      .range_o(table_range),
      .range_half_o(table_range_half),
      .range_scaled_o(table_range_scaled),
      .half_scaled_o(table_half_scaled),
      .qbpp_o(table_qbpp),
      .limit_o(table_limit),
      .init_a_o(table_init_a),
      .inverse_o(table_inverse)
  );

  // registered when the packet is checked
  always @(posedge clk_i) begin
    if (load_i) begin
      raw_o <= desc_i[PD_RAW_BIT];
      band_o <= desc_i[PD_BAND_BIT];
      reset_o <= desc_i[PD_BAND_BIT] || desc_i[PD_CTXRST_BIT] || raw_pending_i;
      length_o <= desc_i[PD_LEN_LSB+:PKT_LEN_W];
      bits_o <= desc_bits;
      near_o <= desc_near;
      t1_o <= desc_i[PD_T1_LSB+:THRESH_W];
      t2_o <= desc_i[PD_T2_LSB+:THRESH_W];
      t3_o <= desc_i[PD_T3_LSB+:THRESH_W];
      p0_o <= desc_i[PD_P0_LSB+:PX_W];
      maxval_o <= table_maxval;
      range_scaled_o <= table_range_scaled;
      qbpp_o <= table_qbpp;
      limit_o <= table_limit;
      escape_shift_o <= 7'd64 - table_limit;
      escape_zeros_o <= table_limit - {2'b00, table_qbpp} - 1'b1;
      init_a_o <= table_init_a;
      sw_o <= stripe_width[X_W-1:0];
      words_o <= stripe_width[X_W-1:3];
      comp_o <= desc_comp;
      color_o <= desc_mode != MODE_GRAY;
      xform_o <= (desc_mode == MODE_XFORM) && (desc_comp != {COMP_W{1'b0}});
      xform_frame_o <= desc_mode == MODE_XFORM;
      // component 0's band constant of the same line, for components 1 and 2
      if (desc_comp == {COMP_W{1'b0}}) begin
        c0_o <= desc_i[PD_P0_LSB+:PX_W];
      end
    end
  end

  // table values and fields the decoder has no use for
  wire unused_table;
  assign unused_table = ^{table_mod, table_range, table_range_half, table_half_scaled, table_inverse,
                          stripe_width[WIDTH_W-1:X_W]};

endmodule
