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

  logic signed [M_W-1:0] re_re;
  logic signed [M_W-1:0] im_im;
  logic signed [M_W-1:0] re_im;
  logic signed [M_W-1:0] im_re;
  logic signed [P_W-1:0] p_re_r;
  logic signed [P_W-1:0] p_im_r;

  // Form the four real products over stages 1 and 2. The caller must carry the valid for
  // three cycles, because this block has none.
  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_re_re (
      .i_clk(i_clk),
      .i_a  (i_a_re),
      .i_b  (i_b_re),
      .o_p  (re_re)
  );

  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_im_im (
      .i_clk(i_clk),
      .i_a  (i_a_im),
      .i_b  (i_b_im),
      .o_p  (im_im)
  );

  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_re_im (
      .i_clk(i_clk),
      .i_a  (i_a_re),
      .i_b  (i_b_im),
      .o_p  (re_im)
  );

  oui_sqrd_mul #(
      .A_W(A_W),
      .B_W(B_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_im_re (
      .i_clk(i_clk),
      .i_a  (i_a_im),
      .i_b  (i_b_re),
      .o_p  (im_re)
  );

  // add the products in stage 3, giving a conj(b) when CONJ is set
  always_ff @(posedge i_clk) begin
    if (CONJ) begin
      p_re_r <= P_W'(re_re) + P_W'(im_im);
      p_im_r <= P_W'(im_re) - P_W'(re_im);
    end else begin
      p_re_r <= P_W'(re_re) - P_W'(im_im);
      p_im_r <= P_W'(im_re) + P_W'(re_im);
    end
  end

  assign o_p_re = p_re_r;
  assign o_p_im = p_im_r;

endmodule
