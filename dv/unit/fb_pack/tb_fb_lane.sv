module tb_fb_lane;

  import fb_tb_pkg::*;

  parameter int LANES = 4;
  parameter int MAX_BITS = 16;
  parameter int ADDR_W = 32;
  parameter int BITS = 12;
  parameter int HEIGHT = 12;
  parameter int RESTART = 5;
  parameter int CEILING = 3;
  parameter int LOCK = 1;
  parameter int PATTERN = 0;
  parameter int SEED = 1;

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_sym.vh"
  `include "fb_pkt.vh"

  import "DPI-C" function int lane_model_encode(
    input int lanes,
    input int bits,
    input int width,
    input int height,
    input int restart_lines,
    input int near_ceiling,
    input int lock_mask,
    input int frame_number,
    input int pattern,
    input int seed
  );
  import "DPI-C" function int lane_model_packet_beats(input int packet);
  import "DPI-C" function int lane_model_beat_word(
    input int packet,
    input int beat,
    input int word
  );
  import "DPI-C" function int lane_model_symbol_count(input int packet);
  import "DPI-C" function void lane_model_symbol(
    input  int packet,
    input  int index,
    output int kind,
    output int errval,
    output int a,
    output int b_or_nn,
    output int n,
    output int ritype,
    output int count
  );
  import "DPI-C" function int lane_model_recon(
    input int packet,
    input int x
  );

  localparam int WIDTH = 480 * LANES;
  localparam int SW = WIDTH / LANES;
  localparam int FRAME = 7;

  typedef logic [BEAT_W-1:0] beat_t;

  logic clk = 1'b0;
  // starts high so that the reset at time 0 is an edge
  logic rst_n = 1'b1;
  bit reset_released = 1'b0;
  logic [2*ENC_CFG_W-1:0] enc_cfg = '0;

  always #5 clk = ~clk;

  logic [LANES-1:0] sym_valid = '0;
  logic [LANES-1:0] sym_ready;
  logic [SYM_W-1:0] sym[LANES];
  logic [LANES-1:0] tok_valid;
  logic [LANES-1:0] tok_ready;
  logic [SYM_TYPE_W-1:0] tok_type[LANES];
  logic [TOKEN_W-1:0] tok_bits[LANES];
  logic [TOKEN_LEN_W-1:0] tok_len[LANES];
  logic [SYM_PAYLOAD_W-1:0] tok_line[LANES];
  logic [LANES-1:0] genc_busy;
  logic [LANES-1:0] px_valid = '0;
  logic [LANES-1:0] px_ready;
  logic [3:0] px_count[LANES];
  logic [WORD_W-1:0] px_data[LANES];
  logic [LANES-1:0] half_free;
  logic [LANES-1:0] half_claim = '0;
  logic [LANES-1:0] line_done;
  logic [LANES-1:0] line_raw;
  logic [PKT_LEN_W-1:0] line_bits[LANES];
  logic [LANES-1:0] line_parity;
  logic [LANES*8-1:0] store_beats;
  logic [LANES-1:0] evt_raw;
  logic [LANES-1:0] pack_busy;
  logic [LANES-1:0] lane_tvalid;
  logic [LANES-1:0] lane_tready;
  logic [LANES*BEAT_W-1:0] lane_tdata;
  logic [LANES-1:0] lane_tlast;
  logic [LANES-1:0] lane_frame_end;
  logic [BEAT_W-1:0] tx_tdata;
  logic tx_tlast;
  logic tx_tvalid;
  logic tx_tready = 1'b0;
  logic evt_line;
  logic evt_frame;
  logic txm_busy;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fb_genc #(
        .LANES(LANES),
        .MAX_BITS(MAX_BITS),
        .ADDR_W(ADDR_W)
    ) u_genc (
        .clk_i(clk),
        .rst_ni(rst_n),
        .enc_cfg_i(enc_cfg),
        .ctx_sym_valid_i(sym_valid[lane]),
        .genc_sym_ready_o(sym_ready[lane]),
        .ctx_sym_i(sym[lane]),
        .genc_tok_valid_o(tok_valid[lane]),
        .pack_tok_ready_i(tok_ready[lane]),
        .genc_tok_type_o(tok_type[lane]),
        .genc_tok_bits_o(tok_bits[lane]),
        .genc_tok_len_o(tok_len[lane]),
        .genc_tok_line_o(tok_line[lane]),
        .genc_busy_o(genc_busy[lane])
    );

    fb_pack #(
        .LANES(LANES),
        .MAX_BITS(MAX_BITS),
        .ADDR_W(ADDR_W),
        .LANE(lane)
    ) u_pack (
        .clk_i(clk),
        .rst_ni(rst_n),
        .enc_cfg_i(enc_cfg),
        .genc_tok_valid_i(tok_valid[lane]),
        .pack_tok_ready_o(tok_ready[lane]),
        .genc_tok_type_i(tok_type[lane]),
        .genc_tok_bits_i(tok_bits[lane]),
        .genc_tok_len_i(tok_len[lane]),
        .genc_tok_line_i(tok_line[lane]),
        .ctx_px_valid_i(px_valid[lane]),
        .pack_px_ready_o(px_ready[lane]),
        .ctx_px_count_i(px_count[lane]),
        .ctx_px_data_i(px_data[lane]),
        .pack_half_free_o(half_free[lane]),
        .ctx_half_claim_i(half_claim[lane]),
        .pack_line_done_o(line_done[lane]),
        .pack_line_raw_o(line_raw[lane]),
        .pack_line_bits_o(line_bits[lane]),
        .pack_line_parity_o(line_parity[lane]),
        .pack_store_beats_o(store_beats[lane*8+:8]),
        .pack_tx_tvalid_o(lane_tvalid[lane]),
        .txm_tx_tready_i(lane_tready[lane]),
        .pack_tx_tdata_o(lane_tdata[lane*BEAT_W+:BEAT_W]),
        .pack_tx_tlast_o(lane_tlast[lane]),
        .pack_tx_frame_end_o(lane_frame_end[lane]),
        .evt_raw_o(evt_raw[lane]),
        .pack_busy_o(pack_busy[lane])
    );
  end

  fb_txmux #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS)
  ) u_txmux (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pack_tx_tvalid_i(lane_tvalid),
      .txm_tx_tready_o(lane_tready),
      .pack_tx_tdata_i(lane_tdata),
      .pack_tx_tlast_i(lane_tlast),
      .pack_tx_frame_end_i(lane_frame_end),
      .tx_tdata_o(tx_tdata),
      .tx_tlast_o(tx_tlast),
      .tx_tvalid_o(tx_tvalid),
      .tx_tready_i(tx_tready),
      .evt_enc_line_o(evt_line),
      .evt_enc_frame_o(evt_frame),
      .txm_busy_o(txm_busy)
  );

  function automatic beat_t model_beat(input int packet, input int beat);
    beat_t value;
    for (int word = 0; word < 4; word++)
    value[word*32+:32] = lane_model_beat_word(packet, beat, word);
    return value;
  endfunction

  // symbol and pixel plans, streamed with random gaps
  logic [SYM_W-1:0] symbol_plan[LANES][$];
  int pixel_plan[LANES][$];
  int gap_percent = 15;
  int stall_percent = 25;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_stream
    always @(posedge clk) begin
      if (rst_n === 1'b1) begin
        if (sym_valid[lane] && sym_ready[lane]) sym_valid[lane] <= 1'b0;
        if ((!sym_valid[lane] || sym_ready[lane]) && symbol_plan[lane].size() != 0 && !chance(
                gap_percent
            )) begin
          sym[lane] <= symbol_plan[lane].pop_front();
          sym_valid[lane] <= 1'b1;
        end
        if (px_valid[lane] && px_ready[lane]) px_valid[lane] <= 1'b0;
        if ((!px_valid[lane] || px_ready[lane]) && pixel_plan[lane].size() != 0 && !chance(
                gap_percent
            )) begin
          automatic int count = rand_range(1, 8);
          automatic logic [WORD_W-1:0] word = '0;
          if (count > pixel_plan[lane].size()) count = pixel_plan[lane].size();
          for (int i = 0; i < count; i++)
          word[i*MAX_BITS+:MAX_BITS] = MAX_BITS'(pixel_plan[lane].pop_front());
          px_count[lane] <= 4'(count);
          px_data[lane]  <= word;
          px_valid[lane] <= 1'b1;
        end
      end
    end
  end

  function automatic logic [SYM_W-1:0] make_symbol(input logic [SYM_TYPE_W-1:0] kind,
                                                   input logic [SYM_PAYLOAD_W-1:0] payload);
    logic [SYM_W-1:0] value = '0;
    value[SYM_TYPE_LSB+:SYM_TYPE_W] = kind;
    value[SYM_PAYLOAD_W-1:0] = payload;
    return value;
  endfunction

  int packet_count;
  int lanes_finished = 0;
  int symbols_sent = 0;

  // each lane codes its stripe-lines in order, in the manner of the loop unit
  for (genvar lane = 0; lane < LANES; lane++) begin : g_drive
    initial begin
      wait (reset_released);
      for (int packet = lane; packet < packet_count; packet += LANES) begin
        automatic beat_t header0 = model_beat(packet, 0);
        automatic beat_t header1 = model_beat(packet, 1);
        automatic logic [SYM_PAYLOAD_W-1:0] descriptor = '0;
        while (!half_free[lane]) @(posedge clk);
        half_claim[lane] <= 1'b1;
        @(posedge clk);
        half_claim[lane] <= 1'b0;
        descriptor[SYM_FRAME_LSB+:FRAME_W] = header0[H0_FRAME_LSB+:FRAME_W];
        descriptor[SYM_LINE_LSB+:LINE_W] = header0[H0_LINE_LSB+:LINE_W];
        descriptor[SYM_NEAR_LSB+:NEAR_W] = header0[H0_NEAR_LSB+:NEAR_W];
        descriptor[SYM_BAND_BIT] = header0[H0_BAND_BIT];
        descriptor[SYM_CTXRST_BIT] = header0[H0_CTXRST_BIT];
        descriptor[SYM_P0_LSB+:16] = header1[H1_P0_LSB+:16];
        descriptor[SYM_LAST_BIT] = (header0[H0_LINE_LSB+:LINE_W] == HEIGHT - 1);
        symbol_plan[lane].push_back(make_symbol(SYM_LINE, descriptor));
        for (int index = 0; index < lane_model_symbol_count(packet); index++) begin
          int kind, errval, a, b_or_nn, n, ritype, count;
          automatic logic [SYM_PAYLOAD_W-1:0] payload = '0;
          lane_model_symbol(packet, index, kind, errval, a, b_or_nn, n, ritype, count);
          payload[SYM_ERR_LSB+:ERR_W] = ERR_W'(errval);
          payload[SYM_A_LSB+:CTX_A_W] = CTX_A_W'(a);
          payload[SYM_N_LSB+:CTX_N_W] = CTX_N_W'(n);
          if (kind == 4) begin
            payload[SYM_NN_LSB+:CTX_N_W] = CTX_N_W'(b_or_nn);
            payload[SYM_RITYPE_BIT] = ritype[0];
            payload[SYM_J_LSB+:RUN_J_W] = RUN_J_W'(count);
          end else if (kind == 1) begin
            payload[SYM_B_LSB+:CTX_B_W] = CTX_B_W'(b_or_nn);
          end else if (kind == 2) begin
            payload = '0;
            payload[SYM_ONES_LSB+:SYM_ONES_W] = SYM_ONES_W'(count);
          end else begin
            payload = '0;
            payload[SYM_REM_LSB+:SYM_REM_W] = SYM_REM_W'(errval);
            payload[SYM_J_LSB+:RUN_J_W] = RUN_J_W'(count);
          end
          symbol_plan[lane].push_back(make_symbol(kind[SYM_TYPE_W-1:0], payload));
          symbols_sent++;
        end
        symbol_plan[lane].push_back(make_symbol(SYM_EOL, '0));
        for (int x = 0; x < SW; x++) pixel_plan[lane].push_back(lane_model_recon(packet, x));
        while (!line_done[lane]) @(posedge clk);
        if (line_raw[lane] !== header0[H0_RAW_BIT]) begin
          fail(
              "tb", $sformatf(
              "packet %0d: raw %0d, the model says %0d", packet, line_raw[lane], header0[H0_RAW_BIT]
              ));
        end
      end
      lanes_finished++;
    end
  end

  // sink: every beat against the model's packet list, in order
  int packet_index = 0;
  int beat_index = 0;
  int raw_packets = 0;
  int frame_events = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      tx_tready <= !chance(stall_percent);
      if (evt_frame) frame_events++;
      if (tx_tvalid && tx_tready) begin
        if (packet_index >= packet_count) begin
          fail("sink", "beat after the last packet");
        end else begin
          automatic beat_t expected = model_beat(packet_index, beat_index);
          automatic bit last = (beat_index == lane_model_packet_beats(packet_index) - 1);
          if (tx_tdata !== expected || tx_tlast !== last) begin
            fail("sink", $sformatf(
                 "packet %0d beat %0d: got %h last %0d, model %h last %0d",
                 packet_index,
                 beat_index,
                 tx_tdata,
                 tx_tlast,
                 expected,
                 last
                 ));
          end
          if (beat_index == 0 && tx_tdata[H0_RAW_BIT]) raw_packets++;
          if (tx_tlast) begin
            packet_index++;
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end
    end
  end

  initial begin
    #(64'd4000 * HEIGHT * LANES * 700);
    fail("tb", $sformatf("time-out after %0d of %0d packets", packet_index, packet_count));
    report_result("");
    $finish;
  end

  initial begin
    test_name = $sformatf("fb_lane LANES=%0d BITS=%0d PATTERN=%0d CEILING=%0d", LANES, BITS,
                          PATTERN, CEILING);
    packet_count =
        lane_model_encode(LANES, BITS, WIDTH, HEIGHT, RESTART, CEILING, LOCK, FRAME, PATTERN, SEED);
    if (packet_count <= 0) begin
      fail("tb", "the reference model could not encode the frame");
      report_result("");
      $finish;
    end
    for (int copy = 0; copy < 2; copy++) begin
      enc_cfg[copy*ENC_CFG_W+EC_WIDTH_LSB+:WIDTH_W] = WIDTH_W'(WIDTH);
      enc_cfg[copy*ENC_CFG_W+EC_HEIGHT_LSB+:HEIGHT_W] = HEIGHT_W'(HEIGHT);
      enc_cfg[copy*ENC_CFG_W+EC_BITS_LSB+:BITS_W] = BITS_W'(BITS);
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_released <= 1'b1;
    fork
      wait (packet_index == packet_count && lanes_finished == LANES);
      begin
        #(64'd3000 * HEIGHT * LANES * 700);
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);
    if (packet_index != packet_count)
      fail("tb", $sformatf("%0d of %0d packets", packet_index, packet_count));
    if (frame_events != 1) fail("tb", $sformatf("%0d frame events", frame_events));
    if (|genc_busy || |pack_busy || txm_busy) fail("tb", "busy after the last packet");
    report_result($sformatf(
                  "%0d packets, %0d symbols, %0d raw", packet_index, symbols_sent, raw_packets));
    $finish;
  end

endmodule
