module fb_dlane_row (
    q1_i,
    q2_i,
    row_o,
    negative_o
);

  `include "fb_defs.vh"

  localparam integer Q_W = 4;

  input wire [Q_W-1:0] q1_i;
  input wire [Q_W-1:0] q2_i;
  output reg [CTX_ROW_W-1:0] row_o;
  output reg negative_o;

  reg signed [Q_W-1:0] q1_merged;
  reg signed [Q_W-1:0] q2_merged;
  reg [CTX_ROW_W-1:0] q1_base;
  reg [CTX_ROW_W-1:0] q2_offset;

  // sign merging and row number
  always @(*) begin
    q1_base = {CTX_ROW_W{1'b0}};
    q2_offset = {CTX_ROW_W{1'b0}};
    negative_o = ($signed(q1_i) < 0) || ((q1_i == 0) && ($signed(q2_i) < 0));
    q1_merged = negative_o ? -$signed(q1_i) : $signed(q1_i);
    q2_merged = negative_o ? -$signed(q2_i) : $signed(q2_i);
    if (q1_merged == 0) begin
      row_o = {{(CTX_ROW_W - 3) {1'b0}}, q2_merged[2:0]};
    end else begin
      q1_base = {{(CTX_ROW_W - 3) {1'b0}}, q1_merged[2:0]} - 1'b1;
      q2_offset = {{(CTX_ROW_W - Q_W) {q2_merged[Q_W-1]}}, q2_merged} + 6'd4;
      row_o = 6'd5 + {q1_base[CTX_ROW_W-4:0], 3'b000} + q1_base + q2_offset;
    end
  end

endmodule
