// Two-stage wide multiplier

module oui_det_wide_mul #(
    parameter  int A_W = 24,
    parameter  int B_W = 16,
    localparam int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int LOW_W = 16;
  localparam int HIGH_W = A_W - LOW_W;

  logic signed [   LOW_W+B_W:0] low_product_r;
  logic signed [HIGH_W+B_W-1:0] high_product_r;
  logic signed [       P_W-1:0] product_r;

  // multiply the unsigned low part and the signed high part of a
  always_ff @(posedge i_clk) begin
    low_product_r  <= $signed({1'b0, i_a[LOW_W-1:0]}) * i_b;
    high_product_r <= $signed(i_a[A_W-1:LOW_W]) * i_b;
  end

  // add the shifted partial products
  always_ff @(posedge i_clk) begin
    product_r <= (P_W'(high_product_r) <<< LOW_W) + P_W'(low_product_r);
  end

  assign o_p = product_r;

`ifndef SYNTHESIS
  initial begin
    a_split : assert (A_W > LOW_W);
  end
`endif

endmodule
