module fb_dlane_kmem (
    clk_i,
    rst_ni,
    clear_i,
    init_k_i,
    next_wr_en_i,
    next_wr_bank_i,
    next_wr_row_i,
    next_wr_k_i,
    rd_en_i,
    rd_row_i,
    rd_k_o,
    rd_c_o,
    rd_invert_o,
    wr_en_i,
    wr_bank_i,
    wr_row_i,
    wr_k_i,
    wr_c_i,
    wr_invert_i
);

  `include "fb_defs.vh"

  localparam integer K_SLOTS = 17;
  localparam [GOLOMB_K_W-1:0] K_TOP = 5'd16;
  localparam integer ROW_K_W = CTX_BANKS * K_SLOTS;
  localparam integer ENTRY_W = GOLOMB_K_W + CTX_C_W + 1;
  localparam integer ROW_W = CTX_BANKS * ENTRY_W;
  localparam integer ROW_SLOTS = 1 << CTX_ROW_W;

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;
  input wire [GOLOMB_K_W-1:0] init_k_i;
  input wire next_wr_en_i;
  input wire [CTX_BANK_W-1:0] next_wr_bank_i;
  input wire [CTX_ROW_W-1:0] next_wr_row_i;
  input wire [GOLOMB_K_W-1:0] next_wr_k_i;
  input wire rd_en_i;
  input wire [CTX_ROW_W-1:0] rd_row_i;
  output wire [ROW_K_W-1:0] rd_k_o;
  output wire [CTX_BANKS*CTX_C_W-1:0] rd_c_o;
  output wire [CTX_BANKS-1:0] rd_invert_o;
  input wire wr_en_i;
  input wire [CTX_BANK_W-1:0] wr_bank_i;
  input wire [CTX_ROW_W-1:0] wr_row_i;
  input wire [GOLOMB_K_W-1:0] wr_k_i;
  input wire [CTX_C_W-1:0] wr_c_i;
  input wire wr_invert_i;

  reg [CTX_ROWS-1:0] valid_q[0:CTX_BANKS-1];
  reg [CTX_BANKS-1:0] rd_valid_q;
  reg [GOLOMB_K_W-1:0] init_k_q;
  reg [CTX_ROW_W-1:0] view_row_q;
  reg [CTX_BANKS-1:0] override_valid_q;
  reg [ROW_W-1:0] override_q;
  wire [ROW_W-1:0] array_row;
  wire [ENTRY_W-1:0] wr_entry;
  wire [ENTRY_W-1:0] init_entry;
  reg [ROW_W-1:0] rd_entry;
  reg [K_SLOTS-1:0] wr_slot_q;
  reg [K_SLOTS-1:0] init_slot_q;
  reg [ROW_K_W-1:0] override_slot_q;
  wire write_kept;
  reg [CTX_BANKS-1:0] write_view_q;
  wire [ROW_SLOTS-1:0] valid_slots[0:CTX_BANKS-1];
  wire [CTX_ROW_W-1:0] view_row_next;
  reg [CTX_BANKS-1:0] write_view_next;
  reg [CTX_BANKS-1:0] override_valid_next;
  reg [CTX_BANKS-1:0] rd_valid_next;
  reg [CTX_BANKS-1:0] override_view_q;
  reg [CTX_BANKS-1:0] array_view_q;
  reg [CTX_BANKS-1:0] init_view_q;
  integer bank;

  assign write_kept = wr_en_i && !clear_i;
  assign view_row_next = rd_en_i ? rd_row_i : view_row_q;

  // k as one slot of 17, every k past 16 in the last, registered with each source, so the
  // view only selects
  function automatic [K_SLOTS-1:0] k_slot;
    input [GOLOMB_K_W-1:0] k;
    integer f;
    begin
      for (f = 0; f < K_SLOTS - 1; f = f + 1) begin
        k_slot[f] = k == f[GOLOMB_K_W-1:0];
      end
      k_slot[K_SLOTS-1] = k >= K_TOP;
    end
  endfunction

  // kept beside the context store with the same view of one row
  genvar g;
  generate
    for (g = 0; g < CTX_BANKS; g = g + 1) begin : g_bank
      fb_ram_1r1w #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (CTX_ROWS),
          .MASK_EN(0)
      ) u_ram (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_en_i(write_kept && (wr_bank_i == g)),
          .wr_addr_i(wr_row_i),
          .wr_data_i(wr_entry),
          .wr_mask_i({ENTRY_W{1'b1}}),
          .rd_en_i(rd_en_i),
          .rd_addr_i(rd_row_i),
          .rd_data_o(array_row[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // next state of the view flags
  always @(*) begin
    for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
      write_view_next[bank] = next_wr_en_i && (next_wr_bank_i == bank[CTX_BANK_W-1:0]) &&
          (next_wr_row_i == view_row_next);
      if (clear_i) begin
        override_valid_next[bank] = 1'b0;
        rd_valid_next[bank] = 1'b0;
      end else begin
        if (wr_en_i && (wr_bank_i == bank[CTX_BANK_W-1:0]) && (wr_row_i == view_row_next)) begin
          override_valid_next[bank] = 1'b1;
        end else if (rd_en_i) begin
          override_valid_next[bank] = 1'b0;
        end else begin
          override_valid_next[bank] = override_valid_q[bank];
        end
        if (rd_en_i) begin
          rd_valid_next[bank] = valid_slots[bank][rd_row_i];
        end else begin
          rd_valid_next[bank] = rd_valid_q[bank];
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
        valid_q[bank] <= {CTX_ROWS{1'b0}};
      end
      rd_valid_q <= {CTX_BANKS{1'b0}};
      init_k_q <= {GOLOMB_K_W{1'b0}};
      init_slot_q <= {{(K_SLOTS - 1) {1'b0}}, 1'b1};
      view_row_q <= {CTX_ROW_W{1'b0}};
      override_valid_q <= {CTX_BANKS{1'b0}};
    end else begin
      view_row_q <= view_row_next;
      rd_valid_q <= rd_valid_next;
      override_valid_q <= override_valid_next;
      if (clear_i) begin
        for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
          valid_q[bank] <= {CTX_ROWS{1'b0}};
        end
        init_k_q <= init_k_i;
        init_slot_q <= k_slot(init_k_i);
      end else if (wr_en_i) begin
        valid_q[wr_bank_i][wr_row_i] <= 1'b1;
      end
    end
  end

  // valid bits in as many slots as a row number reaches; rows past the store read as unwritten
  genvar s;
  generate
    for (s = 0; s < CTX_BANKS; s = s + 1) begin : g_slots
      assign valid_slots[s] = {{(ROW_SLOTS - CTX_ROWS) {1'b0}}, valid_q[s]};
    end
  endgenerate

  // the source of each bank's view, one-hot: the write of the next cycle against the row then in
  // view (found a cycle ahead), then later writes, then the array, then the initial entry
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_view_q <= {CTX_BANKS{1'b0}};
      override_view_q <= {CTX_BANKS{1'b0}};
      array_view_q <= {CTX_BANKS{1'b0}};
      init_view_q <= {CTX_BANKS{1'b1}};
    end else begin
      write_view_q <= write_view_next;
      override_view_q <= ~write_view_next & override_valid_next;
      array_view_q <= ~write_view_next & ~override_valid_next & rd_valid_next;
      init_view_q <= ~write_view_next & ~override_valid_next & ~rd_valid_next;
    end
  end

  always @(posedge clk_i) begin
    for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
      if (write_kept && (wr_bank_i == bank[CTX_BANK_W-1:0]) && (wr_row_i == view_row_next)) begin
        override_q[bank*ENTRY_W+:ENTRY_W] <= wr_entry;
        override_slot_q[bank*K_SLOTS+:K_SLOTS] <= wr_slot_q;
      end
    end
  end

  // the k written next cycle, as its slot
  always @(posedge clk_i) begin
    wr_slot_q <= k_slot(next_wr_k_i);
  end

  // k, bias C and the test 2 B <= -N; an unwritten context has B 0 and N 1, so no inversion
  assign wr_entry   = {wr_invert_i, wr_c_i, wr_k_i};
  assign init_entry = {1'b0, {CTX_C_W{1'b0}}, init_k_q};


  genvar v;
  generate
    for (v = 0; v < CTX_BANKS; v = v + 1) begin : g_view
      wire [K_SLOTS-1:0] array_slot;

      assign array_slot = k_slot(array_row[v*ENTRY_W+:GOLOMB_K_W]);
      assign rd_k_o[v*K_SLOTS+:K_SLOTS] = ({K_SLOTS{write_view_q[v]}} & wr_slot_q) |
          ({K_SLOTS{override_view_q[v]}} & override_slot_q[v*K_SLOTS+:K_SLOTS]) |
          ({K_SLOTS{array_view_q[v]}} & array_slot) | ({K_SLOTS{init_view_q[v]}} & init_slot_q);
      assign rd_c_o[v*CTX_C_W+:CTX_C_W] = rd_entry[v*ENTRY_W+GOLOMB_K_W+:CTX_C_W];
      assign rd_invert_o[v] = rd_entry[v*ENTRY_W+GOLOMB_K_W+CTX_C_W];
    end
  endgenerate

  // this cycle's write, then later writes, then the array; the view of a clear cycle is never decoded,
  // because the line start empties the decode stage the cycle before, so the clear is left out here
  always @(*) begin
    for (bank = 0; bank < CTX_BANKS; bank = bank + 1) begin
      rd_entry[bank*ENTRY_W+:ENTRY_W] = ({ENTRY_W{write_view_q[bank]}} & wr_entry) |
          ({ENTRY_W{override_view_q[bank]}} & override_q[bank*ENTRY_W+:ENTRY_W]) |
          ({ENTRY_W{array_view_q[bank]}} & array_row[bank*ENTRY_W+:ENTRY_W]) |
          ({ENTRY_W{init_view_q[bank]}} & init_entry);
    end
  end

endmodule
