module fb_ctxmem #(
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    clear_i,
    clear_bits_i,
    clear_near_i,
    rd_en_i,
    rd_row_i,
    rd_ctx_o,
    wr_en_i,
    wr_bank_i,
    wr_row_i,
    wr_ctx_i,
    ri_a_o,
    ri_n_o,
    ri_nn_o,
    ri_wr_en_i,
    ri_wr_type_i,
    ri_wr_a_i,
    ri_wr_n_i,
    ri_wr_nn_i,
    run_index_o,
    run_index_wr_en_i,
    run_index_i
);

  `include "fb_defs.vh"

  localparam integer CONTEXTS = CTX_BANKS * CTX_ROWS;
  localparam integer ROW_CTX_W = CTX_BANKS * CTX_W;
  localparam integer MOD_W = NEAR_W + 1;
  localparam integer RANGE_W = MAX_BITS + 1;
  localparam integer SCALED_W = MAX_BITS + 2;
  localparam [CTX_A_W-1:0] A_FLOOR = 2;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;
  input wire [BITS_W-1:0] clear_bits_i;
  input wire [NEAR_W-1:0] clear_near_i;
  input wire rd_en_i;
  input wire [CTX_ROW_W-1:0] rd_row_i;
  output reg [ROW_CTX_W-1:0] rd_ctx_o;
  input wire wr_en_i;
  input wire [CTX_BANK_W-1:0] wr_bank_i;
  input wire [CTX_ROW_W-1:0] wr_row_i;
  input wire [CTX_W-1:0] wr_ctx_i;
  output wire [2*CTX_A_W-1:0] ri_a_o;
  output wire [2*CTX_N_W-1:0] ri_n_o;
  output wire [2*CTX_N_W-1:0] ri_nn_o;
  input wire ri_wr_en_i;
  input wire ri_wr_type_i;
  input wire [CTX_A_W-1:0] ri_wr_a_i;
  input wire [CTX_N_W-1:0] ri_wr_n_i;
  input wire [CTX_N_W-1:0] ri_wr_nn_i;
  output wire [RUN_INDEX_W-1:0] run_index_o;
  input wire run_index_wr_en_i;
  input wire [RUN_INDEX_W-1:0] run_index_i;

  reg [CONTEXTS-1:0] valid_q;
  reg [CTX_A_W-1:0] init_a_q;
  reg [CTX_ROW_W-1:0] view_row_q;
  reg [CTX_BANKS-1:0] override_valid_q;
  reg [ROW_CTX_W-1:0] override_q;
  reg [CTX_A_W-1:0] ri_a_q[0:1];
  reg [CTX_N_W-1:0] ri_n_q[0:1];
  reg [CTX_N_W-1:0] ri_nn_q[0:1];
  reg [RUN_INDEX_W-1:0] run_index_q;

  wire [CTX_W-1:0] initial_ctx;
  wire [ROW_CTX_W-1:0] ram_row;
  wire write_kept;
  wire [CTX_A_W-1:0] clear_init_a;
  wire [MAX_BITS-1:0] unused_maxval;
  wire [MOD_W-1:0] unused_mod;
  wire [RANGE_W-1:0] unused_range;
  wire [RANGE_W-1:0] unused_range_half;
  wire [SCALED_W-1:0] unused_range_scaled;
  wire [SCALED_W-1:0] unused_half_scaled;
  wire [GOLOMB_K_W-1:0] unused_qbpp;
  wire [TOKEN_LEN_W-1:0] unused_limit;
  wire [SCALED_W-1:0] unused_inverse;


  // a write in the clear cycle belongs to the old contents and is dropped
  assign write_kept = wr_en_i && !clear_i;

  fb_range #(
      .MAX_BITS(MAX_BITS)
  ) u_range (
      .bits_i(clear_bits_i),
      .near_i(clear_near_i),
      .maxval_o(unused_maxval),
      .mod_o(unused_mod),
      .range_o(unused_range),
      .range_half_o(unused_range_half),
      .range_scaled_o(unused_range_scaled),
      .half_scaled_o(unused_half_scaled),
      .qbpp_o(unused_qbpp),
      .limit_o(unused_limit),
      .init_a_o(clear_init_a),
      .inverse_o(unused_inverse)
  );

  assign initial_ctx[CTX_A_LSB+:CTX_A_W] = init_a_q;
  assign initial_ctx[CTX_B_LSB+:CTX_B_W] = {CTX_B_W{1'b0}};
  assign initial_ctx[CTX_C_LSB+:CTX_C_W] = {CTX_C_W{1'b0}};
  assign initial_ctx[CTX_N_LSB+:CTX_N_W] = {{(CTX_N_W - 1) {1'b0}}, 1'b1};

  // one array per bank, all read at one row
  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < CTX_BANKS; bank_index = bank_index + 1) begin : g_bank
      fb_ram_1r1w #(
          .WIDTH  (CTX_W),
          .DEPTH  (CTX_ROWS),
          .MASK_EN(0)
      ) u_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(write_kept && (wr_bank_i == bank_index)),
          .wr_addr_i(wr_row_i),
          .wr_data_i(wr_ctx_i),
          .wr_mask_i({CTX_W{1'b1}}),
          .rd_en_i(rd_en_i),
          .rd_addr_i(rd_row_i),
          .rd_data_o(ram_row[bank_index*CTX_W+:CTX_W])
      );
    end
  endgenerate

  // context index row * 9 + bank, for the valid bits
  localparam integer INDEX_W = 9;
  localparam [INDEX_W-1:0] BANKS_WIDE = CTX_BANKS[INDEX_W-1:0];
  wire [INDEX_W-1:0] write_index;

  assign write_index = {{(INDEX_W - CTX_ROW_W) {1'b0}}, wr_row_i} * BANKS_WIDE +
      {{(INDEX_W - CTX_BANK_W) {1'b0}}, wr_bank_i};

  // valid bits of the row in view, picked row by row so no index passes the last row
  reg [CTX_BANKS-1:0] view_valid;
  integer valid_row;

  always @(*) begin
    view_valid = {CTX_BANKS{1'b0}};
    for (valid_row = 0; valid_row < CTX_ROWS; valid_row = valid_row + 1) begin
      if (view_row_q == valid_row[CTX_ROW_W-1:0]) begin
        view_valid = valid_q[valid_row*CTX_BANKS+:CTX_BANKS];
      end
    end
  end

  // valid bits and initial A
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= {CONTEXTS{1'b0}};
      init_a_q <= A_FLOOR;
    end else if (clear_i) begin
      valid_q  <= {CONTEXTS{1'b0}};
      init_a_q <= clear_init_a;
    end else if (wr_en_i) begin
      valid_q[write_index] <= 1'b1;
    end
  end

  // writes that land after the row was read are kept beside the array output
  integer bank;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_row_q <= {CTX_ROW_W{1'b0}};
      override_valid_q <= {CTX_BANKS{1'b0}};
    end else if (clear_i) begin
      if (rd_en_i) begin
        view_row_q <= rd_row_i;
      end
      override_valid_q <= {CTX_BANKS{1'b0}};
    end else begin
      if (rd_en_i) begin
        view_row_q <= rd_row_i;
      end
      for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
        if (wr_en_i && (wr_bank_i == bank[CTX_BANK_W-1:0]) &&
            (wr_row_i == (rd_en_i ? rd_row_i : view_row_q))) begin
          override_valid_q[bank] <= 1'b1;
        end else if (rd_en_i) begin
          override_valid_q[bank] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
      if (write_kept && (wr_bank_i == bank[CTX_BANK_W-1:0]) &&
          (wr_row_i == (rd_en_i ? rd_row_i : view_row_q))) begin
        override_q[bank*CTX_W+:CTX_W] <= wr_ctx_i;
      end
    end
  end

  // live view of the row: this cycle's write, then later writes, then the array
  always @(*) begin
    for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
      if (write_kept && (wr_bank_i == bank[CTX_BANK_W-1:0]) && (wr_row_i == view_row_q)) begin
        rd_ctx_o[bank*CTX_W+:CTX_W] = wr_ctx_i;
      end else if (override_valid_q[bank]) begin
        rd_ctx_o[bank*CTX_W+:CTX_W] = override_q[bank*CTX_W+:CTX_W];
      end else if (view_valid[bank]) begin
        rd_ctx_o[bank*CTX_W+:CTX_W] = ram_row[bank*CTX_W+:CTX_W];
      end else begin
        rd_ctx_o[bank*CTX_W+:CTX_W] = initial_ctx;
      end
    end
  end

  // run interruption contexts and run index
  integer ri_type;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (ri_type = 0; ri_type < 2; ri_type = ri_type + 1) begin
        ri_a_q[ri_type]  <= A_FLOOR;
        ri_n_q[ri_type]  <= {{(CTX_N_W - 1) {1'b0}}, 1'b1};
        ri_nn_q[ri_type] <= {CTX_N_W{1'b0}};
      end
      run_index_q <= {RUN_INDEX_W{1'b0}};
    end else if (clear_i) begin
      for (ri_type = 0; ri_type < 2; ri_type = ri_type + 1) begin
        ri_a_q[ri_type]  <= clear_init_a;
        ri_n_q[ri_type]  <= {{(CTX_N_W - 1) {1'b0}}, 1'b1};
        ri_nn_q[ri_type] <= {CTX_N_W{1'b0}};
      end
      run_index_q <= {RUN_INDEX_W{1'b0}};
    end else begin
      if (ri_wr_en_i) begin
        ri_a_q[ri_wr_type_i]  <= ri_wr_a_i;
        ri_n_q[ri_wr_type_i]  <= ri_wr_n_i;
        ri_nn_q[ri_wr_type_i] <= ri_wr_nn_i;
      end
      if (run_index_wr_en_i) begin
        run_index_q <= run_index_i;
      end
    end
  end

  assign ri_a_o = {ri_a_q[1], ri_a_q[0]};
  assign ri_n_o = {ri_n_q[1], ri_n_q[0]};
  assign ri_nn_o = {ri_nn_q[1], ri_nn_q[0]};
  assign run_index_o = run_index_q;

endmodule
