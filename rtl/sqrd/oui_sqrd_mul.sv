// Two-stage product, one operand split into a low and a high part

module oui_sqrd_mul #(
    parameter  int A_W      = 16,
    parameter  int B_W      = 16,
    parameter  bit A_SIGNED = 1'b0,
    parameter  bit B_SIGNED = 1'b0,
    parameter  int LO_W     = B_W / 2,
    localparam int P_W      = A_W + B_W
) (
    input  logic           i_clk,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_p
);

  localparam int HI_W = B_W - LO_W;
  localparam int PL_W = A_W + LO_W + 2;
  localparam int PH_W = A_W + HI_W + 2;

  logic signed [   A_W:0] a_extended;
  logic signed [  LO_W:0] b_low;
  logic signed [  HI_W:0] b_high;
  logic signed [PL_W-1:0] low_r;
  logic signed [PH_W-1:0] high_r;
  logic        [ P_W-1:0] sum;

  // extend the operands to signed values one bit wider, the low part never negative
  assign a_extended = A_SIGNED ? $signed({i_a[A_W-1], i_a}) : $signed({1'b0, i_a});
  assign b_low = $signed({1'b0, i_b[LO_W-1:0]});
  assign b_high = B_SIGNED ? $signed(
      {i_b[B_W-1], i_b[B_W-1:LO_W]}
  ) : $signed(
      {1'b0, i_b[B_W-1:LO_W]}
  );

  // form the two partial products in stage 1
  always_ff @(posedge i_clk) begin
    low_r  <= PL_W'(a_extended) * PL_W'(b_low);
    high_r <= PH_W'(a_extended) * PH_W'(b_high);
  end

  // add them shifted in stage 2, exact in P_W bits
  assign sum = (P_W'(high_r) << LO_W) + P_W'(low_r);

  always_ff @(posedge i_clk) o_p <= sum;

`ifndef SYNTHESIS
  initial begin
    a_split : assert (LO_W >= 1 && LO_W < B_W);
  end
`endif

endmodule
