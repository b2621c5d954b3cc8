module fb_dlane_fetch #(
    parameter integer LANES = 8,
    parameter integer MAX_BITS = 16
) (
    clk_i,
    rst_ni,
    start_i,
    length_i,
    active_i,
    dln_rd_en_o,
    dln_rd_addr_o,
    rxp_rd_data_i,
    ready_o,
    window_o,
    zeros_o,
    escape_o,
    escape_base_o,
    tail_o,
    exhausted_o,
    overrun_o,
    pos_o,
    field_o,
    consume_i,
    consume_bits_i,
    move_bits_i,
    pair_i,
    pair_one_i,
    pair_two_i,
    pair_second_i,
    jump_i,
    jump_pos_i,
    jump_base_i,
    jump_step_i,
    escape_zeros_i
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"

  localparam integer POS_W = 7;
  localparam integer POS_SUM_W = POS_W + 1;
  localparam integer SLOTS = 3;
  localparam integer BEAT_IDX_W = PKT_BEAT_ADDR_W + 1;
  localparam integer ZEROS_W = 7;
  localparam integer CODE_W = 64;
  localparam integer TAIL_W = 16;
  localparam integer TRIPLE_TOP = SLOTS * BEAT_W - 1;
  localparam integer STEP_W = 5;
  localparam integer JUMPS = 17;
  localparam integer JUMP_W = BEAT_W + JUMPS - 1;
  localparam integer STEP_MAX = (1 << STEP_W) - 1;
  localparam integer WIDE_W = BEAT_W + STEP_MAX;
  localparam integer PADDED_TOP = TRIPLE_TOP + STEP_MAX;
  localparam [POS_SUM_W+1:0] WINDOW_TOP = PADDED_TOP[POS_SUM_W+1:0];
  localparam integer WIDE_LAST = WIDE_W - 1;
  localparam [POS_SUM_W-1:0] WIDE_TOP = WIDE_LAST[POS_SUM_W-1:0];

  input wire clk_i;
  input wire rst_ni;

  input wire start_i;
  input wire [PKT_LEN_W-1:0] length_i;
  input wire active_i;

  output wire dln_rd_en_o;
  output wire [PKT_BEAT_ADDR_W-1:0] dln_rd_addr_o;
  input wire [BEAT_W-1:0] rxp_rd_data_i;

  output wire ready_o;
  output reg [BEAT_W-1:0] window_o;
  output reg [ZEROS_W-1:0] zeros_o;
  output reg escape_o;
  output wire escape_base_o;
  output reg [TAIL_W-1:0] tail_o;
  output wire exhausted_o;
  output wire overrun_o;

  output wire [POS_W-1:0] pos_o;
  output reg [POS_SUM_W-1:0] field_o;
  input wire consume_i;
  input wire [POS_SUM_W-1:0] consume_bits_i;
  input wire [POS_SUM_W-1:0] move_bits_i;
  input wire pair_i;
  input wire [STEP_W-1:0] pair_one_i;
  input wire [STEP_W-1:0] pair_two_i;
  input wire pair_second_i;
  input wire jump_i;
  input wire [POS_SUM_W-1:0] jump_pos_i;
  input wire [POS_SUM_W-1:0] jump_base_i;
  input wire [JUMPS-1:0] jump_step_i;
  input wire [ZEROS_W-1:0] escape_zeros_i;

  reg [BEAT_W-1:0] slot_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_valid_q;
  reg [POS_W-1:0] pos_q;
  reg [BEAT_IDX_W-1:0] base_q;
  reg [BEAT_IDX_W-1:0] read_q;
  reg [BEAT_IDX_W-1:0] beats_q;
  reg [PKT_LEN_W-1:0] length_q;
  reg inflight_q;
  reg [BEAT_W-1:0] beat_q;
  reg beat_valid_q;

  wire [POS_SUM_W-1:0] pos_sum;
  wire [POS_SUM_W-1:0] move_sum;
  wire shift;
  wire [2:0] occupancy;
  wire issue;
  wire [SLOTS*BEAT_W-1:0] triple;
  wire [SLOTS*BEAT_W+STEP_MAX-1:0] padded;
  wire [JUMP_W-1:0] window_wide;
  reg [BEAT_W-1:0] window_jump;
  reg [ZEROS_W-1:0] zeros_jump;
  reg [TAIL_W-1:0] tail_jump;
  wire [WIDE_W-1:0] window_here;
  wire [BEAT_W-1:0] window_plain;
  wire [BEAT_W-1:0] window_short;
  wire [BEAT_W-1:0] window_long;
  wire short_step;
  wire [BEAT_W-1:0] window_move;
  wire [BEAT_W-1:0] window_next;
  wire [ZEROS_W-1:0] zeros_move;
  wire [TAIL_W-1:0] tail_move;
  wire [ZEROS_W-1:0] zeros_plain;
  wire [TAIL_W-1:0] tail_plain;
  wire [POS_SUM_W-1:0] pos_next;
  wire [POS_SUM_W-1:0] pos_plain;
  reg [BEAT_W-1:0] slot_placed[0:SLOTS-1];
  reg [SLOTS-1:0] valid_placed;
  wire [BEAT_IDX_W-1:0] base_next;
  wire [1:0] avail_next;
  reg ready_q;
  wire [ZEROS_W-1:0] zeros_next;
  wire [TAIL_W-1:0] tail_next;
  wire [JUMPS*BEAT_W-1:0] jump_window;
  wire [JUMPS*ZEROS_W-1:0] jump_zeros;
  wire [JUMPS*POS_SUM_W-1:0] jump_field;
  reg [POS_SUM_W-1:0] field_jump;
  wire [POS_SUM_W-1:0] field_taken;
  wire [POS_SUM_W-1:0] field_plain;
  wire [POS_SUM_W-1:0] field_next;
  wire [JUMPS*TAIL_W-1:0] jump_tail;
  wire [JUMPS-1:0] jump_escape;
  reg escape_jump;
  wire escape_next;
  wire [PKT_LEN_W:0] position;
  reg [SLOTS-1:0] valid_next;
  reg [BEAT_W-1:0] slot_next[0:SLOTS-1];
  reg placed;
  integer i;

  // payload beats in stream order, first bit at the msb
  function automatic [BEAT_W-1:0] beat_msb_first;
    input [BEAT_W-1:0] beat;
    integer b;
    begin
      for (b = 0; b < BEAT_BYTES; b = b + 1) begin
        beat_msb_first[BEAT_W-1-8*b-:8] = beat[8*b+:8];
      end
    end
  endfunction

  // line constant, copied beside the escape tests
  (* keep *) reg [ZEROS_W-1:0] escape_zeros_q;

  // a copy of the escape test for the next field position alone, apart from the wide fan-out of
  // the other
  (* keep *) reg escape_base_q;

  assign escape_base_o = escape_base_q;

  always @(posedge clk_i) begin
    escape_zeros_q <= escape_zeros_i;
  end

  assign pos_sum = {1'b0, pos_q} + consume_bits_i;
  assign pos_o = pos_q;

  // the window of 128 bits at the next bit position and its leading zeros are registered, so the
  // decode loop starts from them; the window is cut from the unshifted slots, after a decoded pixel
  // in two steps, a wide one at the position known early and a short one by the late step of k, and
  // the late jump only picks between that window and the one of the other moves; a move of fewer
  // than 32 bits, which every run symbol is, is cut the same way from the window at the held position
  assign pos_plain = consume_i ? pos_sum : {1'b0, pos_q};
  assign pos_next = jump_i ? jump_pos_i : pos_plain;
  assign shift = pos_next[POS_W];
  assign base_next = shift ? base_q + 1'b1 : base_q;
  // bits of slots not yet filled are not cleared: a window is used only when the fetch is ready, and
  // then every bit it reads lies in filled slots
  assign triple = {slot_placed[0], slot_placed[1], slot_placed[2]};
  assign padded = {triple, {STEP_MAX{1'b0}}};
  assign window_wide = padded[WINDOW_TOP-{2'b00, jump_base_i}-:JUMP_W];
  assign window_here = padded[WINDOW_TOP-{3'b000, pos_q}-:WIDE_W];
  assign move_sum = {1'b0, pos_q} + move_bits_i;
  assign short_step = move_bits_i[POS_SUM_W-1:STEP_W] == {(POS_SUM_W - STEP_W) {1'b0}};
  assign window_plain = window_here[WIDE_W-1-:BEAT_W];
  assign window_short = window_here[WIDE_TOP-{{(POS_SUM_W-STEP_W) {1'b0}}, move_bits_i[STEP_W-1:0]}-:BEAT_W];
  assign window_long = padded[WINDOW_TOP-{2'b00, move_sum}-:BEAT_W];
  assign window_move = short_step ? window_short : window_long;
  assign avail_next[0] = valid_next[0] || (base_next >= beats_q);
  assign avail_next[1] = valid_next[1] || ((base_next + 1'b1) >= beats_q);
  assign ready_o = ready_q;

  // position of the bits after a code's first one, from the position the window is cut at, with the
  // held beats moved on past a whole beat; it is registered with the zero count
  // the top bit of the cut position is the beat moved on, which the field drops
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [POS_SUM_W-1:0] code_field;
    input [POS_SUM_W-1:0] cut;
    input [ZEROS_W-1:0] zeros;
    begin
      code_field = {1'b0, cut[POS_W-1:0]} + {1'b0, zeros} + 1'b1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // leading zeros of a window and the bits after its first one
  function automatic [ZEROS_W-1:0] leading_zeros;
    input [CODE_W-1:0] code;
    integer b;
    reg found;
    begin
      leading_zeros = CODE_W[ZEROS_W-1:0];
      found = 1'b0;
      for (b = 0; b < CODE_W; b = b + 1) begin
        if (code[CODE_W-1-b] && !found) begin
          leading_zeros = b[ZEROS_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // the window of a move and the one at the held position are both cut ahead of the late consume; a
  // run symbol moves by one of two short steps known early, picked late by whether a second symbol fits,
  // and the other moves (interruption code, raw pixels) come with their own count
  wire [CODE_W-1:0] move_shifted;
  wire [CODE_W-1:0] plain_shifted;
  wire [BEAT_W-1:0] window_one;
  wire [BEAT_W-1:0] window_two;
  wire [ZEROS_W-1:0] zeros_one;
  wire [ZEROS_W-1:0] zeros_two;
  wire [CODE_W-1:0] one_shifted;
  wire [CODE_W-1:0] two_shifted;
  wire [BEAT_W-1:0] window_taken;
  wire [ZEROS_W-1:0] zeros_taken;
  wire [TAIL_W-1:0] tail_taken;
  wire escape_one;
  wire escape_two;
  wire escape_move;
  wire escape_plain;
  wire escape_taken;

  assign window_one = window_here[WIDE_TOP-{{(POS_SUM_W-STEP_W) {1'b0}}, pair_one_i}-:BEAT_W];
  assign window_two = window_here[WIDE_TOP-{{(POS_SUM_W-STEP_W) {1'b0}}, pair_two_i}-:BEAT_W];
  assign zeros_one = leading_zeros(window_one[BEAT_W-1-:CODE_W]);
  assign zeros_two = leading_zeros(window_two[BEAT_W-1-:CODE_W]);
  assign one_shifted = window_one[BEAT_W-1-:CODE_W] << zeros_one;
  assign two_shifted = window_two[BEAT_W-1-:CODE_W] << zeros_two;
  assign window_taken = pair_i ? (pair_second_i ? window_two : window_one) : window_move;
  assign zeros_taken = pair_i ? (pair_second_i ? zeros_two : zeros_one) : zeros_move;
  // a run symbol is never followed by a regular code without the interruption pixel's cycles, which
  // form the field again, so its field is left as the held one to keep the run steps out of it
  assign field_taken = pair_i ? field_plain : code_field(move_sum, zeros_move);
  assign field_plain = code_field({1'b0, pos_q}, zeros_plain);
  assign escape_one = zeros_one >= escape_zeros_q;
  assign escape_two = zeros_two >= escape_zeros_q;
  assign escape_taken = pair_i ? (pair_second_i ? escape_two : escape_one) : escape_move;
  assign tail_taken = pair_i ? (pair_second_i ? two_shifted[CODE_W-2-:TAIL_W] : one_shifted[CODE_W-2-:TAIL_W]) :
      tail_move;

  assign zeros_move = leading_zeros(window_move[BEAT_W-1-:CODE_W]);
  assign move_shifted = window_move[BEAT_W-1-:CODE_W] << zeros_move;
  assign tail_move = move_shifted[CODE_W-2-:TAIL_W];
  assign escape_move = zeros_move >= escape_zeros_q;
  assign zeros_plain = leading_zeros(window_plain[BEAT_W-1-:CODE_W]);
  assign plain_shifted = window_plain[BEAT_W-1-:CODE_W] << zeros_plain;
  assign tail_plain = plain_shifted[CODE_W-2-:TAIL_W];
  assign escape_plain = zeros_plain >= escape_zeros_q;

  wire unused_move;
  assign unused_move = ^{move_shifted[CODE_W-1], move_shifted[CODE_W-TAIL_W-2:0], plain_shifted[CODE_W-1],
                         plain_shifted[CODE_W-TAIL_W-2:0], one_shifted[CODE_W-1], one_shifted[CODE_W-TAIL_W-2:0],
                         two_shifted[CODE_W-1], two_shifted[CODE_W-TAIL_W-2:0]};

  // after a decoded pixel every step of k has its window, zeros, escape test and tail formed from
  // the position known early, so the late step only selects
  genvar j;
  generate
    for (j = 0; j < JUMPS; j = j + 1) begin : g_jump
      wire [BEAT_W-1:0] window;
      wire [ZEROS_W-1:0] zeros;
      wire [CODE_W-1:0] shifted;
      assign window = window_wide[JUMP_W-1-j-:BEAT_W];
      assign zeros = leading_zeros(window[BEAT_W-1-:CODE_W]);
      assign shifted = window[BEAT_W-1-:CODE_W] << zeros;
      assign jump_window[j*BEAT_W+:BEAT_W] = window;
      assign jump_zeros[j*ZEROS_W+:ZEROS_W] = zeros;
      assign jump_field[j*POS_SUM_W+:POS_SUM_W] = code_field(jump_base_i + j, zeros);
      assign jump_tail[j*TAIL_W+:TAIL_W] = shifted[CODE_W-2-:TAIL_W];
      assign jump_escape[j] = zeros >= escape_zeros_q;
      wire unused_shifted;
      assign unused_shifted = ^{shifted[CODE_W-1], shifted[CODE_W-TAIL_W-2:0]};
    end
  endgenerate

  always @(*) begin
    window_jump = {BEAT_W{1'b0}};
    zeros_jump = {ZEROS_W{1'b0}};
    field_jump = {POS_SUM_W{1'b0}};
    tail_jump = {TAIL_W{1'b0}};
    escape_jump = 1'b0;
    for (i = 0; i < JUMPS; i = i + 1) begin
      if (jump_step_i[i]) begin
        window_jump = window_jump | jump_window[i*BEAT_W+:BEAT_W];
        zeros_jump = zeros_jump | jump_zeros[i*ZEROS_W+:ZEROS_W];
        field_jump = field_jump | jump_field[i*POS_SUM_W+:POS_SUM_W];
        tail_jump = tail_jump | jump_tail[i*TAIL_W+:TAIL_W];
        escape_jump = escape_jump | jump_escape[i];
      end
    end
  end

  assign window_next = jump_i ? window_jump : (consume_i ? window_taken : window_plain);
  assign zeros_next = jump_i ? zeros_jump : (consume_i ? zeros_taken : zeros_plain);
  assign field_next = jump_i ? field_jump : (consume_i ? field_taken : field_plain);
  assign tail_next = jump_i ? tail_jump : (consume_i ? tail_taken : tail_plain);
  assign escape_next = jump_i ? escape_jump : (consume_i ? escape_taken : escape_plain);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (start_i) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= avail_next[0] && avail_next[1];
    end
  end

  always @(posedge clk_i) begin
    window_o <= window_next;
    zeros_o  <= zeros_next;
    escape_o <= escape_next;
    escape_base_q <= escape_next;
    field_o  <= field_next;
    tail_o   <= tail_next;
  end

  assign position = {base_q, pos_q};
  assign exhausted_o = position == {1'b0, length_q};
  assign overrun_o = position > {1'b0, length_q};

  // beat reads, at most three beats held or in flight
  // a returned beat is registered before it is placed, so at most four beats are held or in flight
  assign occupancy = {2'b00, slot_valid_q[0]} + {2'b00, slot_valid_q[1]} + {2'b00, slot_valid_q[2]} +
      {2'b00, inflight_q} + {2'b00, beat_valid_q};
  assign issue = active_i && !start_i && (read_q < beats_q) && (occupancy < 3'd4);
  assign dln_rd_en_o = issue;
  assign dln_rd_addr_o = read_q[PKT_BEAT_ADDR_W-1:0];

  always @(*) begin
    // the beat's data goes to every free slot, its valid bit to the first
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_placed[i] = slot_valid_q[i] ? slot_q[i] : beat_q;
    end
    valid_placed = slot_valid_q;
    placed = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (beat_valid_q && !placed && !slot_valid_q[i]) begin
        valid_placed[i] = 1'b1;
        placed = 1'b1;
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_next[i] = slot_placed[i];
    end
    valid_next = valid_placed;
    if (shift) begin
      for (i = 0; i < SLOTS - 1; i = i + 1) begin
        slot_next[i] = slot_placed[i+1];
      end
      valid_next = {1'b0, valid_placed[SLOTS-1:1]};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= {SLOTS{1'b0}};
      pos_q <= {POS_W{1'b0}};
      base_q <= {BEAT_IDX_W{1'b0}};
      read_q <= {BEAT_IDX_W{1'b0}};
      beats_q <= {BEAT_IDX_W{1'b0}};
      length_q <= {PKT_LEN_W{1'b0}};
      inflight_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else if (start_i) begin
      slot_valid_q <= {SLOTS{1'b0}};
      pos_q <= {POS_W{1'b0}};
      base_q <= {BEAT_IDX_W{1'b0}};
      read_q <= {BEAT_IDX_W{1'b0}};
      beats_q <= length_i[PKT_LEN_W-1:7] + (length_i[6:0] != 7'd0);
      length_q <= length_i;
      inflight_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= valid_next;
      inflight_q   <= issue;
      beat_valid_q <= inflight_q || (beat_valid_q && !placed);
      if (issue) begin
        read_q <= read_q + 1'b1;
      end
      pos_q <= pos_next[POS_W-1:0];
      if (shift) begin
        base_q <= base_q + 1'b1;
      end
    end
  end

  // beat slots, data only
  always @(posedge clk_i) begin
    if (inflight_q) begin
      beat_q <= beat_msb_first(rxp_rd_data_i);
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_q[i] <= slot_next[i];
    end
  end

endmodule
