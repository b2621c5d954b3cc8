module fb_stream_source #(
    parameter int DATA_W = 128,
    parameter string NAME = "stream_source"
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [DATA_W-1:0] tdata_o,
    output logic              tlast_o,
    output logic              tvalid_o,
    input  logic              tready_i
);

  typedef struct {
    int unsigned packet;
    int unsigned beat;
    int unsigned bit_index;
  } flip_t;

  int unsigned gap_percent = 0;
  logic [DATA_W-1:0] data_queue[$];
  bit last_queue[$];
  bit drop_set[int unsigned];
  flip_t flip_list[$];

  // packets cut short by an early tlast or run past their end, by packet index as pushed
  int unsigned cut_set[int unsigned];
  int unsigned extend_set[int unsigned];
  int unsigned push_packet = 0;
  int unsigned push_beat_index = 0;

  // line pacing: a packet starts no earlier than its line's slot, counted from set_pace
  int unsigned line_period = 0;
  int unsigned packets_per_line = 1;
  longint unsigned pace_origin = 0;

  // packet and beat of the head of the queue
  int unsigned packet_index = 0;
  int unsigned beat_index = 0;
  int unsigned packets_sent = 0;
  int unsigned packets_dropped = 0;
  int unsigned beats_sent = 0;
  longint unsigned cycle = 0;
  longint unsigned packet_end_cycle[$];
  int unsigned packet_end_index[$];

  function automatic void push_beat(input logic [DATA_W-1:0] data, input bit last);
    int unsigned packet = push_packet;
    int unsigned beat = push_beat_index;
    if (last) begin
      push_packet++;
      push_beat_index = 0;
    end else begin
      push_beat_index++;
    end

    // the cut beat carries tlast and the rest of the packet is never sent
    if (cut_set.exists(packet) && beat + 1 >= cut_set[packet]) begin
      if (beat + 1 == cut_set[packet]) begin
        data_queue.push_back(data);
        last_queue.push_back(1'b1);
      end
      return;
    end

    // the trailer loses tlast and copies of it follow, the final copy with tlast
    if (extend_set.exists(packet) && last) begin
      data_queue.push_back(data);
      last_queue.push_back(1'b0);
      for (int unsigned i = 0; i < extend_set[packet]; i++) begin
        data_queue.push_back(data);
        last_queue.push_back(i + 1 == extend_set[packet]);
      end
      return;
    end

    data_queue.push_back(data);
    last_queue.push_back(last);
  endfunction

  function automatic void cut_packet(input int unsigned packet, input int unsigned beats);
    if (beats == 0) fb_tb_pkg::fail(NAME, "a packet cannot be cut to zero beats");
    cut_set[packet] = beats;
  endfunction

  function automatic void extend_packet(input int unsigned packet, input int unsigned beats);
    if (beats == 0) fb_tb_pkg::fail(NAME, "a packet must be extended by one beat or more");
    extend_set[packet] = beats;
  endfunction

  function automatic void set_pace(input int unsigned period, input int unsigned per_line);
    line_period = period;
    packets_per_line = per_line == 0 ? 1 : per_line;
    pace_origin = cycle;
  endfunction

  function automatic bit pace_ready();
    if (line_period == 0 || beat_index != 0) return 1'b1;
    return cycle >= pace_origin + longint'(packet_index / packets_per_line) * line_period;
  endfunction

  function automatic void drop_packet(input int unsigned packet);
    drop_set[packet] = 1'b1;
  endfunction

  function automatic void flip_bit(input int unsigned packet, input int unsigned beat, input int unsigned bit_index);
    flip_list.push_back('{packet, beat, bit_index});
  endfunction

  // a packet already started is sent to its end, since a stream cannot be cut inside a packet
  function automatic void clear();
    int keep = 0;
    if (beat_index != 0 || tvalid_o) begin
      while (keep < last_queue.size() && !last_queue[keep]) keep++;
      keep++;
    end
    while (data_queue.size() > keep) begin
      void'(data_queue.pop_back());
      void'(last_queue.pop_back());
    end
    drop_set.delete();
    flip_list.delete();
    cut_set.delete();
    extend_set.delete();
    push_packet = 0;
    push_beat_index = 0;
    line_period = 0;
    packet_end_cycle.delete();
    packet_end_index.delete();
    if (keep == 0) begin
      packet_index = 0;
      beat_index   = 0;
    end
    packets_sent = 0;
    packets_dropped = 0;
    beats_sent = 0;
  endfunction

  function automatic int unsigned pending_beats();
    return data_queue.size();
  endfunction

  function automatic int load_hex(input string path);
    logic [127:0] data[$];
    bit last[$];
    int count = fb_tb_pkg::load_beats(path, data, last);
    foreach (data[i]) push_beat(DATA_W'(data[i]), last[i]);
    return count;
  endfunction

  function automatic logic [DATA_W-1:0] apply_flips(input logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] result = data;
    foreach (flip_list[i]) begin
      if (flip_list[i].packet == packet_index && flip_list[i].beat == beat_index) begin
        result[flip_list[i].bit_index%DATA_W] = ~result[flip_list[i].bit_index%DATA_W];
      end
    end
    return result;
  endfunction

  function automatic void advance(input bit last);
    void'(data_queue.pop_front());
    void'(last_queue.pop_front());
    if (last) begin
      packet_index++;
      beat_index = 0;
    end else begin
      beat_index++;
    end
  endfunction

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tlast_o  = 1'b0;
  end

  // edge count shared by every bus model, read as the number of the current edge
  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_o <= 1'b0;
      tdata_o  <= '0;
      tlast_o  <= 1'b0;
      // A reset of the link ends the packet in flight, so its other beats are never sent. They leave the
      // queue at once: a looped-back packet cut by the reset never gets its last beat, and the beats that
      // follow belong to the next packet.
      while (beat_index != 0 && data_queue.size() != 0 && !last_queue[0]) advance(1'b0);
      if (beat_index != 0 && data_queue.size() != 0) advance(1'b1);
      else if (beat_index != 0) begin
        packet_index++;
        beat_index = 0;
      end
      // so do the first beats of a looped-back packet whose transmitter the reset cut
      while (data_queue.size() != 0 && !last_queue[$]) begin
        void'(data_queue.pop_back());
        void'(last_queue.pop_back());
        push_beat_index = 0;
      end
    end else begin
      if (tvalid_o && tready_i) begin
        beats_sent++;
        if (tlast_o) begin
          packets_sent++;
          packet_end_cycle.push_back(cycle);
          packet_end_index.push_back(packet_index);
        end
        advance(tlast_o);
      end

      // dropped packets leave the queue without reaching the port
      while (data_queue.size() != 0 && drop_set.exists(
          packet_index
      )) begin
        bit last;
        last = last_queue[0];
        advance(last);
        if (last) packets_dropped++;
      end

      if (!(tvalid_o && !tready_i)) begin
        if (data_queue.size() != 0 && pace_ready() && !fb_tb_pkg::chance(gap_percent)) begin
          tvalid_o <= 1'b1;
          tdata_o  <= apply_flips(data_queue[0]);
          tlast_o  <= last_queue[0];
        end else begin
          tvalid_o <= 1'b0;
          tlast_o  <= 1'b0;
        end
      end
    end
  end

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_o |-> !$isunknown(tready_i))
  else fb_tb_pkg::fail(NAME, "TREADY unknown");

  // idle ports are checked from the second edge of a reset, because a simulation from a random start state
  // applies an asynchronous reset whose internal net starts low only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !tready_i)
  else fb_tb_pkg::fail(NAME, "TREADY while in reset");

endmodule
