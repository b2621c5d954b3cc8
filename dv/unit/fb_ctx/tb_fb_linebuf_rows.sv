`timescale 1ns / 100ps

// rows of each component in the line buffer of both lanes: the row above, and under the
// transform component 0's current and previous rows, delivered beside each word; the decoder's
// write-back reads each row once
module tb_fb_linebuf_rows;

  import fb_tb_pkg::*;

  localparam int LANES = 1;
  localparam int MAX_BITS = 16;
`ifdef TB_DECODER
  localparam int DECODER = 1;
`else
  localparam int DECODER = 0;
`endif
  localparam int LINES = 7;
  localparam int WORDS = 60;
  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_bus.vh"
  `include "fb_dec.vh"
  localparam int DLINE_W = `FB_DLINE_W;
  localparam int LB_SLOT_W = DEC_SLOT_W + ((DECODER != 0) ? COMP_W : 0);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  initial begin
    repeat (400000) @(posedge clk);
    fail("watchdog", "no result within the cycle limit");
    report_result("");
    $finish;
  end

  logic line_valid;
  logic line_start;
  logic [COMP_W-1:0] line_comp;
  logic line_xform;
  logic word_valid;
  logic word_ready;
  logic [WORD_W-1:0] word_src;
  logic [WORD_W-1:0] word_above;
  logic [WORD_W-1:0] word_cur0;
  logic [WORD_W-1:0] word_above0;
  logic word_last;
  logic wr_en;
  logic [WORD_ADDR_W-1:0] wr_word;
  logic [WORD_W-1:0] wr_data;
  logic line_done;
  logic [DLINE_W-1:0] done_desc;
  logic src_free;
  logic alloc;
  logic [COMP_W-1:0] alloc_comp;
  logic src_slot;
  logic land_en;
  logic land_slot;
  logic [SLOT_ROW_W-1:0] land_row;
  logic wb_valid;
  logic [DLINE_W-1:0] wb_desc;
  logic wb_take;
  logic rd_req;
  logic [WB_WORD_ADDR_W-1:0] rd_word;
  logic rd_gnt;
  logic rd_valid;
  logic [2*WORD_W-1:0] rd_data;
  logic wb_done;

  fb_linebuf #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .DECODER(DECODER),
      .COLOR(1)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .lb_line_valid_o(line_valid),
      .lb_line_frame_o(),
      .lb_line_num_o(),
      .lb_line_last_o(),
      .lb_line_comp_o(),
      .lb_line_start_i(line_start),
      .lb_line_words_i(7'(WORDS)),
      .lb_line_comp_i(line_comp),
      .lb_line_xform_i(line_xform),
      .lb_word_valid_o(word_valid),
      .lb_word_ready_i(word_ready),
      .lb_word_src_o(word_src),
      .lb_word_above_o(word_above),
      .lb_word_cur0_o(word_cur0),
      .lb_word_above0_o(word_above0),
      .lb_word_last_o(word_last),
      .lb_wr_en_i(wr_en),
      .lb_wr_word_i(wr_word),
      .lb_wr_mask_i(8'hff),
      .lb_wr_data_i(wr_data),
      .lb_line_done_i(line_done),
      .lb_line_abort_i(1'b0),
      .lb_done_desc_i(done_desc),
      .lb_done_height_i('0),
      .lb_above_slot_o(),
      .pin_mask_i('0),
      .cw_valid_i(1'b0),
      .cw_desc_i('0),
      .cw_height_i('0),
      .cw_slot_i('0),
      .cw_zero_i(1'b0),
      .cw_take_o(),
      .lb_src_free_o(src_free),
      .lb_src_slot_o(src_slot),
      .lb_src_busy_o(),
      .rdma_alloc_i(alloc),
      .rdma_alloc_frame_i('0),
      .rdma_alloc_line_i('0),
      .rdma_alloc_last_i(1'b0),
      .rdma_alloc_comp_i(alloc_comp),
      .rdma_alloc_offset_i('0),
      .rdma_alloc_container_i(CONTAINER_16),
      .rdma_alloc_bits_i(5'd16),
      .rdma_wr_en_i(land_en),
      .rdma_wr_slot_i(land_slot),
      .rdma_wr_row_i(land_row),
      .rdma_wr_data_i('0),
      .lb_wb_valid_o(wb_valid),
      .lb_wb_desc_o(wb_desc),
      .lb_wb_height_o(),
      .wdma_wb_take_i(wb_take),
      .wdma_rd_req_i(rd_req),
      .wdma_rd_word_i(rd_word),
      .lb_rd_gnt_o(rd_gnt),
      .lb_rd_valid_o(rd_valid),
      .lb_rd_data_o(rd_data),
      .wdma_wb_done_i(wb_done)
  );

  // every word of a component-line is distinct
  function automatic logic [WORD_W-1:0] row_word(input int line, input int comp, input int word);
    logic [WORD_W-1:0] value;
    for (int p = 0; p < 8; p++) begin
      value[p*MAX_BITS+:MAX_BITS] = 16'((line << 11) ^ (comp << 9) ^ (word << 3) ^ p ^ 16'h5a00);
    end
    return value;
  endfunction

  int checks = 0;
  int lines_written = 0;

  // one component-line: start, take every word and check its rows, write the line, done
  task automatic code_line(input int line, input int comp, input bit xform, input bit first);
    int taken;
    int written;
    line_comp  <= 2'(comp);
    line_xform <= xform;
    @(posedge clk);
    while (!line_valid) @(posedge clk);
    line_start <= 1'b1;
    @(posedge clk);
    line_start <= 1'b0;
    taken = 0;
    written = 0;
    word_ready <= 1'b1;
    while (taken < WORDS || written < WORDS) begin
      @(posedge clk);
      wr_en <= 1'b0;
      if (word_valid && word_ready) begin
        if (!first) begin
          if (word_above !== row_word(line - 1, comp, taken)) begin
            fail("above", $sformatf("line %0d comp %0d word %0d", line, comp, taken));
          end
          checks++;
        end
        if (xform && comp != 0) begin
          if (word_cur0 !== row_word(line, 0, taken)) begin
            fail("cur0", $sformatf("line %0d comp %0d word %0d", line, comp, taken));
          end
          if (!first && word_above0 !== row_word(line - 1, 0, taken)) begin
            fail("above0", $sformatf("line %0d comp %0d word %0d", line, comp, taken));
          end
          checks += 2;
        end else if (word_cur0 !== '0 || word_above0 !== '0) begin
          fail("base rows", $sformatf("line %0d comp %0d not zero", line, comp));
        end
        if ((taken == WORDS - 1) != word_last) fail("last", $sformatf("word %0d", taken));
        taken++;
      end
      // the row is written behind the reads, as the loop does
      if (written < taken && chance(70)) begin
        wr_en   <= 1'b1;
        wr_word <= WORD_ADDR_W'(written);
        wr_data <= row_word(line, comp, written);
        written++;
      end
      if (taken == WORDS) word_ready <= 1'b0;
    end
    @(posedge clk);
    wr_en <= 1'b0;
    done_desc <= DLINE_W'((comp << 20) | line);
    line_done <= 1'b1;
    @(posedge clk);
    line_done <= 1'b0;
    lines_written++;
  endtask

  // encoder source slots: allocated when free, then every beat of the slot lands
  initial begin
    alloc = 1'b0;
    alloc_comp = '0;
    land_en = 1'b0;
    land_slot = 1'b0;
    land_row = '0;
    if (DECODER == 0) begin
      wait (rst_n);
      forever begin
        @(posedge clk);
        if (src_free && chance(50)) begin
          alloc <= 1'b1;
          land_slot <= src_slot;
          @(posedge clk);
          alloc <= 1'b0;
          for (int row = 0; row < 32; row++) begin
            land_en  <= 1'b1;
            land_row <= SLOT_ROW_W'(row);
            @(posedge clk);
          end
          land_en <= 1'b0;
        end
      end
    end
  end

  // decoder write-back: every decoded row is read once and matches what was written
  int rows_read = 0;
  int wb_pace = 30;
  initial begin
    wb_take = 1'b0;
    rd_req = 1'b0;
    rd_word = '0;
    wb_done = 1'b0;
    if (DECODER != 0) begin
      wait (rst_n);
      forever begin
        logic [DLINE_W-1:0] desc;
        int line;
        int comp;
        int reads;
        @(posedge clk);
        // the write-back keeps pace, lags by a row or two, or stalls for a while
        if (chance(1)) wb_pace = (rand_range(0, 2) == 0) ? 90 : ((rand_range(0, 1) == 0) ? 6 : 1);
        if (wb_valid && chance(wb_pace)) begin
          desc = wb_desc;
          wb_take <= 1'b1;
          @(posedge clk);
          wb_take <= 1'b0;
          line = int'(desc) & 16'hffff;
          comp = int'(desc >> 20) & 3;
          reads = 0;
          while (reads < WORDS / 2) begin
            rd_req  <= 1'b1;
            rd_word <= WB_WORD_ADDR_W'(reads);
            @(posedge clk);
            while (!rd_gnt) @(posedge clk);
            rd_req <= 1'b0;
            @(posedge clk);
            @(posedge clk);
            if (!rd_valid) fail("write-back", "no data two cycles after the grant");
            if (rd_data !== {row_word(line, comp, 2 * reads + 1), row_word(line, comp, 2 * reads)}) begin
              fail("write-back", $sformatf("line %0d comp %0d words %0d", line, comp, 2 * reads));
            end
            checks++;
            reads++;
          end
          wb_done <= 1'b1;
          @(posedge clk);
          wb_done <= 1'b0;
          rows_read++;
        end
      end
    end
  end

  initial begin
    test_name = (DECODER != 0) ? "fb_linebuf_rows_decoder" : "fb_linebuf_rows_encoder";
    line_start = 1'b0;
    line_comp = '0;
    line_xform = 1'b0;
    word_ready = 1'b0;
    wr_en = 1'b0;
    wr_word = '0;
    wr_data = '0;
    line_done = 1'b0;
    done_desc = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // grayscale lines, then lines of three components without and with the transform
    for (int line = 0; line < LINES; line++) code_line(line, 0, 1'b0, line == 0);
    for (int line = 10; line < 10 + LINES; line++) begin
      for (int comp = 0; comp < 3; comp++) code_line(line, comp, 1'b0, line == 10);
    end
    for (int line = 20; line < 20 + 4 * LINES; line++) begin
      for (int comp = 0; comp < 3; comp++) code_line(line, comp, 1'b1, line == 20);
    end
    if (DECODER != 0) begin
      while (rows_read < lines_written) @(posedge clk);
    end
    repeat (10) @(posedge clk);
    report_result($sformatf("(%0d checks)", checks));
    $finish;
  end

endmodule
