module fb_genc #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32
) (
    clk_i,
    rst_ni,
    enc_cfg_i,
    ctx_sym_valid_i,
    genc_sym_ready_o,
    ctx_sym_i,
    genc_tok_valid_o,
    pack_tok_ready_i,
    genc_tok_type_o,
    genc_tok_bits_o,
    genc_tok_len_o,
    genc_tok_line_o,
    genc_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"

  localparam integer QBPP_W = GOLOMB_K_W;
  localparam integer TEMP_W = CTX_A_W + 1;

  input wire clk_i;
  input wire rst_ni;

  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;

  input wire ctx_sym_valid_i;
  output wire genc_sym_ready_o;
  input wire [SYM_W-1:0] ctx_sym_i;

  output wire genc_tok_valid_o;
  input wire pack_tok_ready_i;
  output wire [SYM_TYPE_W-1:0] genc_tok_type_o;
  output wire [TOKEN_W-1:0] genc_tok_bits_o;
  output wire [TOKEN_LEN_W-1:0] genc_tok_len_o;
  output wire [SYM_PAYLOAD_W-1:0] genc_tok_line_o;
  output wire genc_busy_o;

  wire advance;
  reg active_q;

  // stage 0: symbol register
  reg sym_valid_q;
  reg [SYM_TYPE_W-1:0] sym_type_q;
  reg [SYM_PAYLOAD_W-1:0] sym_payload_q;

  // line constants
  reg near_zero_q;
  reg [QBPP_W-1:0] qbpp_q;
  reg [TOKEN_LEN_W-1:0] limit_q;

  // stage 1: k and code parameters
  reg sel_valid_q;
  reg [SYM_TYPE_W-1:0] sel_type_q;
  reg [SYM_PAYLOAD_W-1:0] sel_payload_q;
  reg sel_golomb_q;
  reg sel_near_zero_q;
  reg [GOLOMB_K_W-1:0] sel_k_q;
  reg [TOKEN_LEN_W-1:0] sel_limit_q;
  reg [QBPP_W-1:0] sel_qbpp_q;
  reg [TOKEN_W-1:0] sel_bits_q;
  reg [TOKEN_LEN_W-1:0] sel_len_q;

  // stage 2: mapped value
  reg map_valid_q;
  reg [SYM_TYPE_W-1:0] map_type_q;
  reg [SYM_PAYLOAD_W-1:0] map_payload_q;
  reg map_golomb_q;
  reg [ERR_W-1:0] map_value_q;
  reg [GOLOMB_K_W-1:0] map_k_q;
  reg [TOKEN_LEN_W-1:0] map_limit_q;
  reg [QBPP_W-1:0] map_qbpp_q;
  reg [TOKEN_W-1:0] map_bits_q;
  reg [TOKEN_LEN_W-1:0] map_len_q;

  // stage 3: token register
  reg tok_valid_q;
  reg [SYM_TYPE_W-1:0] tok_type_q;
  reg [SYM_PAYLOAD_W-1:0] tok_line_q;
  reg [TOKEN_W-1:0] tok_bits_q;
  reg [TOKEN_LEN_W-1:0] tok_len_q;

  assign advance = !tok_valid_q || pack_tok_ready_i;

  // a symbol taken while the pipeline stalls waits in the skid register, so ready is a register
  reg skid_valid_q;
  reg [SYM_W-1:0] skid_q;
  wire sym_take;
  wire [SYM_W-1:0] sym_in;
  wire sym_in_valid;

  assign genc_sym_ready_o = active_q && !skid_valid_q;
  assign sym_take = ctx_sym_valid_i && genc_sym_ready_o;
  assign sym_in = skid_valid_q ? skid_q : ctx_sym_i;
  assign sym_in_valid = skid_valid_q || sym_take;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      skid_valid_q <= 1'b0;
      sym_valid_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (advance) begin
        skid_valid_q <= 1'b0;
        sym_valid_q  <= sym_in_valid;
      end else if (sym_take) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (sym_take && !advance) begin
      skid_q <= ctx_sym_i;
    end
    if (advance && sym_in_valid) begin
      sym_type_q <= sym_in[SYM_TYPE_LSB+:SYM_TYPE_W];
      sym_payload_q <= sym_in[SYM_PAYLOAD_W-1:0];
    end
  end

  // line constants
  wire line_parity;
  wire [BITS_W-1:0] line_bits;
  wire [NEAR_W-1:0] line_near;
  wire [QBPP_W-1:0] line_qbpp;
  wire [TOKEN_LEN_W-1:0] line_limit;
  wire take_line;

  assign line_parity = sym_payload_q[SYM_FRAME_LSB];
  assign line_bits   = enc_cfg_i[line_parity*ENC_CFG_W+EC_BITS_LSB+:BITS_W];
  assign line_near   = sym_payload_q[SYM_NEAR_LSB+:NEAR_W];
  assign take_line   = advance && sym_valid_q && (sym_type_q == SYM_LINE);

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(line_bits),
      .near_i(line_near),
      .maxval_o(),
      .mod_o(),
      .range_o(),
      .range_half_o(),
      .range_scaled_o(),
      .half_scaled_o(),
      .qbpp_o(line_qbpp),
      .limit_o(line_limit),
      .init_a_o(),
      .inverse_o()
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_zero_q <= 1'b1;
      qbpp_q <= {QBPP_W{1'b0}};
      limit_q <= {TOKEN_LEN_W{1'b0}};
    end else if (take_line) begin
      near_zero_q <= (line_near == {NEAR_W{1'b0}});
      qbpp_q <= line_qbpp;
      limit_q <= line_limit;
    end
  end

  // symbol fields
  wire is_interrupt;
  wire [CTX_A_W-1:0] sym_a;
  wire [CTX_N_W-1:0] sym_n;
  wire sym_ritype;
  wire [RUN_J_W-1:0] sym_j;
  wire [SYM_ONES_W-1:0] sym_ones;
  wire [SYM_REM_W-1:0] sym_rem;

  assign is_interrupt = (sym_type_q == SYM_INTERRUPT) || (sym_type_q == SYM_END_INTERRUPT);
  assign sym_a = sym_payload_q[SYM_A_LSB+:CTX_A_W];
  assign sym_n = sym_payload_q[SYM_N_LSB+:CTX_N_W];
  assign sym_ritype = sym_payload_q[SYM_RITYPE_BIT];
  assign sym_j = sym_payload_q[SYM_J_LSB+:RUN_J_W];
  assign sym_ones = sym_payload_q[SYM_ONES_LSB+:SYM_ONES_W];
  assign sym_rem = sym_payload_q[SYM_REM_LSB+:SYM_REM_W];

  // k from A, or from A + N / 2 for an interruption of type 1
  wire [TEMP_W-1:0] k_target;
  wire [GOLOMB_K_W-1:0] k_value;

  assign k_target = (is_interrupt && sym_ritype) ?
      ({1'b0, sym_a} + {{(TEMP_W - CTX_N_W + 1) {1'b0}}, sym_n[CTX_N_W-1:1]}) : {1'b0, sym_a};

  fb_ksel u_ksel (
      .a_i(k_target),
      .n_i(sym_n),
      .k_o(k_value)
  );

  // run segments and run end
  reg [TOKEN_W-1:0] direct_bits;
  reg [TOKEN_LEN_W-1:0] direct_len;
  wire [TOKEN_LEN_W-1:0] interrupt_limit;

  assign interrupt_limit = limit_q - {{(TOKEN_LEN_W - RUN_J_W) {1'b0}}, sym_j} - 1'b1;

  always @(*) begin
    direct_bits = {TOKEN_W{1'b0}};
    direct_len  = {TOKEN_LEN_W{1'b0}};
    case (sym_type_q)
      SYM_RUN_ONES: begin
        direct_bits = ~({TOKEN_W{1'b1}} << sym_ones);
        direct_len  = {{(TOKEN_LEN_W - SYM_ONES_W) {1'b0}}, sym_ones};
      end
      SYM_RUN_END: begin
        // a zero, then the remainder in J bits
        direct_bits = {{(TOKEN_W - SYM_REM_W) {1'b0}}, sym_rem};
        direct_len  = {{(TOKEN_LEN_W - RUN_J_W) {1'b0}}, sym_j} + 1'b1;
      end
      default: begin
        direct_bits = {TOKEN_W{1'b0}};
        direct_len  = {TOKEN_LEN_W{1'b0}};
      end
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      map_valid_q <= 1'b0;
    end else if (advance) begin
      sel_valid_q <= sym_valid_q;
      map_valid_q <= sel_valid_q;
    end
  end

  always @(posedge clk_i) begin
    if (advance && sym_valid_q) begin
      sel_type_q <= sym_type_q;
      sel_payload_q <= sym_payload_q;
      sel_golomb_q <= (sym_type_q == SYM_REGULAR) || is_interrupt;
      sel_near_zero_q <= near_zero_q;
      sel_k_q <= k_value;
      sel_limit_q <= is_interrupt ? interrupt_limit : limit_q;
      sel_qbpp_q <= qbpp_q;
      sel_bits_q <= direct_bits;
      sel_len_q <= direct_len;
    end
  end

  // error mapping
  wire sel_interrupt;
  wire [ERR_W-1:0] mapped;

  assign sel_interrupt = (sel_type_q == SYM_INTERRUPT) || (sel_type_q == SYM_END_INTERRUPT);

  fb_errmap #(
      .MAX_BITS(MAX_BITS)
  ) u_errmap (
      .interrupt_i(sel_interrupt),
      .errval_i(sel_payload_q[SYM_ERR_LSB+:ERR_W]),
      .k_i(sel_k_q),
      .near_zero_i(sel_near_zero_q),
      .ctx_b_i(sel_payload_q[SYM_B_LSB+:CTX_B_W]),
      .ctx_n_i(sel_payload_q[SYM_N_LSB+:CTX_N_W]),
      .ctx_nn_i(sel_payload_q[SYM_NN_LSB+:CTX_N_W]),
      .ritype_i(sel_payload_q[SYM_RITYPE_BIT]),
      .merrval_o(mapped)
  );

  always @(posedge clk_i) begin
    if (advance && sel_valid_q) begin
      map_type_q <= sel_type_q;
      map_payload_q <= sel_payload_q;
      map_golomb_q <= sel_golomb_q;
      map_value_q <= mapped;
      map_k_q <= sel_k_q;
      map_limit_q <= sel_limit_q;
      map_qbpp_q <= sel_qbpp_q;
      map_bits_q <= sel_bits_q;
      map_len_q <= sel_len_q;
    end
  end

  // limited-length Golomb code
  wire [ERR_W-1:0] high_part;
  wire [TOKEN_LEN_W-1:0] unary_limit;
  wire escape;
  wire [TOKEN_W-1:0] low_mask;
  wire [TOKEN_W-1:0] qbpp_mask;
  wire [TOKEN_W-1:0] value_wide;
  wire [TOKEN_W-1:0] value_less_one;
  wire [TOKEN_W-1:0] golomb_bits;
  wire [TOKEN_LEN_W-1:0] golomb_len;

  assign high_part = map_value_q >> map_k_q;
  assign unary_limit = map_limit_q - {{(TOKEN_LEN_W - QBPP_W) {1'b0}}, map_qbpp_q} - 1'b1;
  assign escape = (high_part >= {{(ERR_W - TOKEN_LEN_W) {1'b0}}, unary_limit});
  assign low_mask = ~({TOKEN_W{1'b1}} << map_k_q);
  assign qbpp_mask = ~({TOKEN_W{1'b1}} << map_qbpp_q);
  assign value_wide = {{(TOKEN_W - ERR_W) {1'b0}}, map_value_q};
  assign value_less_one = value_wide - 1'b1;
  assign golomb_bits = escape ?
      (({{(TOKEN_W - 1) {1'b0}}, 1'b1} << map_qbpp_q) | (value_less_one & qbpp_mask)) :
      (({{(TOKEN_W - 1) {1'b0}}, 1'b1} << map_k_q) | (value_wide & low_mask));
  // a merged run end is a zero and J zero bits ahead of the code, so only the length grows; the
  // interruption's limit leaves room for it
  wire [TOKEN_LEN_W-1:0] end_len;

  assign end_len = (map_type_q == SYM_END_INTERRUPT) ?
      ({{(TOKEN_LEN_W - RUN_J_W) {1'b0}}, map_payload_q[SYM_J_LSB+:RUN_J_W]} + 1'b1) :
      {TOKEN_LEN_W{1'b0}};
  assign golomb_len = end_len + (escape ? map_limit_q :
      (high_part[TOKEN_LEN_W-1:0] + 1'b1 + {{(TOKEN_LEN_W - GOLOMB_K_W) {1'b0}}, map_k_q}));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
    end else if (advance) begin
      tok_valid_q <= map_valid_q;
    end
  end

  always @(posedge clk_i) begin
    if (advance && map_valid_q) begin
      tok_type_q <= map_type_q;
      tok_line_q <= map_payload_q;
      tok_bits_q <= map_golomb_q ? golomb_bits : map_bits_q;
      tok_len_q  <= map_golomb_q ? golomb_len : map_len_q;
    end
  end

  assign genc_tok_valid_o = tok_valid_q;
  assign genc_tok_type_o = tok_type_q;
  assign genc_tok_bits_o = tok_bits_q;
  assign genc_tok_len_o = tok_len_q;
  assign genc_tok_line_o = tok_line_q;
  assign genc_busy_o = sym_valid_q || sel_valid_q || map_valid_q || tok_valid_q;

endmodule
