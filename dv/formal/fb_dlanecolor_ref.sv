module fb_dlanecolor_ref (
    input logic clk_i,
    input logic rst_ni,
    input logic line_start_i,
    input logic line_reset_i,
    input logic [1:0] comp_i,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_i
);

  // J table of the bitstream specification
  function automatic logic [3:0] j_of(input logic [4:0] index);
    logic [3:0] table_j[32] = '{
        4'd0, 4'd0, 4'd0, 4'd0, 4'd1, 4'd1, 4'd1, 4'd1, 4'd2, 4'd2, 4'd2, 4'd2, 4'd3, 4'd3, 4'd3, 4'd3,
        4'd4, 4'd4, 4'd5, 4'd5, 4'd6, 4'd6, 4'd7, 4'd7, 4'd8, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14, 4'd15
    };
    return table_j[index];
  endfunction

  // RUNindex of each component as the encoder's reference keeps it; in the decoder a component-line that
  // begins with a reset is the clear
  fb_ctxcolor_ref u_index (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(line_start_i && line_reset_i),
      .comp_i(comp_i),
      .run_index_wr_en_i(run_index_wr_en_i),
      .run_index_i(run_index_i)
  );

  logic [4:0] run_index[3];
  logic [4:0] current;
  logic [4:0] current_after;
  logic [3:0] j_current;
  logic [3:0] j_after;

  always_comb begin
    for (int comp = 0; comp < 3; comp++) run_index[comp] = u_index.run_index[comp];
    current = u_index.current;
    current_after = (current == 5'd31) ? current : current + 5'd1;
    j_current = j_of(current);
    j_after = j_of(current_after);
  end

endmodule
