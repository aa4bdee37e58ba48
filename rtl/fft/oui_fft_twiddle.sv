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
  localparam int LOW_W = 16;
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

  // a product wider than 16 x 16 bits is split at bit 16 of the level and takes one more stage
  if (W > LOW_W) begin : g_split
    localparam int HIGH_W = W - LOW_W;
    localparam int LOW_MUL_W = LOW_W + TW_W + 1;
    localparam int HIGH_MUL_W = HIGH_W + TW_W;
    localparam int MUL_W = W + TW_W;

    logic        [           2:0] mul_valid_r;
    logic signed [         W-1:0] mul_a       [4];
    logic signed [      TW_W-1:0] mul_b       [4];
    logic signed [ LOW_MUL_W-1:0] low_r       [4];
    logic signed [HIGH_MUL_W-1:0] high_r      [4];
    logic signed [     MUL_W-1:0] part_r      [4];
    logic signed [       P_W-1:0] p_re_r;
    logic signed [       P_W-1:0] p_im_r;

    assign mul_a[0] = op_re_r;
    assign mul_b[0] = tw_r.re;
    assign mul_a[1] = op_im_r;
    assign mul_b[1] = tw_r.im;
    assign mul_a[2] = op_re_r;
    assign mul_b[2] = tw_r.im;
    assign mul_a[3] = op_im_r;
    assign mul_b[3] = tw_r.re;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) mul_valid_r <= '0;
      else mul_valid_r <= {mul_valid_r[1:0], op_valid_r};
    end

    // multiply the low and high parts of the level
    always_ff @(posedge i_clk) begin
      for (int m = 0; m < 4; m++) begin
        low_r[m]  <= $signed({1'b0, mul_a[m][LOW_W-1:0]}) * mul_b[m];
        high_r[m] <= $signed(mul_a[m][W-1:LOW_W]) * mul_b[m];
      end
    end

    // add the shifted partial products
    always_ff @(posedge i_clk) begin
      for (int m = 0; m < 4; m++) part_r[m] <= (MUL_W'(high_r[m]) <<< LOW_W) + MUL_W'(low_r[m]);
    end

    // form the complex product
    always_ff @(posedge i_clk) begin
      p_re_r <= P_W'(part_r[0]) - P_W'(part_r[1]);
      p_im_r <= P_W'(part_r[3]) + P_W'(part_r[2]);
    end

    assign prod_valid = mul_valid_r[2];
    assign prod_re    = p_re_r;
    assign prod_im    = p_im_r;
  end else begin : g_cmul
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
  end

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
