// Two-stage complex multiplier

module oui_cmul #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    localparam int P_W = A_W + B_W + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic signed [A_W-1:0] i_a_re,
    input  logic signed [A_W-1:0] i_a_im,
    input  logic signed [B_W-1:0] i_b_re,
    input  logic signed [B_W-1:0] i_b_im,
    input  logic                  i_conj_b,
    output logic                  o_valid,
    output logic signed [P_W-1:0] o_p_re,
    output logic signed [P_W-1:0] o_p_im
);

  localparam int M_W = A_W + B_W;

  logic                  valid_r;
  logic                  valid_out_r;
  logic signed [M_W-1:0] rr_r;
  logic signed [M_W-1:0] ii_r;
  logic signed [M_W-1:0] ri_r;
  logic signed [M_W-1:0] ir_r;
  logic                  conj_r;
  logic signed [P_W-1:0] p_re_r;
  logic signed [P_W-1:0] p_im_r;

  // valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      valid_out_r <= 1'b0;
    end else begin
      valid_r     <= i_valid;
      valid_out_r <= valid_r;
    end
  end

  // stage 1, four products
  always_ff @(posedge i_clk) begin
    rr_r   <= i_a_re * i_b_re;
    ii_r   <= i_a_im * i_b_im;
    ri_r   <= i_a_re * i_b_im;
    ir_r   <= i_a_im * i_b_re;
    conj_r <= i_conj_b;
  end

  // stage 2, sums; a * conj(b) when conj is set
  always_ff @(posedge i_clk) begin
    if (conj_r) begin
      p_re_r <= P_W'(rr_r) + P_W'(ii_r);
      p_im_r <= P_W'(ir_r) - P_W'(ri_r);
    end else begin
      p_re_r <= P_W'(rr_r) - P_W'(ii_r);
      p_im_r <= P_W'(ir_r) + P_W'(ri_r);
    end
  end

  assign o_valid = valid_out_r;
  assign o_p_re  = p_re_r;
  assign o_p_im  = p_im_r;

endmodule
