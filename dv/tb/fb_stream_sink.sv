module fb_stream_sink #(
    parameter int DATA_W = 128,
    parameter string NAME = "stream_sink"
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [DATA_W-1:0] tdata_i,
    input  logic              tlast_i,
    input  logic              tvalid_i,
    output logic              tready_o,
    input  logic              hold_i
);

  int unsigned stall_percent = 0;
  logic [DATA_W-1:0] beat_queue[$];
  bit last_queue[$];
  longint unsigned packet_end_cycle[$];
  int unsigned beats = 0;
  int unsigned packets = 0;
  longint unsigned cycle = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;

  // receive hook for loopback, set by the owner
  bit forward_enable = 1'b0;
  logic [DATA_W-1:0] forward_data[$];
  bit forward_last[$];

  function automatic void clear();
    beat_queue.delete();
    last_queue.delete();
    packet_end_cycle.delete();
    forward_data.delete();
    forward_last.delete();
    beats   = 0;
    packets = 0;
  endfunction

  initial tready_o = 1'b0;

  // edge count shared by every bus model, read as the number of the current edge
  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_o <= 1'b0;
    end else begin
      if (tvalid_i && tready_o) begin
        beat_queue.push_back(tdata_i);
        last_queue.push_back(tlast_i);
        if (beats == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats++;
        if (forward_enable) begin
          forward_data.push_back(tdata_i);
          forward_last.push_back(tlast_i);
        end
        if (tlast_i) begin
          packets++;
          packet_end_cycle.push_back(cycle);
        end
      end
      tready_o <= !hold_i && !fb_tb_pkg::chance(stall_percent);
    end
  end

  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_o |=> tvalid_i && $stable(
      {tdata_i, tlast_i}
  ))
  else fb_tb_pkg::fail(NAME, "beat changed or withdrawn before TREADY");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tvalid_i))
  else fb_tb_pkg::fail(NAME, "TVALID unknown");

  a_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i |-> !$isunknown({tdata_i, tlast_i}))
  else fb_tb_pkg::fail(NAME, "TDATA or TLAST unknown while TVALID");

  // idle ports are checked from the second edge of a reset, because a simulation from a random start state
  // applies an asynchronous reset whose internal net starts low only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !tvalid_i)
  else fb_tb_pkg::fail(NAME, "TVALID while in reset");

  c_stalled_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_o);

endmodule
