`timescale 1ns / 100ps

module tb_fb_ctxmem;

  import fb_tb_pkg::*;

  localparam int MAX_BITS = 16;
  localparam int BANKS = 9;
  localparam int ROWS = 41;
  localparam int CTX_W = 44;
  localparam int CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic clear;
  logic [4:0] clear_bits;
  logic [3:0] clear_near;
  logic rd_en;
  logic [5:0] rd_row;
  logic [BANKS*CTX_W-1:0] rd_ctx;
  logic wr_en;
  logic [3:0] wr_bank;
  logic [5:0] wr_row;
  logic [CTX_W-1:0] wr_ctx;
  logic [41:0] ri_a;
  logic [13:0] ri_n;
  logic [13:0] ri_nn;
  logic ri_wr_en;
  logic ri_wr_type;
  logic [20:0] ri_wr_a;
  logic [6:0] ri_wr_n;
  logic [6:0] ri_wr_nn;
  logic [4:0] run_index;
  logic run_index_wr_en;
  logic [4:0] run_index_wr;

  fb_ctxmem #(
      .MAX_BITS(MAX_BITS)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .clear_i(clear),
      .clear_bits_i(clear_bits),
      .clear_near_i(clear_near),
      .rd_en_i(rd_en),
      .rd_row_i(rd_row),
      .rd_ctx_o(rd_ctx),
      .wr_en_i(wr_en),
      .wr_bank_i(wr_bank),
      .wr_row_i(wr_row),
      .wr_ctx_i(wr_ctx),
      .ri_a_o(ri_a),
      .ri_n_o(ri_n),
      .ri_nn_o(ri_nn),
      .ri_wr_en_i(ri_wr_en),
      .ri_wr_type_i(ri_wr_type),
      .ri_wr_a_i(ri_wr_a),
      .ri_wr_n_i(ri_wr_n),
      .ri_wr_nn_i(ri_wr_nn),
      .run_index_o(run_index),
      .run_index_wr_en_i(run_index_wr_en),
      .run_index_i(run_index_wr)
  );


  // sequential model of the store
  logic [CTX_W-1:0] model_ctx[BANKS][ROWS];
  bit model_valid[BANKS][ROWS];
  int model_init_a;
  int model_ri_a[2], model_ri_n[2], model_ri_nn[2];
  int model_run_index;
  int view_row;
  bit view_known;

  function automatic int init_a_for(input int bits, input int near);
    int maxval = (1 << bits) - 1;
    int range = (maxval + 2 * near) / (2 * near + 1) + 1;
    return ((range + 32) >> 6) > 2 ? ((range + 32) >> 6) : 2;
  endfunction

  function automatic logic [CTX_W-1:0] initial_ctx();
    return {7'd1, 8'd0, 8'd0, 21'(model_init_a)};
  endfunction

  function automatic logic [CTX_W-1:0] model_read(input int bank, input int row);
    return model_valid[bank][row] ? model_ctx[bank][row] : initial_ctx();
  endfunction

  task automatic model_clear(input int bits, input int near);
    foreach (model_valid[b, r]) model_valid[b][r] = 1'b0;
    model_init_a = init_a_for(bits, near);
    for (int t = 0; t < 2; t++) begin
      model_ri_a[t]  = model_init_a;
      model_ri_n[t]  = 1;
      model_ri_nn[t] = 0;
    end
    model_run_index = 0;
  endtask

  int checks;
  int hot_row;

  // the view shows the row as stored now, with this cycle's write
  task automatic compare_view();
    logic [CTX_W-1:0] want;
    for (int b = 0; b < BANKS; b++) begin
      if (wr_en && !clear && wr_bank == b && wr_row == view_row) want = wr_ctx;
      else want = model_read(b, view_row);
      if (rd_ctx[b*CTX_W+:CTX_W] !== want) begin
        fail("view", $sformatf(
             "row %0d bank %0d got %h expected %h", view_row, b, rd_ctx[b*CTX_W+:CTX_W], want));
      end
      checks++;
    end
    for (int t = 0; t < 2; t++) begin
      if (ri_a[t*21+:21] !== 21'(model_ri_a[t]) || ri_n[t*7+:7] !== 7'(model_ri_n[t]) ||
          ri_nn[t*7+:7] !== 7'(model_ri_nn[t])) begin
        fail("run interruption context", $sformatf("type %0d differs", t));
      end
    end
    if (run_index !== 5'(model_run_index)) fail("run index", "differs");
  endtask

  task automatic drive_random(input int clear_percent, input int hot_percent);
    clear = chance(clear_percent);
    clear_bits = rand_range(8, MAX_BITS);
    clear_near = rand_range(0, 15);
    rd_en = chance(60);
    rd_row = chance(hot_percent) ? hot_row : rand_range(0, ROWS - 1);
    wr_en = chance(70);
    wr_bank = rand_range(0, BANKS - 1);
    wr_row = chance(hot_percent) ? hot_row : rand_range(0, ROWS - 1);
    wr_ctx = {$urandom, $urandom};
    ri_wr_en = chance(20);
    ri_wr_type = $urandom;
    ri_wr_a = $urandom;
    ri_wr_n = $urandom;
    ri_wr_nn = $urandom;
    run_index_wr_en = chance(20);
    run_index_wr = $urandom;
  endtask

  task automatic model_step();
    if (rd_en) begin
      view_row   = rd_row;
      view_known = 1'b1;
    end
    if (clear) begin
      model_clear(clear_bits, clear_near);
    end else begin
      if (wr_en) begin
        model_ctx[wr_bank][wr_row]   = wr_ctx;
        model_valid[wr_bank][wr_row] = 1'b1;
      end
      if (ri_wr_en) begin
        model_ri_a[ri_wr_type]  = ri_wr_a;
        model_ri_n[ri_wr_type]  = ri_wr_n;
        model_ri_nn[ri_wr_type] = ri_wr_nn;
      end
      if (run_index_wr_en) model_run_index = run_index_wr;
    end
  endtask

  task automatic idle_inputs();
    clear = 0;
    clear_bits = 8;
    clear_near = 0;
    rd_en = 0;
    rd_row = 0;
    wr_en = 0;
    wr_bank = 0;
    wr_row = 0;
    wr_ctx = 0;
    ri_wr_en = 0;
    ri_wr_type = 0;
    ri_wr_a = 0;
    ri_wr_n = 0;
    ri_wr_nn = 0;
    run_index_wr_en = 0;
    run_index_wr = 0;
  endtask

  initial begin
    test_name = "fb_ctxmem";
    checks = 0;
    idle_inputs();
    model_clear(8, 0);
    model_init_a = 2;
    for (int t = 0; t < 2; t++) model_ri_a[t] = 2;
    view_known = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // first cycle after reset: a read and a write of one context
    @(negedge clk);
    rd_en   = 1;
    rd_row  = 7;
    wr_en   = 1;
    wr_bank = 3;
    wr_row  = 7;
    wr_ctx  = 44'h123456789ab;
    @(posedge clk);
    model_step();
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 5000 == 0) hot_row = rand_range(0, ROWS - 1);
      drive_random((cycle % 7000 < 200) ? 10 : 1, (cycle % 3000 < 1500) ? 80 : 10);
      #1;
      if (view_known) compare_view();
      @(posedge clk);
      model_step();
    end

    // reset in mid-traffic, then a read in the first cycle after it
    @(negedge clk);
    drive_random(0, 50);
    #2 rst_n = 1'b0;
    idle_inputs();
    model_clear(8, 0);
    model_init_a = 2;
    for (int t = 0; t < 2; t++) model_ri_a[t] = 2;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    rd_en  = 1;
    rd_row = 5;
    @(posedge clk);
    model_step();
    @(negedge clk);
    idle_inputs();
    #1 compare_view();
    @(posedge clk);
    report_result($sformatf("(%0d checks)", checks));
    $finish;
  end

endmodule
