module fb_rate_monitor #(
    parameter int LANES = 8,
    parameter string NAME = "rate"
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [11:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic pready_i,
    input logic [127:0] tdata_i,
    input logic tlast_i,
    input logic tvalid_i,
    input logic tready_i
);

  `include "fb_defs.vh"
  `include "fb_pkt.vh"
  `include "fb_regs.vh"

  // registers as software wrote them
  logic [31:0] ctrl_value;
  logic [31:0] near_value;
  logic [31:0] budget_value;
  logic [31:0] rate_value;

  // settings taken when the encoder is enabled from idle, kept until the next enable. A test whose frames change
  // NEAR or the lock mask under one enable clears near_rule and compares every packet with the model instead
  bit near_rule = 1'b1;
  bit enabled_once = 1'b0;
  bit rate_enable;
  int ceiling;
  int lock_mask;
  int budget;

  // an enable while a frame is still being sent continues that frame with its own settings and keeps V and
  // NEAR, so its settings wait for the first packet of the next frame
  bit frame_open;
  bit pending;
  bit pending_rate_enable;
  int pending_ceiling;
  int pending_lock_mask;
  int pending_budget;
  int beat_index;
  int open_line;
  int open_stripe;
  int open_comp;
  int open_version;

  // findings
  int last_near[LANES];
  bit at_header;
  int unsigned lines_seen = 0;
  int unsigned rate_lines = 0;
  int unsigned moves = 0;
  int unsigned violations = 0;
  int unsigned rate_runs = 0;
  int unsigned rate_enables = 0;
  int near_max = 0;

  // LENGTH of every packet since the last reset, in order for each stripe, for the testbench to match
  int packet_bits[LANES][$];

  // payload a stripe-line, one entry a frame
  int frame_number[$];
  longint unsigned unlocked_bits[$];
  int unsigned unlocked_lines[$];
  longint unsigned all_bits[$];
  int unsigned all_lines[$];

  function automatic void report(input string what);
    violations++;
    fb_tb_pkg::fail(NAME, what);
  endfunction

  function automatic void restart_chains();
    foreach (last_near[s]) last_near[s] = -1;
  endfunction

  function automatic void take_header(input logic [127:0] beat);
    int stripe = beat[H0_STRIPE_LSB+:LANE_W];
    int near = beat[H0_NEAR_LSB+:NEAR_W];
    int line = beat[H0_LINE_LSB+:LINE_W];
    int frame = beat[H0_FRAME_LSB+:FRAME_W];
    int length = beat[H0_LEN_LSB+:PKT_LEN_W];
    bit locked;
    string where;
    if (beat[H0_SYNC_LSB+:H0_SYNC_W] != PKT_SYNC || stripe >= LANES || !enabled_once) return;
    open_line = line;
    open_stripe = stripe;
    open_comp = beat[H0_COMP_LSB+:H0_COMP_W];
    open_version = beat[H0_VERSION_LSB+:H0_VERSION_W];
    if (pending && line == 0 && stripe == 0 && (open_version != PKT_VERSION_COLOR || open_comp == 0)) begin
      take_pending();
    end
    packet_bits[stripe].push_back(length);
    locked = ((lock_mask >> stripe) & 1) != 0;
    where  = $sformatf("frame %0d line %0d stripe %0d", frame, line, stripe);
    lines_seen++;
    if (near > near_max) near_max = near;

    if (near_rule) begin
      if (locked) begin
        if (near != 0) report($sformatf("locked stripe at NEAR %0d, %s", near, where));
      end else if (!rate_enable) begin
        if (near != ceiling)
          report($sformatf("NEAR %0d without rate control, the ceiling is %0d, %s", near, ceiling, where));
      end else begin
        rate_lines++;
        if (near > ceiling) report($sformatf("NEAR %0d above the ceiling %0d, %s", near, ceiling, where));
        if (last_near[stripe] >= 0 && (near > last_near[stripe] + 1 || near < last_near[stripe] - 1)) begin
          report($sformatf("NEAR moved from %0d to %0d, %s", last_near[stripe], near, where));
        end
        if (last_near[stripe] >= 0 && near != last_near[stripe]) moves++;
      end
    end
    last_near[stripe] = near;

    if (frame_number.size() == 0 || frame_number[$] != frame) begin
      frame_number.push_back(frame);
      unlocked_bits.push_back(0);
      unlocked_lines.push_back(0);
      all_bits.push_back(0);
      all_lines.push_back(0);
    end
    all_bits[$] += length;
    all_lines[$]++;
    if (!locked) begin
      unlocked_bits[$] += length;
      unlocked_lines[$]++;
    end
  endfunction

  function automatic void take_pending();
    rate_enable = pending_rate_enable;
    ceiling = pending_ceiling;
    lock_mask = pending_lock_mask;
    budget = pending_budget;
    pending = 1'b0;
    if (rate_enable) rate_enables++;
    if (rate_enable && lock_mask != (1 << LANES) - 1) rate_runs++;
  endfunction

  // header beat 1 gives HEIGHT, so the frame is closed by its last packet in transmit order
  function automatic void take_header_1(input logic [127:0] beat);
    int frame_height = beat[H1_HEIGHT_LSB+:HEIGHT_W];
    frame_open = !(open_line == frame_height - 1 && open_stripe == LANES - 1 &&
                   (open_version != PKT_VERSION_COLOR || open_comp == 2));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open = 1'b0;
      pending = 1'b0;
      beat_index = 0;
      ctrl_value = '0;
      near_value = '0;
      budget_value = '0;
      rate_value = '0;
      enabled_once = 1'b0;
      at_header = 1'b1;
      foreach (packet_bits[s]) packet_bits[s].delete();
      restart_chains();
    end else begin
      if (psel_i && penable_i && pwrite_i && pready_i) begin
        case (paddr_i & 12'hFFC)
          REG_CTRL: begin
            // V and NEAR are cleared when the encoder is enabled from idle
            if (pwdata_i[CTRL_ENC_EN_BIT] && !ctrl_value[CTRL_ENC_EN_BIT] && frame_open) begin
              pending = 1'b1;
              pending_rate_enable = rate_value[RATE_ENABLE_BIT];
              pending_ceiling = near_value[NEAR_CEILING_LSB+:NEAR_W];
              pending_lock_mask = near_value[NEAR_LOCK_LSB+:NEAR_LOCK_W] & ((1 << LANES) - 1);
              pending_budget = budget_value[BUDGET_BITS_LSB+:BUDGET_BITS_W];
            end else if (pwdata_i[CTRL_ENC_EN_BIT] && !ctrl_value[CTRL_ENC_EN_BIT]) begin
              enabled_once = 1'b1;
              pending = 1'b0;
              rate_enable = rate_value[RATE_ENABLE_BIT];
              ceiling = near_value[NEAR_CEILING_LSB+:NEAR_W];
              lock_mask = near_value[NEAR_LOCK_LSB+:NEAR_LOCK_W] & ((1 << LANES) - 1);
              budget = budget_value[BUDGET_BITS_LSB+:BUDGET_BITS_W];
              // a run with every stripe locked has no unlocked packet to show
              if (rate_enable) rate_enables++;
              if (rate_enable && lock_mask != (1 << LANES) - 1) rate_runs++;
              restart_chains();
            end
            ctrl_value = pwdata_i;
          end
          REG_NEAR: near_value = pwdata_i;
          REG_BUDGET: budget_value = pwdata_i;
          REG_RATE: rate_value = pwdata_i;
          default: ;
        endcase
      end
      if (tvalid_i && tready_i) begin
        if (at_header) take_header(tdata_i);
        if (beat_index == 1 && enabled_once) take_header_1(tdata_i);
        at_header = tlast_i;
        beat_index = tlast_i ? 0 : beat_index + 1;
      end
    end
  end

  // called once after the test
  function automatic void final_check(input string make_target);
    if (rate_enables != 0 && lines_seen == 0) report("rate control was enabled but no packet was seen");
    if (rate_runs != 0 && rate_lines == 0) report("rate control was enabled but no unlocked packet was seen");
    if (lines_seen == 0) return;
    if (rate_runs != 0) begin
      foreach (frame_number[i]) begin
        longint unsigned unlocked = unlocked_lines[i] == 0 ? 0 : unlocked_bits[i] * 10 / unlocked_lines[i];
        longint unsigned all = all_bits[i] * 10 / all_lines[i];
        $display("MEASURE rate_payload frame %0d %0d.%0d bits a stripe-line on unlocked stripes %s, make %s",
                 frame_number[i], unlocked / 10, unlocked % 10, $sformatf(
                 "(%0d.%0d on all, %0d lines), budget %0d", all / 10, all % 10, all_lines[i], budget), make_target);
      end
    end
    fb_tb_pkg::note(NAME, $sformatf(
                    "%0d packets checked, %0d under rate control, %0d NEAR moves, largest NEAR %0d, %0d violations",
                    lines_seen,
                    rate_lines,
                    moves,
                    near_max,
                    violations
                    ));
  endfunction

endmodule
