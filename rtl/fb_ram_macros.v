module fb_ram_macros #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 128,
    parameter integer ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer MASK_EN = 1
) (
    input wire clk_i,
    input wire rst_ni,

    input wire wr_en_i,
    input wire [ADDR_BITS-1:0] wr_addr_i,
    input wire [WIDTH-1:0] wr_data_i,
    input wire [WIDTH-1:0] wr_mask_i,

    input wire rd_en_i,
    input wire [ADDR_BITS-1:0] rd_addr_i,
    output wire [WIDTH-1:0] rd_data_o
);

  // macro geometry
  localparam integer ROWS = ((DEPTH <= 64) && (MASK_EN == 0)) ? 64 :
                            (DEPTH <= 256) ? 256 :
                            (DEPTH <= 512) ? 512 : 1024;
  localparam integer ROW_BITS = $clog2(ROWS);
  localparam integer BANKS = (DEPTH + ROWS - 1) / ROWS;
  localparam integer BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer COLUMN_W = 32;
  localparam integer COLUMNS = (WIDTH + COLUMN_W - 1) / COLUMN_W;
  localparam integer LAST_W = WIDTH - COLUMN_W * (COLUMNS - 1);

  wire [ROW_BITS-1:0] wr_row;
  wire [BANK_BITS-1:0] wr_bank;
  wire [ROW_BITS-1:0] rd_row;
  wire [BANK_BITS-1:0] rd_bank;
  wire [BANKS-1:0] bank_write;
  wire [BANKS-1:0] bank_read;
  wire [BANKS-1:0] bank_collide;
  wire [BANKS*WIDTH-1:0] write_port_data;
  wire [BANKS*WIDTH-1:0] read_port_data;
  wire any_collide;

  reg pend_valid_q;
  reg [ROW_BITS-1:0] pend_row_q;
  reg [BANK_BITS-1:0] pend_bank_q;
  reg [WIDTH-1:0] pend_data_q;
  reg [WIDTH-1:0] pend_mask_q;
  reg [BANK_BITS-1:0] rd_bank_q;
  reg rd_from_write_port_q;

  // address split, ADDR_BITS = ROW_BITS + BANK_BITS when there are banks
  generate
    if (BANKS > 1) begin : g_split
      assign wr_row  = wr_addr_i[ROW_BITS-1:0];
      assign rd_row  = rd_addr_i[ROW_BITS-1:0];
      assign wr_bank = wr_addr_i[ADDR_BITS-1:ROW_BITS];
      assign rd_bank = rd_addr_i[ADDR_BITS-1:ROW_BITS];
    end else if (ADDR_BITS < ROW_BITS) begin : g_extend
      assign wr_row  = {{(ROW_BITS - ADDR_BITS) {1'b0}}, wr_addr_i};
      assign rd_row  = {{(ROW_BITS - ADDR_BITS) {1'b0}}, rd_addr_i};
      assign wr_bank = 1'b0;
      assign rd_bank = 1'b0;
    end else begin : g_whole
      assign wr_row  = wr_addr_i;
      assign rd_row  = rd_addr_i;
      assign wr_bank = 1'b0;
      assign rd_bank = 1'b0;
    end
  endgenerate

  // writes are posted for one cycle, so a read in the cycle of a write of its
  // address returns the old data
  // the macro ports have no conflict handling, so a read that meets the posted
  // write is done on the write port as a write-through
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= wr_en_i;
    end
  end

  always @(posedge clk_i) begin
    if (wr_en_i) begin
      pend_row_q  <= wr_row;
      pend_bank_q <= wr_bank;
      pend_data_q <= wr_data_i;
      pend_mask_q <= wr_mask_i;
    end
  end

  // read source select
  assign any_collide = |bank_collide;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= {BANK_BITS{1'b0}};
      rd_from_write_port_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_bank_q <= rd_bank;
      rd_from_write_port_q <= any_collide;
    end
  end

  reg [WIDTH-1:0] write_port_selected;
  reg [WIDTH-1:0] read_port_selected;
  integer select_bank;

  always @(*) begin
    write_port_selected = write_port_data[WIDTH-1:0];
    read_port_selected  = read_port_data[WIDTH-1:0];
    for (select_bank = 1; select_bank < BANKS; select_bank = select_bank + 1) begin
      if (rd_bank_q == select_bank[BANK_BITS-1:0]) begin
        write_port_selected = write_port_data[select_bank*WIDTH+:WIDTH];
        read_port_selected  = read_port_data[select_bank*WIDTH+:WIDTH];
      end
    end
  end

  assign rd_data_o = rd_from_write_port_q ? write_port_selected : read_port_selected;

  genvar bank;
  genvar column;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign bank_write[bank] = pend_valid_q && (pend_bank_q == bank);
      assign bank_read[bank] = rd_en_i && (rd_bank == bank);
      assign bank_collide[bank] = bank_write[bank] && bank_read[bank] && (pend_row_q == rd_row);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam integer LSB = column * COLUMN_W;
        localparam integer BITS = (column == COLUMNS - 1) ? LAST_W : COLUMN_W;

        fb_ram_tile #(
            .ROWS (ROWS),
            .WIDTH(BITS)
        ) u_tile (
            .clk_i(clk_i),
            .wr_en_i(bank_write[bank]),
            .wr_read_i(bank_collide[bank]),
            .wr_addr_i(pend_row_q),
            .wr_data_i(pend_data_q[LSB+:BITS]),
            .wr_mask_i(pend_mask_q[LSB+:BITS]),
            .wr_data_o(write_port_data[bank*WIDTH+LSB+:BITS]),
            .rd_en_i(bank_read[bank] && !bank_collide[bank]),
            .rd_addr_i(rd_row),
            .rd_data_o(read_port_data[bank*WIDTH+LSB+:BITS])
        );
      end
    end
  endgenerate

endmodule
