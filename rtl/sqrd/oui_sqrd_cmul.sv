// Three-stage complex multiplier

module oui_sqrd_cmul #(
    parameter  int A_W  = 16,
    parameter  int B_W  = 16,
    parameter  bit CONJ = 1'b0,
    localparam int P_W  = A_W + B_W + 1
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a_re,
    input  logic signed [A_W-1:0] i_a_im,
    input  logic signed [B_W-1:0] i_b_re,
    input  logic signed [B_W-1:0] i_b_im,
    output logic signed [P_W-1:0] o_p_re,
    output logic signed [P_W-1:0] o_p_im
);

  localparam int M_W = A_W + B_W;

  logic signed [M_W-1:0] rr;
  logic signed [M_W-1:0] ii;
  logic signed [M_W-1:0] ri;
  logic signed [M_W-1:0] ir;
  logic signed [P_W-1:0] p_re_r;
  logic signed [P_W-1:0] p_im_r;

  // Form the four real products over stages 1 and 2. The caller must carry the valid for
  // three cycles, because this block has none.
  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_rr (
      .i_clk(i_clk),
      .i_a  (i_a_re),
      .i_b  (i_b_re),
      .o_p  (rr)
  );

  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_ii (
      .i_clk(i_clk),
      .i_a  (i_a_im),
      .i_b  (i_b_im),
      .o_p  (ii)
  );

  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_ri (
      .i_clk(i_clk),
      .i_a  (i_a_re),
      .i_b  (i_b_im),
      .o_p  (ri)
  );

  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_ir (
      .i_clk(i_clk),
      .i_a  (i_a_im),
      .i_b  (i_b_re),
      .o_p  (ir)
  );

  // stage 3, the sums; a * conj(b) when CONJ is set
  always_ff @(posedge i_clk) begin
    if (CONJ) begin
      p_re_r <= P_W'(rr) + P_W'(ii);
      p_im_r <= P_W'(ir) - P_W'(ri);
    end else begin
      p_re_r <= P_W'(rr) - P_W'(ii);
      p_im_r <= P_W'(ir) + P_W'(ri);
    end
  end

  assign o_p_re = p_re_r;
  assign o_p_im = p_im_r;

endmodule
