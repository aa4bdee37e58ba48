// Row of Q1^H y

module oui_det_row
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic                       i_lead,
    input  logic        [STREAM_W-1:0] i_row,
    input  logic        [   NSS_W-1:0] i_nss_m1,
    input  mod_e                       i_modu,
    input  tone_word_t                 i_tone,
    input  qr_word_t                   i_qr,
    output logic                       o_valid,
    output logic signed [     Z_W-1:0] o_z_re,
    output logic signed [     Z_W-1:0] o_z_im,
    output logic        [     D_W-1:0] o_d,
    output logic        [     C_W-1:0] o_c,
    output det_coefs_t                 o_coefficients,
    output logic        [STREAM_W-1:0] o_stream
);

  localparam int LEVEL_PRODUCT_W = R_W + AQ_W;
  localparam int WEIGHT_PRODUCT_W = SNR_W + AQ_W;
  localparam int LEVEL_MULTIPLY_W = LEVEL_PRODUCT_W + 2;
  localparam logic signed [SUM_W-1:0] Z_MAX = SUM_W'((1 << (Z_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] Z_MIN = -SUM_W'(1 << (Z_W - 1));

  logic        [                 5:0] valid_r;

  // registered tone and QR word, held for the rows of a tone
  tone_word_t                         tone_r;
  qr_word_t                           qr_r;
  logic        [        STREAM_W-1:0] row_r;

  // combining
  logic                               product_valid         [    NUM_ANT];
  logic signed [          CMUL_W-1:0] product_re            [    NUM_ANT];
  logic signed [          CMUL_W-1:0] product_im            [    NUM_ANT];
  logic signed [          PAIR_W-1:0] pair_re_r             [          2];
  logic signed [          PAIR_W-1:0] pair_im_r             [          2];
  logic signed [           SUM_W-1:0] sum_re_r;
  logic signed [           SUM_W-1:0] sum_im_r;
  logic signed [           SUM_W-1:0] rounded_re;
  logic signed [           SUM_W-1:0] rounded_im;
  logic signed [             Z_W-1:0] z_re_r;
  logic signed [             Z_W-1:0] z_im_r;

  // level spacing and weight
  logic signed [LEVEL_MULTIPLY_W-1:0] level_product;
  logic        [WEIGHT_PRODUCT_W-1:0] weight_product_r;
  logic        [WEIGHT_PRODUCT_W-1:0] weight_product_rr;
  logic        [             D_W-1:0] d_r;
  logic        [             C_W-1:0] c_r;
  logic        [             D_W-1:0] d_out;
  logic        [             C_W-1:0] c_out;
  logic        [             R_W-1:0] gain;
  r_t          [     MAX_STREAMS-1:1] coefficient_source;
  logic signed [     COEF_PROD_W-1:0] coefficient_product_re[MAX_STREAMS];
  logic signed [     COEF_PROD_W-1:0] coefficient_product_im[MAX_STREAMS];
  det_coefs_t                         coefficients_r;
  det_coefs_t                         coefficients_out;
  logic        [        STREAM_W-1:0] stream_out;

  // advance the valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[4:0], i_valid};
  end

  // register the words, loading them on the first row of a tone
  always_ff @(posedge i_clk) begin
    if (i_valid && i_lead) begin
      tone_r <= i_tone;
      qr_r   <= i_qr;
    end
    row_r <= i_row;
  end

  // multiply each antenna by the conjugate Q entry of the row
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_antenna
    oui_cmul #(
        .A_W(Y_W),
        .B_W(Q_W)
    ) u_cmul (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_r[0]),
        .i_a_re  (tone_r[a].re),
        .i_a_im  (tone_r[a].im),
        .i_b_re  (qr_r.q[row_r][a].re),
        .i_b_im  (qr_r.q[row_r][a].im),
        .i_conj_b(1'b1),
        .o_valid (product_valid[a]),
        .o_p_re  (product_re[a]),
        .o_p_im  (product_im[a])
    );
  end

  // sum the antennas
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      pair_re_r[p] <= PAIR_W'(product_re[2*p]) + PAIR_W'(product_re[2*p+1]);
      pair_im_r[p] <= PAIR_W'(product_im[2*p]) + PAIR_W'(product_im[2*p+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_re_r <= SUM_W'(pair_re_r[0]) + SUM_W'(pair_re_r[1]);
    sum_im_r <= SUM_W'(pair_im_r[0]) + SUM_W'(pair_im_r[1]);
  end

  // round away the Q fraction and saturate
  assign rounded_re = (sum_re_r + SUM_W'(1 << (Q_FRAC - 1))) >>> Q_FRAC;
  assign rounded_im = (sum_im_r + SUM_W'(1 << (Q_FRAC - 1))) >>> Q_FRAC;

  always_ff @(posedge i_clk) begin
    if (rounded_re > Z_MAX) z_re_r <= Z_W'(Z_MAX);
    else if (rounded_re < Z_MIN) z_re_r <= Z_W'(Z_MIN);
    else z_re_r <= Z_W'(rounded_re);
    if (rounded_im > Z_MAX) z_im_r <= Z_W'(Z_MAX);
    else if (rounded_im < Z_MIN) z_im_r <= Z_W'(Z_MIN);
    else z_im_r <= Z_W'(rounded_im);
  end

  // pick the gain of the layer, bias-removed when the decomposition is regularized
  assign gain = (i_nss_m1 == '0) ? qr_r.r_diag[0] : qr_r.r_gain[row_r];

  // pick the entries of R above the layer
  always_comb begin
    for (int j = 1; j < MAX_STREAMS; j++) begin
      coefficient_source[j] = '0;
      for (int i = 0; i < j; i++) begin
        if ((int'(row_r) == i) && (j <= int'(i_nss_m1)))
          coefficient_source[j] = qr_r.r_off[pair_index(i, j)];
      end
    end
  end

  // scale the gain and the entries by the level scale over two stages
  oui_det_wide_mul #(
      .A_W(R_W + 1),
      .B_W(AQ_W + 1)
  ) u_level_multiply (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, gain})),
      .i_b  ($signed({1'b0, level_scale(i_modu)})),
      .o_p  (level_product)
  );

  for (genvar j = 1; j < MAX_STREAMS; j++) begin : g_coefficient
    oui_det_wide_mul #(
        .A_W(R_W),
        .B_W(AQ_W + 1)
    ) u_re_multiply (
        .i_clk(i_clk),
        .i_a  (coefficient_source[j].re),
        .i_b  ($signed({1'b0, level_scale(i_modu)})),
        .o_p  (coefficient_product_re[j])
    );

    oui_det_wide_mul #(
        .A_W(R_W),
        .B_W(AQ_W + 1)
    ) u_im_multiply (
        .i_clk(i_clk),
        .i_a  (coefficient_source[j].im),
        .i_b  ($signed({1'b0, level_scale(i_modu)})),
        .o_p  (coefficient_product_im[j])
    );
  end

  // scale the weight, then wait for the wide products
  always_ff @(posedge i_clk) begin
    weight_product_r  <= qr_r.snr[row_r] * level_scale(i_modu);
    weight_product_rr <= weight_product_r;
  end

  // round the scaled values
  always_ff @(posedge i_clk) begin
    d_r <= D_W'((LEVEL_PRODUCT_W'(level_product) + LEVEL_PRODUCT_W'(1 << (AQ_FRAC - 1)))
                >> AQ_FRAC);
    c_r <= C_W'((weight_product_rr + WEIGHT_PRODUCT_W'(1 << (AQ_FRAC - 1))) >> AQ_FRAC);
    for (int j = 1; j < MAX_STREAMS; j++) begin
      coefficients_r[j].re <= COEF_W'((coefficient_product_re[j]
                                       + COEF_PROD_W'(1 << (AQ_FRAC - 1))) >>> AQ_FRAC);
      coefficients_r[j].im <= COEF_W'((coefficient_product_im[j]
                                       + COEF_PROD_W'(1 << (AQ_FRAC - 1))) >>> AQ_FRAC);
    end
  end

  // the level product is never negative
  logic unused_level_sign;
  assign unused_level_sign = ^level_product[LEVEL_MULTIPLY_W-1:LEVEL_PRODUCT_W];

  // hold d and c until z is ready
  oui_delay #(
      .WIDTH(D_W + C_W + $bits(det_coefs_t)),
      .DEPTH(2)
  ) u_level_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data ({d_r, c_r, coefficients_r}),
      .o_valid(),
      .o_data ({d_out, c_out, coefficients_out})
  );

  // carry the stream of the layer alongside z
  oui_delay #(
      .WIDTH(STREAM_W),
      .DEPTH(ROW_LAT - 1)
  ) u_stream_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (qr_r.order[row_r]),
      .o_valid(),
      .o_data (stream_out)
  );

  assign o_valid        = valid_r[5];
  assign o_z_re         = z_re_r;
  assign o_z_im         = z_im_r;
  assign o_d            = d_out;
  assign o_c            = c_out;
  assign o_coefficients = coefficients_out;
  assign o_stream       = stream_out;

`ifndef SYNTHESIS
  // the four multipliers run in step
  a_multiply_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) product_valid[0] == valid_r[2]);
`endif

endmodule
