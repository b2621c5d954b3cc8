module fb_rdma_seq #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16,
    parameter integer ADDR_W = 32,
    parameter integer COLOR = 1
) (
    clk_i,
    rst_ni,
    lines_ready_i,
    frame_start_i,
    enc_en_i,
    enc_start_i,
    enc_cfg_ok_i,
    enc_cfg_i,
    enc_height_i,
    rdma_frame_start_o,
    rdma_frame_parity_o,
    evt_sync_err_o,
    evt_cfg_err_o,
    setup_o,
    setup_parity_o,
    line_ready_i,
    issue_idle_i,
    fetch_idle_i,
    line_go_o,
    line_frame_o,
    line_num_o,
    line_comp_o,
    line_last_o,
    seq_busy_o
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire lines_ready_i;
  input wire frame_start_i;
  input wire enc_en_i;
  input wire enc_start_i;
  input wire enc_cfg_ok_i;
  input wire [2*ENC_CFG_W-1:0] enc_cfg_i;
  input wire [HEIGHT_W-1:0] enc_height_i;
  output reg rdma_frame_start_o;
  output reg rdma_frame_parity_o;
  output reg evt_sync_err_o;
  output reg evt_cfg_err_o;
  output wire setup_o;
  output wire setup_parity_o;
  input wire line_ready_i;
  input wire issue_idle_i;
  input wire fetch_idle_i;
  output wire line_go_o;
  output wire [FRAME_W-1:0] line_frame_o;
  output wire [LINE_W-1:0] line_num_o;
  output wire [COMP_W-1:0] line_comp_o;
  output wire line_last_o;
  output wire seq_busy_o;

  localparam integer TIMEOUT_W = $clog2(IDLE_TIMEOUT);
  localparam [TIMEOUT_W-1:0] TIMEOUT_LAST = {TIMEOUT_W{1'b1}};
  localparam integer COUNT_W = HEIGHT_W + 1;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  // geometry settles in three steps after the capture: stripe bytes, offsets, lane start addresses
  localparam integer SETUP_W = 3;
  localparam [SETUP_W-1:0] SETUP_CAPTURE = 3'd1;
  localparam [SETUP_W-1:0] SETUP_LAST = 3'd4;
  // frames credited ahead of the one being fetched
  localparam integer AHEAD_W = 2;
  localparam [AHEAD_W-1:0] AHEAD_NONE = {AHEAD_W{1'b0}};
  localparam [AHEAD_W-1:0] AHEAD_ONE = {{(AHEAD_W - 1) {1'b0}}, 1'b1};
  localparam [AHEAD_W-1:0] AHEAD_MAX = {AHEAD_W{1'b1}};

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_SETUP = 3'd2;
  localparam [STATE_W-1:0] ST_RUN = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd4;
  localparam [0:0] COLOR_BUILD = (COLOR != 0);
  localparam [COMP_W-1:0] COMP_LAST = 2'd2;

  reg [STATE_W-1:0] state_q;
  reg [FRAME_W-1:0] frame_q;
  reg first_q;
  reg parity_q;
  reg [SETUP_W-1:0] setup_count_q;
  reg [HEIGHT_W-1:0] height_q;
  reg color_q;
  reg [COMP_W-1:0] comp_q;
  reg [COUNT_W-1:0] received_q;
  reg [COUNT_W-1:0] issued_q;
  reg [AHEAD_W-1:0] ahead_q;
  reg [COUNT_W-1:0] arrive_q;
  reg start_check_q;
  reg force_q;
  reg drop_q;
  reg stop_q;
  reg [TIMEOUT_W-1:0] quiet_q;
  reg line_pulse_q;
  reg frame_pulse_q;

  reg [COUNT_W-1:0] received_n;
  reg [AHEAD_W-1:0] ahead_n;
  reg [COUNT_W-1:0] arrive_n;
  reg start_check_n;
  reg force_n;
  reg drop_n;
  reg sync_error;

  wire frame_active;
  wire height_known;
  wire received_all;
  wire arrived_all;
  wire on_time;
  wire more_lines;
  wire line_credit;
  wire start_ok;
  wire [FRAME_W-1:0] frame_next;
  wire [HEIGHT_W-1:0] cfg_height;
  wire [MODE_W-1:0] cfg_mode;
  wire comp_last;

  assign frame_active = (state_q == ST_SETUP) || (state_q == ST_RUN);
  assign height_known = (state_q == ST_RUN) || ((state_q == ST_SETUP) && (setup_count_q > SETUP_CAPTURE));
  assign received_all = height_known && (received_q >= {1'b0, height_q});
  // a frame not yet begun is judged against the HEIGHT register
  assign arrived_all = arrive_q >= {1'b0, enc_height_i};
  assign on_time = (ahead_q == AHEAD_NONE) ? (received_all || !height_known) :
                   (arrived_all && (ahead_q != AHEAD_MAX));
  assign more_lines = issued_q < {1'b0, height_q};
  // issued_q < received_n, without waiting for received_n: a counted pulse adds one line
  assign line_credit = force_q || (ahead_q != AHEAD_NONE) || (issued_q < received_q) ||
                       (line_pulse_q && !frame_pulse_q && !drop_q && (issued_q == received_q));
  assign line_go_o = (state_q == ST_RUN) && more_lines && line_credit && line_ready_i;
  assign line_frame_o = frame_q;
  assign line_num_o = issued_q[LINE_W-1:0];
  assign line_comp_o = comp_q;
  // a color line is three component-lines, and only the frame's last one is marked last
  assign comp_last = !color_q || (comp_q == COMP_LAST);
  assign line_last_o = ((issued_q + 1'b1) == {1'b0, height_q}) && comp_last;
  // numbering starts at 0 only at an enable from idle
  assign frame_next = first_q ? {FRAME_W{1'b0}} : frame_q + 1'b1;
  assign start_ok = enc_cfg_ok_i;
  assign setup_o = (state_q == ST_SETUP) && (setup_count_q == SETUP_CAPTURE);
  assign setup_parity_o = parity_q;
  assign seq_busy_o = frame_active || (state_q == ST_DRAIN);
  assign cfg_height = enc_cfg_i[parity_q*ENC_CFG_W+EC_HEIGHT_LSB+:HEIGHT_W];
  assign cfg_mode = enc_cfg_i[parity_q*ENC_CFG_W+EC_MODE_LSB+:MODE_W];

  // sideband pulses, registered before they reach the line sequence
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_pulse_q  <= 1'b0;
      frame_pulse_q <= 1'b0;
    end else begin
      line_pulse_q  <= lines_ready_i;
      frame_pulse_q <= frame_start_i;
    end
  end

  // line credits: the frame in progress, whole frames ahead of it, and the pulses of the last of them
  always @* begin
    received_n = received_q;
    ahead_n = ahead_q;
    arrive_n = arrive_q;
    start_check_n = 1'b0;
    force_n = force_q;
    drop_n = drop_q;
    sync_error = 1'b0;
    if (frame_active && !drop_q && line_pulse_q) begin
      if (!frame_pulse_q) begin
        if (ahead_q != AHEAD_NONE) begin
          if (arrive_q != COUNT_MAX) begin
            arrive_n = arrive_q + 1'b1;
          end
        end else if (received_q != COUNT_MAX) begin
          received_n = received_q + 1'b1;
        end
      end else if (on_time) begin
        start_check_n = (ahead_q == AHEAD_NONE) && !height_known;
        if (enc_en_i) begin
          ahead_n  = ahead_q + 1'b1;
          arrive_n = {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end else begin
        // early, or one frame too many: the arriving frame is finished as it stands
        sync_error = 1'b1;
        drop_n = 1'b1;
        if (ahead_q == AHEAD_NONE) begin
          force_n = 1'b1;
        end
      end
    end

    // a frame start in the first setup cycles is credited at once and judged when HEIGHT is captured;
    // a later frame start already found early in the meantime was discarded by this one
    if (start_check_q && height_known && !received_all) begin
      sync_error = !drop_q;
      force_n = 1'b1;
      drop_n = 1'b1;
      ahead_n = AHEAD_NONE;
    end else if (start_check_q && !height_known) begin
      start_check_n = 1'b1;
    end

    if (frame_active && !enc_en_i) begin
      ahead_n = AHEAD_NONE;
      if (quiet_q == TIMEOUT_LAST) begin
        force_n = 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      frame_q <= {FRAME_W{1'b0}};
      first_q <= 1'b1;
      parity_q <= 1'b0;
      setup_count_q <= {SETUP_W{1'b0}};
      height_q <= {HEIGHT_W{1'b0}};
      color_q <= 1'b0;
      comp_q <= {COMP_W{1'b0}};
      received_q <= {COUNT_W{1'b0}};
      issued_q <= {COUNT_W{1'b0}};
      ahead_q <= AHEAD_NONE;
      arrive_q <= {COUNT_W{1'b0}};
      start_check_q <= 1'b0;
      force_q <= 1'b0;
      drop_q <= 1'b0;
      stop_q <= 1'b0;
      quiet_q <= {TIMEOUT_W{1'b0}};
      rdma_frame_start_o <= 1'b0;
      rdma_frame_parity_o <= 1'b0;
      evt_sync_err_o <= 1'b0;
      evt_cfg_err_o <= 1'b0;
    end else begin
      rdma_frame_start_o <= 1'b0;
      evt_sync_err_o <= sync_error;
      evt_cfg_err_o <= 1'b0;
      received_q <= received_n;
      ahead_q <= ahead_n;
      arrive_q <= arrive_n;
      start_check_q <= start_check_n;
      force_q <= force_n;
      drop_q <= drop_n;

      // quiet time while disabled
      if (!frame_active || enc_en_i || line_pulse_q) begin
        quiet_q <= {TIMEOUT_W{1'b0}};
      end else if (quiet_q != TIMEOUT_LAST) begin
        quiet_q <= quiet_q + 1'b1;
      end

      if (enc_start_i) begin
        first_q <= 1'b1;
      end

      // one credit serves the three component-lines of a color line
      if (line_go_o) begin
        if (comp_last) begin
          issued_q <= issued_q + 1'b1;
          comp_q   <= {COMP_W{1'b0}};
        end else begin
          comp_q <= comp_q + 1'b1;
        end
      end

      case (state_q)
        // the enable clears at the cycle after a configuration error
        ST_IDLE: begin
          if (enc_en_i && !evt_cfg_err_o) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (!enc_en_i) begin
            state_q <= ST_IDLE;
          end else if (line_pulse_q && frame_pulse_q) begin
            if (start_ok) begin
              state_q <= ST_SETUP;
              setup_count_q <= {SETUP_W{1'b0}};
              rdma_frame_start_o <= 1'b1;
              rdma_frame_parity_o <= frame_next[0];
              parity_q <= frame_next[0];
              frame_q <= frame_next;
              first_q <= 1'b0;
              received_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
              issued_q <= {COUNT_W{1'b0}};
              ahead_q <= AHEAD_NONE;
              force_q <= 1'b0;
              drop_q <= 1'b0;
            end else begin
              state_q <= ST_IDLE;
              evt_cfg_err_o <= 1'b1;
            end
          end
        end

        ST_SETUP: begin
          setup_count_q <= setup_count_q + 1'b1;
          comp_q <= {COMP_W{1'b0}};
          if (setup_o) begin
            height_q <= cfg_height;
            color_q  <= COLOR_BUILD && (cfg_mode != MODE_GRAY);
          end
          if (setup_count_q == SETUP_LAST) begin
            state_q <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (!more_lines && issue_idle_i) begin
            if (!enc_en_i || (drop_n && (ahead_n == AHEAD_NONE))) begin
              state_q <= ST_DRAIN;
            end else if (ahead_n != AHEAD_NONE) begin
              if (start_ok) begin
                state_q <= ST_SETUP;
                setup_count_q <= {SETUP_W{1'b0}};
                rdma_frame_start_o <= 1'b1;
                rdma_frame_parity_o <= frame_next[0];
                parity_q <= frame_next[0];
                frame_q <= frame_next;
                received_q <= arrive_n;
                issued_q <= {COUNT_W{1'b0}};
                ahead_q <= ahead_n - 1'b1;
                // a frame with another credited after it, or cut short by a sync error, is whole
                force_q <= (ahead_n != AHEAD_ONE) || drop_n;
              end else begin
                state_q <= ST_DRAIN;
                stop_q <= 1'b1;
                ahead_q <= AHEAD_NONE;
                evt_cfg_err_o <= 1'b1;
              end
            end else begin
              state_q <= ST_WAIT;
            end
          end
        end

        ST_DRAIN: begin
          if (fetch_idle_i) begin
            drop_q <= 1'b0;
            stop_q <= 1'b0;
            ahead_q <= AHEAD_NONE;
            if (enc_en_i && !stop_q) begin
              state_q <= ST_WAIT;
            end else begin
              state_q <= ST_IDLE;
            end
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
