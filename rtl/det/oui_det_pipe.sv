// Data delay line

module oui_det_pipe #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage_r[DEPTH];

  always_ff @(posedge i_clk) begin
    stage_r[0] <= i_data;
    for (int s = 1; s < DEPTH; s++) stage_r[s] <= stage_r[s-1];
  end

  assign o_data = stage_r[DEPTH-1];

endmodule
