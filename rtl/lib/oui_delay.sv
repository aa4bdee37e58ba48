// Valid and payload delay line

module oui_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic             valid_r[DEPTH];
  logic [WIDTH-1:0] data_r [DEPTH];

  // shift the valid bits, reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < DEPTH; s++) valid_r[s] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < DEPTH; s++) valid_r[s] <= valid_r[s-1];
    end
  end

  // shift the payload, no reset
  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    for (int s = 1; s < DEPTH; s++) data_r[s] <= data_r[s-1];
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_data  = data_r[DEPTH-1];

`ifndef SYNTHESIS
  initial begin
    a_depth : assert (DEPTH >= 1);
  end
`endif

endmodule
