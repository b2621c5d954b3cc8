module ram_case #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 64,
    parameter int MASK_EN = 1,
    parameter int CYCLES  = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic wr_en;
  logic [ADDR_BITS-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;
  logic rd_en;
  logic [ADDR_BITS-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  fb_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .MASK_EN(MASK_EN)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_en_i(wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // reference: contents and which bits were ever written
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] known[DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_known;
  logic expect_any;
  int cycle;
  int reads;
  int collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | ($bits(word))'($urandom);
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_BITS-1:0] random_addr();
    // half of the accesses go to four words, so reads meet writes
    if ($urandom_range(1, 0) == 1) return ADDR_BITS'($urandom_range(3, 0));
    return ADDR_BITS'($urandom_range(DEPTH - 1, 0));
  endfunction

  initial begin
    for (int a = 0; a < DEPTH; a++) known[a] = '0;
    expect_any   = 1'b0;
    expect_known = '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
      wr_addr <= '0;
      rd_addr <= '0;
      wr_data <= '0;
      wr_mask <= '0;
      errors_o <= 0;
      done_o <= 1'b0;
      cycle <= 0;
      reads <= 0;
      collisions <= 0;
    end else begin
      // check the read issued in the previous cycle, or the held value
      if (expect_any && ((rd_data ^ expect_data) & expect_known) != '0) begin
        errors_o <= errors_o + 1;
        $error("%m: cycle %0d read %h, expected %h (known %h)", cycle, rd_data, expect_data,
               expect_known);
      end
      if (expect_any && $isunknown(rd_data & expect_known)) begin
        errors_o <= errors_o + 1;
        $error("%m: cycle %0d read data has unknown bits: %h", cycle, rd_data);
      end

      // reference update: the read sees the contents before this cycle's write
      if (rd_en) begin
        expect_data <= model[rd_addr];
        expect_known <= known[rd_addr];
        expect_any <= 1'b1;
        reads <= reads + 1;
        if (wr_en && wr_addr == rd_addr) collisions <= collisions + 1;
      end
      if (wr_en) begin
        model[wr_addr] <= (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known[wr_addr] <= known[wr_addr] | wr_mask;
      end

      // next stimulus
      cycle <= cycle + 1;
      if (cycle < CYCLES) begin
        wr_en   <= ($urandom_range(3, 0) != 0);
        rd_en   <= ($urandom_range(3, 0) != 0);
        wr_addr <= random_addr();
        rd_addr <= random_addr();
        wr_data <= random_word();
        wr_mask <= (MASK_EN != 0 && $urandom_range(1, 0) == 1) ? random_word() : '1;
      end else begin
        wr_en <= 1'b0;
        rd_en <= 1'b0;
      end
      if (cycle == CYCLES + 4) begin
        if (reads < CYCLES / 2 || collisions < CYCLES / 64) begin
          errors_o <= errors_o + 1;
          $error("%m: too little traffic: %0d reads, %0d collisions", reads, collisions);
        end
        done_o <= 1'b1;
      end
    end
  end

endmodule
