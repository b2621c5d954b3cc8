module fb_dlanecolor_ref (
    input logic clk_i,
    input logic rst_ni,
    input logic line_start_i,
    input logic line_reset_i,
    input logic [1:0] comp_i,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_i
);

  localparam int COMPONENTS = 3;

  // J table of the bitstream specification
  function automatic logic [3:0] j_of(input logic [4:0] index);
    logic [3:0] table_j[32] = '{
        4'd0, 4'd0, 4'd0, 4'd0, 4'd1, 4'd1, 4'd1, 4'd1, 4'd2, 4'd2, 4'd2, 4'd2, 4'd3, 4'd3, 4'd3, 4'd3,
        4'd4, 4'd4, 4'd5, 4'd5, 4'd6, 4'd6, 4'd7, 4'd7, 4'd8, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14, 4'd15
    };
    return table_j[index];
  endfunction

  // RUNindex of each component: a component-line that begins with a reset sets all three to 0, and a
  // run of a component-line writes its own component's only
  logic [4:0] run_index[COMPONENTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int comp = 0; comp < COMPONENTS; comp++) run_index[comp] <= '0;
    end else if (line_start_i && line_reset_i) begin
      for (int comp = 0; comp < COMPONENTS; comp++) run_index[comp] <= '0;
    end else if (run_index_wr_en_i) begin
      for (int comp = 0; comp < COMPONENTS; comp++) begin
        if (comp_i == 2'(comp)) run_index[comp] <= run_index_i;
      end
    end
  end

  logic [4:0] current;
  logic [4:0] current_after;
  logic [3:0] j_current;
  logic [3:0] j_after;

  always_comb begin
    current = run_index[0];
    if (comp_i == 2'd1) current = run_index[1];
    if (comp_i == 2'd2) current = run_index[2];
    current_after = (current == 5'd31) ? current : current + 5'd1;
    j_current = j_of(current);
    j_after = j_of(current_after);
  end

endmodule
