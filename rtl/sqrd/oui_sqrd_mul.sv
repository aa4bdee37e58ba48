// Two-stage product, one operand split into a low and a high part

module oui_sqrd_mul #(
    parameter  int A_W      = 16,
    parameter  int B_W      = 16,
    parameter  bit A_SIGNED = 1'b0,
    parameter  bit B_SIGNED = 1'b0,
    parameter  int LOW_W    = B_W / 2,
    localparam int P_W      = A_W + B_W
) (
    input  logic           i_clk,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_p
);

  localparam int HIGH_W = B_W - LOW_W;
  localparam int LOW_PRODUCT_W = A_W + LOW_W + 2;
  localparam int HIGH_PRODUCT_W = A_W + HIGH_W + 2;

  logic signed [             A_W:0] a_extended;
  logic signed [           LOW_W:0] b_low;
  logic signed [          HIGH_W:0] b_high;
  logic signed [ LOW_PRODUCT_W-1:0] low_r;
  logic signed [HIGH_PRODUCT_W-1:0] high_r;
  logic        [           P_W-1:0] sum;

  // extend the operands to signed values one bit wider, the low part never negative
  assign a_extended = A_SIGNED ? $signed({i_a[A_W-1], i_a}) : $signed({1'b0, i_a});
  assign b_low = $signed({1'b0, i_b[LOW_W-1:0]});
  assign b_high = B_SIGNED ? $signed(
      {i_b[B_W-1], i_b[B_W-1:LOW_W]}
  ) : $signed(
      {1'b0, i_b[B_W-1:LOW_W]}
  );

  // form the two partial products in stage 1
  always_ff @(posedge i_clk) begin
    low_r  <= LOW_PRODUCT_W'(a_extended) * LOW_PRODUCT_W'(b_low);
    high_r <= HIGH_PRODUCT_W'(a_extended) * HIGH_PRODUCT_W'(b_high);
  end

  // add them shifted in stage 2, exact in P_W bits
  assign sum = (P_W'(high_r) << LOW_W) + P_W'(low_r);

  always_ff @(posedge i_clk) o_p <= sum;

`ifndef SYNTHESIS
  initial begin
    a_split : assert (LOW_W >= 1 && LOW_W < B_W);
  end
`endif

endmodule
