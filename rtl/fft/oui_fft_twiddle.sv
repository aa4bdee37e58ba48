// FFT twiddle multiplier

module oui_fft_twiddle
  import oui_pkg::*;
  import oui_fft_pkg::*;
  import oui_fft_twiddle_pkg::*;
#(
    parameter  int STAGE   = 2,
    localparam int LEVEL_W = level_w(STAGE)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [LEVEL_W-1:0] i_re,
    input  logic signed [LEVEL_W-1:0] i_im,
    output logic                      o_valid,
    output logic signed [LEVEL_W-1:0] o_re,
    output logic signed [LEVEL_W-1:0] o_im
);

  localparam int PRODUCT_W = LEVEL_W + TW_W + 1;
  localparam int LOW_W = 16;
  localparam int M_LOG2 = FRAME_W - STAGE;
  localparam int N3_W = M_LOG2 - 2;
  localparam int INDEX_W = BIN_W;
  localparam int INDEX_SHIFT = BIN_W - M_LOG2;
  localparam int QUADRANT_W = 2;
  localparam int OFFSET_W = INDEX_W - QUADRANT_W;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(2 ** (TW_FRAC - 1));
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = {1'b0, {(LEVEL_W - 1) {1'b1}}};
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_W - 1) {1'b0}}};

  // twiddle index
  logic        [   FRAME_W-1:0] position_r;
  logic        [     BIN_W-1:0] q;
  logic        [      N3_W-1:0] n3;
  logic        [           1:0] k;
  logic        [   INDEX_W-1:0] index;
  logic        [QUADRANT_W-1:0] quadrant;
  tw_t                          quarter;
  tw_t                          twiddle;

  // operand register
  logic                         operand_valid_r;
  logic signed [   LEVEL_W-1:0] operand_re_r;
  logic signed [   LEVEL_W-1:0] operand_im_r;
  tw_t                          twiddle_r;

  // product and rounding
  logic                         product_valid;
  logic signed [ PRODUCT_W-1:0] product_re;
  logic signed [ PRODUCT_W-1:0] product_im;
  logic signed [ PRODUCT_W-1:0] rounded_re;
  logic signed [ PRODUCT_W-1:0] rounded_im;
  logic                         valid_r;
  logic signed [   LEVEL_W-1:0] out_re_r;
  logic signed [   LEVEL_W-1:0] out_im_r;

  // split the position into n3 and k1 + 2 k2
  assign q = position_r[FRAME_W-1:ANT_W];
  assign n3 = q[N3_W-1:0];
  assign k = {q[N3_W], q[N3_W+1]};
  assign index    = INDEX_W'(((k[0] ? INDEX_W'(n3) : '0) + (k[1] ? INDEX_W'({n3, 1'b0}) : '0))
                             << INDEX_SHIFT);
  assign quadrant = index[INDEX_W-1:OFFSET_W];
  assign quarter = tw_quarter(index[OFFSET_W-1:0]);

  // rotate the quarter table into its quadrant, indices stop at 93 in the first three
  always_comb begin
    case (quadrant)
      2'd0: twiddle = quarter;
      2'd1: twiddle = '{re: quarter.im, im: -quarter.re};
      default: twiddle = '{re: -quarter.re, im: -quarter.im};
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r      <= FRAME_W'(stage_pos_init(STAGE + 1));
      operand_valid_r <= 1'b0;
      valid_r         <= 1'b0;
    end else begin
      if (i_valid) position_r <= position_r + 1'b1;
      operand_valid_r <= i_valid;
      valid_r    <= product_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    operand_re_r <= i_re;
    operand_im_r <= i_im;
    twiddle_r    <= twiddle;
  end

  // a product wider than 16 x 16 bits is split at bit 16 of the level and takes one more stage
  if (LEVEL_W > LOW_W) begin : g_split
    localparam int HIGH_W = LEVEL_W - LOW_W;
    localparam int LOW_PRODUCT_W = LOW_W + TW_W + 1;
    localparam int HIGH_PRODUCT_W = HIGH_W + TW_W;
    localparam int FULL_PRODUCT_W = LEVEL_W + TW_W;

    logic        [               2:0] multiply_valid_r;
    logic signed [       LEVEL_W-1:0] multiplicand     [4];
    logic signed [          TW_W-1:0] multiplier       [4];
    logic signed [ LOW_PRODUCT_W-1:0] low_product_r    [4];
    logic signed [HIGH_PRODUCT_W-1:0] high_product_r   [4];
    logic signed [FULL_PRODUCT_W-1:0] partial_r        [4];
    logic signed [     PRODUCT_W-1:0] product_re_r;
    logic signed [     PRODUCT_W-1:0] product_im_r;

    assign multiplicand[0] = operand_re_r;
    assign multiplier[0]   = twiddle_r.re;
    assign multiplicand[1] = operand_im_r;
    assign multiplier[1]   = twiddle_r.im;
    assign multiplicand[2] = operand_re_r;
    assign multiplier[2]   = twiddle_r.im;
    assign multiplicand[3] = operand_im_r;
    assign multiplier[3]   = twiddle_r.re;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) multiply_valid_r <= '0;
      else multiply_valid_r <= {multiply_valid_r[1:0], operand_valid_r};
    end

    // multiply the low and high parts of the level
    always_ff @(posedge i_clk) begin
      for (int m = 0; m < 4; m++) begin
        low_product_r[m]  <= $signed({1'b0, multiplicand[m][LOW_W-1:0]}) * multiplier[m];
        high_product_r[m] <= $signed(multiplicand[m][LEVEL_W-1:LOW_W]) * multiplier[m];
      end
    end

    // add the shifted partial products
    always_ff @(posedge i_clk) begin
      for (int m = 0; m < 4; m++) begin
        partial_r[m] <= (FULL_PRODUCT_W'(high_product_r[m]) <<< LOW_W)
                      + FULL_PRODUCT_W'(low_product_r[m]);
      end
    end

    // form the complex product
    always_ff @(posedge i_clk) begin
      product_re_r <= PRODUCT_W'(partial_r[0]) - PRODUCT_W'(partial_r[1]);
      product_im_r <= PRODUCT_W'(partial_r[3]) + PRODUCT_W'(partial_r[2]);
    end

    assign product_valid = multiply_valid_r[2];
    assign product_re    = product_re_r;
    assign product_im    = product_im_r;
  end else begin : g_complex_multiply
    oui_cmul #(
        .A_W(LEVEL_W),
        .B_W(TW_W)
    ) u_cmul (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (operand_valid_r),
        .i_a_re  (operand_re_r),
        .i_a_im  (operand_im_r),
        .i_b_re  (twiddle_r.re),
        .i_b_im  (twiddle_r.im),
        .i_conj_b(1'b0),
        .o_valid (product_valid),
        .o_p_re  (product_re),
        .o_p_im  (product_im)
    );
  end

  // round, shift and saturate, a clamp that the level widths keep idle for 12-bit input
  assign rounded_re = (product_re + ROUND_HALF) >>> TW_FRAC;
  assign rounded_im = (product_im + ROUND_HALF) >>> TW_FRAC;

  always_ff @(posedge i_clk) begin
    out_re_r <= (rounded_re > PRODUCT_W'(LEVEL_MAX)) ? LEVEL_MAX
              : (rounded_re < PRODUCT_W'(LEVEL_MIN)) ? LEVEL_MIN : LEVEL_W'(rounded_re);
    out_im_r <= (rounded_im > PRODUCT_W'(LEVEL_MAX)) ? LEVEL_MAX
              : (rounded_im < PRODUCT_W'(LEVEL_MIN)) ? LEVEL_MIN : LEVEL_W'(rounded_im);
  end

  assign o_valid = valid_r;
  assign o_re    = out_re_r;
  assign o_im    = out_im_r;

`ifndef SYNTHESIS
  // twiddle indices stay in the first three quadrants
  a_twiddle_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (quadrant != 2'd3));
`endif

endmodule
