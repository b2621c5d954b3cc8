module fb_ctxcolor_ref (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [1:0] comp_i,
    input logic run_index_wr_en_i,
    input logic [4:0] run_index_i
);

  localparam int COMPONENTS = 3;

  // RUNindex of each component, written by lines of that component only; a clear resets all three
  logic [4:0] run_index[COMPONENTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int comp = 0; comp < COMPONENTS; comp++) run_index[comp] <= '0;
    end else if (clear_i) begin
      for (int comp = 0; comp < COMPONENTS; comp++) run_index[comp] <= '0;
    end else if (run_index_wr_en_i) begin
      for (int comp = 0; comp < COMPONENTS; comp++) begin
        if (comp_i == 2'(comp)) run_index[comp] <= run_index_i;
      end
    end
  end

  logic [4:0] current;
  always_comb begin
    current = run_index[0];
    if (comp_i == 2'd1) current = run_index[1];
    if (comp_i == 2'd2) current = run_index[2];
  end

endmodule
