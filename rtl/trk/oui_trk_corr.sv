// Pilot correlation

module oui_trk_corr
  import oui_pkg::*;
  import oui_trk_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_first,
    input  logic                          i_last,
    input  tone_t                         i_y,
    input  h_t          [MAX_STREAMS-1:0] i_h,
    input  logic        [MAX_STREAMS-1:0] i_neg,
    output logic                          o_valid,
    output logic signed [      ACC_W-1:0] o_re,
    output logic signed [      ACC_W-1:0] o_im
);

  localparam int PAIRS = MAX_STREAMS / 2;
  localparam int EXPECTED_LAT = 3;
  localparam int CMUL_LAT = 3;
  localparam int LOW_W = 16;
  localparam int HIGH_W = X_W - LOW_W;
  localparam int LOW_MUL_W = Y_W + LOW_W + 1;
  localparam int HIGH_MUL_W = Y_W + HIGH_W;
  localparam int MUL_W = Y_W + X_W;

  h_t          [MAX_STREAMS-1:0] sel_h_r;
  logic        [MAX_STREAMS-1:0] sel_neg_r;

  logic signed [     PAIR_W-1:0] pair_re_r      [PAIRS];
  logic signed [     PAIR_W-1:0] pair_im_r      [PAIRS];

  logic signed [        X_W-1:0] exp_re_r;
  logic signed [        X_W-1:0] exp_im_r;

  logic signed [        Y_W-1:0] mul_a          [    4];
  logic signed [        X_W-1:0] mul_b          [    4];
  logic signed [  LOW_MUL_W-1:0] low_r          [    4];
  logic signed [ HIGH_MUL_W-1:0] high_r         [    4];
  logic signed [      MUL_W-1:0] product_r      [    4];
  logic        [   CMUL_LAT-1:0] mul_valid_r;
  logic signed [     PROD_W-1:0] mul_re_r;
  logic signed [     PROD_W-1:0] mul_im_r;
  logic                          mul_valid;
  logic                          mul_first;
  logic                          mul_last;
  logic                          mul_neg;
  logic                          expected_valid;
  tone_t                         expected_y;

  logic                          done_r;
  logic                          open_r;
  logic signed [      ACC_W-1:0] acc_re_r;
  logic signed [      ACC_W-1:0] acc_im_r;
  logic signed [      ACC_W-1:0] acc_re_base;
  logic signed [      ACC_W-1:0] acc_im_base;

  // carry the received pilot until the expected one is formed
  oui_delay #(
      .WIDTH($bits(tone_t)),
      .DEPTH(EXPECTED_LAT)
  ) u_y_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (i_y),
      .o_valid(expected_valid),
      .o_data (expected_y)
  );

  // carry the term marks and the sign of stream 0 to the accumulator
  oui_delay #(
      .WIDTH(3),
      .DEPTH(EXPECTED_LAT + CMUL_LAT)
  ) u_mark_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data ({i_first, i_last, i_neg[0]}),
      .o_valid(),
      .o_data ({mul_first, mul_last, mul_neg})
  );

  // advance the valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= '0;
      done_r      <= 1'b0;
    end else begin
      mul_valid_r <= {mul_valid_r[CMUL_LAT-2:0], expected_valid};
      done_r      <= mul_valid && mul_last;
    end
  end

  // register the selected pilot
  always_ff @(posedge i_clk) begin
    sel_h_r   <= i_h;
    sel_neg_r <= i_neg;
  end

  // add the streams in pairs, sign relative to the first of each pair
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (sel_neg_r[2*p] ^ sel_neg_r[2*p+1]) begin
        pair_re_r[p] <= PAIR_W'(sel_h_r[2*p].re) - PAIR_W'(sel_h_r[2*p+1].re);
        pair_im_r[p] <= PAIR_W'(sel_h_r[2*p].im) - PAIR_W'(sel_h_r[2*p+1].im);
      end else begin
        pair_re_r[p] <= PAIR_W'(sel_h_r[2*p].re) + PAIR_W'(sel_h_r[2*p+1].re);
        pair_im_r[p] <= PAIR_W'(sel_h_r[2*p].im) + PAIR_W'(sel_h_r[2*p+1].im);
      end
    end
  end

  // combine the pairs into the expected pilot, up to the sign of stream 0
  if (PAIRS == 1) begin : g_one_pair
    always_ff @(posedge i_clk) begin
      exp_re_r <= X_W'(pair_re_r[0]);
      exp_im_r <= X_W'(pair_im_r[0]);
    end
  end else begin : g_two_pairs
    logic pair_flip_r;

    always_ff @(posedge i_clk) begin
      pair_flip_r <= sel_neg_r[0] ^ sel_neg_r[2];
      if (pair_flip_r) begin
        exp_re_r <= X_W'(pair_re_r[0]) - X_W'(pair_re_r[1]);
        exp_im_r <= X_W'(pair_im_r[0]) - X_W'(pair_im_r[1]);
      end else begin
        exp_re_r <= X_W'(pair_re_r[0]) + X_W'(pair_re_r[1]);
        exp_im_r <= X_W'(pair_im_r[0]) + X_W'(pair_im_r[1]);
      end
    end
  end

  // multiply the received pilot by the conjugate of the expected one, in three stages
  assign mul_a[0] = expected_y.re;
  assign mul_b[0] = exp_re_r;
  assign mul_a[1] = expected_y.im;
  assign mul_b[1] = exp_im_r;
  assign mul_a[2] = expected_y.re;
  assign mul_b[2] = exp_im_r;
  assign mul_a[3] = expected_y.im;
  assign mul_b[3] = exp_re_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 4; m++) begin
      low_r[m]  <= mul_a[m] * $signed({1'b0, mul_b[m][LOW_W-1:0]});
      high_r[m] <= mul_a[m] * $signed(mul_b[m][X_W-1:LOW_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 4; m++) product_r[m] <= (MUL_W'(high_r[m]) <<< LOW_W) + MUL_W'(low_r[m]);
  end

  always_ff @(posedge i_clk) begin
    mul_re_r <= PROD_W'(product_r[0]) + PROD_W'(product_r[1]);
    mul_im_r <= PROD_W'(product_r[3]) - PROD_W'(product_r[2]);
  end

  assign mul_valid   = mul_valid_r[CMUL_LAT-1];

  // accumulate, restarting at the first term of a pilot
  assign acc_re_base = mul_first ? '0 : acc_re_r;
  assign acc_im_base = mul_first ? '0 : acc_im_r;

  always_ff @(posedge i_clk) begin
    if (mul_valid) begin
      if (mul_neg) begin
        acc_re_r <= acc_re_base - ACC_W'(mul_re_r);
        acc_im_r <= acc_im_base - ACC_W'(mul_im_r);
      end else begin
        acc_re_r <= acc_re_base + ACC_W'(mul_re_r);
        acc_im_r <= acc_im_base + ACC_W'(mul_im_r);
      end
    end
  end

  assign o_valid = done_r;
  assign o_re    = acc_re_r;
  assign o_im    = acc_im_r;

`ifndef SYNTHESIS
  // a pilot opens with its first term and closes with its last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else if (mul_valid) open_r <= !mul_last;
  end

  a_term_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid |-> (mul_first == !open_r));
`endif

endmodule
