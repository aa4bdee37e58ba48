// FFT twiddle multiplier

module oui_fft_twiddle
  import oui_pkg::*;
  import oui_fft_pkg::*;
  import oui_fft_twiddle_pkg::*;
#(
    parameter  int STAGE = 2,
    localparam int W     = level_w(STAGE)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic signed [W-1:0] i_re,
    input  logic signed [W-1:0] i_im,
    output logic                o_valid,
    output logic signed [W-1:0] o_re,
    output logic signed [W-1:0] o_im
);

  localparam int P_W = W + TW_W + 1;
  localparam int M_LOG2 = FRAME_W - STAGE;
  localparam int N3_W = M_LOG2 - 2;
  localparam int IDX_W = BIN_W;
  localparam int IDX_SHIFT = BIN_W - M_LOG2;
  localparam int QUAD_W = 2;
  localparam int OFFSET_W = IDX_W - QUAD_W;
  localparam logic signed [P_W-1:0] HALF = P_W'(2 ** (TW_FRAC - 1));
  localparam logic signed [W-1:0] MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic signed [W-1:0] MIN = {1'b1, {(W - 1) {1'b0}}};

  // twiddle index
  logic        [FRAME_W-1:0] pos_r;
  logic        [  BIN_W-1:0] q;
  logic        [   N3_W-1:0] n3;
  logic        [        1:0] k;
  logic        [  IDX_W-1:0] idx;
  logic        [ QUAD_W-1:0] quad;
  tw_t                       base;
  tw_t                       tw;

  // operand register
  logic                      op_valid_r;
  logic signed [      W-1:0] op_re_r;
  logic signed [      W-1:0] op_im_r;
  tw_t                       tw_r;

  // product and rounding
  logic                      prod_valid;
  logic signed [    P_W-1:0] prod_re;
  logic signed [    P_W-1:0] prod_im;
  logic signed [    P_W-1:0] round_re;
  logic signed [    P_W-1:0] round_im;
  logic                      valid_r;
  logic signed [      W-1:0] out_re_r;
  logic signed [      W-1:0] out_im_r;

  // split the position into n3 and k1 + 2 k2
  assign q    = pos_r[FRAME_W-1:ANT_W];
  assign n3   = q[N3_W-1:0];
  assign k    = {q[N3_W], q[N3_W+1]};
  assign idx  = IDX_W'(((k[0] ? IDX_W'(n3) : '0) + (k[1] ? IDX_W'({n3, 1'b0}) : '0)) << IDX_SHIFT);
  assign quad = idx[IDX_W-1:OFFSET_W];
  assign base = tw_quarter(idx[OFFSET_W-1:0]);

  // rotate the quarter table into its quadrant, indices stop at 93 in the first three
  always_comb begin
    case (quad)
      2'd0: tw = base;
      2'd1: tw = '{re: base.im, im: -base.re};
      default: tw = '{re: -base.re, im: -base.im};
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r      <= FRAME_W'(stage_pos_init(STAGE + 1));
      op_valid_r <= 1'b0;
      valid_r    <= 1'b0;
    end else begin
      if (i_valid) pos_r <= pos_r + 1'b1;
      op_valid_r <= i_valid;
      valid_r    <= prod_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    op_re_r <= i_re;
    op_im_r <= i_im;
    tw_r    <= tw;
  end

  oui_cmul #(
      .A_W(W),
      .B_W(TW_W)
  ) u_cmul (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (op_valid_r),
      .i_a_re  (op_re_r),
      .i_a_im  (op_im_r),
      .i_b_re  (tw_r.re),
      .i_b_im  (tw_r.im),
      .i_conj_b(1'b0),
      .o_valid (prod_valid),
      .o_p_re  (prod_re),
      .o_p_im  (prod_im)
  );

  // round, shift and saturate, a clamp that the level widths keep idle for 12-bit input
  assign round_re = (prod_re + HALF) >>> TW_FRAC;
  assign round_im = (prod_im + HALF) >>> TW_FRAC;

  always_ff @(posedge i_clk) begin
    out_re_r <= (round_re > P_W'(MAX)) ? MAX : (round_re < P_W'(MIN)) ? MIN : W'(round_re);
    out_im_r <= (round_im > P_W'(MAX)) ? MAX : (round_im < P_W'(MIN)) ? MIN : W'(round_im);
  end

  assign o_valid = valid_r;
  assign o_re    = out_re_r;
  assign o_im    = out_im_r;

`ifndef SYNTHESIS
  // twiddle indices stay in the first three quadrants
  a_twiddle_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (quad != 2'd3));
`endif

endmodule
