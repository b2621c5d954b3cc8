module fb_jtab (
    index_i,
    j_o
);

  `include "fb_defs.vh"

  input wire [RUN_INDEX_W-1:0] index_i;
  output reg [RUN_J_W-1:0] j_o;

  always @(*) begin
    case (index_i)
      5'd0, 5'd1, 5'd2, 5'd3: j_o = 4'd0;
      5'd4, 5'd5, 5'd6, 5'd7: j_o = 4'd1;
      5'd8, 5'd9, 5'd10, 5'd11: j_o = 4'd2;
      5'd12, 5'd13, 5'd14, 5'd15: j_o = 4'd3;
      5'd16, 5'd17: j_o = 4'd4;
      5'd18, 5'd19: j_o = 4'd5;
      5'd20, 5'd21: j_o = 4'd6;
      5'd22, 5'd23: j_o = 4'd7;
      5'd24: j_o = 4'd8;
      5'd25: j_o = 4'd9;
      5'd26: j_o = 4'd10;
      5'd27: j_o = 4'd11;
      5'd28: j_o = 4'd12;
      5'd29: j_o = 4'd13;
      5'd30: j_o = 4'd14;
      default: j_o = 4'd15;
    endcase
  end

endmodule
