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
    input  logic        [MAX_STREAMS-1:0] i_negate,
    output logic                          o_valid,
    output logic signed [      ACC_W-1:0] o_re,
    output logic signed [      ACC_W-1:0] o_im
);

  localparam int PAIRS = MAX_STREAMS / 2;
  localparam int EXPECTED_LATENCY = 3;
  localparam int MULTIPLY_LATENCY = 3;
  localparam int LOW_W = 16;
  localparam int HIGH_W = X_W - LOW_W;
  localparam int LOW_PRODUCT_W = Y_W + LOW_W + 1;
  localparam int HIGH_PRODUCT_W = Y_W + HIGH_W;
  localparam int FULL_PRODUCT_W = Y_W + X_W;

  h_t          [     MAX_STREAMS-1:0] selected_h_r;
  logic        [     MAX_STREAMS-1:0] selected_negate_r;

  logic signed [          PAIR_W-1:0] pair_re_r         [PAIRS];
  logic signed [          PAIR_W-1:0] pair_im_r         [PAIRS];

  logic signed [             X_W-1:0] expected_re_r;
  logic signed [             X_W-1:0] expected_im_r;

  logic signed [             Y_W-1:0] multiplicand      [    4];
  logic signed [             X_W-1:0] multiplier        [    4];
  logic signed [   LOW_PRODUCT_W-1:0] low_product_r     [    4];
  logic signed [  HIGH_PRODUCT_W-1:0] high_product_r    [    4];
  logic signed [  FULL_PRODUCT_W-1:0] product_r         [    4];
  logic        [MULTIPLY_LATENCY-1:0] multiply_valid_r;
  logic signed [          PROD_W-1:0] product_re_r;
  logic signed [          PROD_W-1:0] product_im_r;
  logic                               product_valid;
  logic                               product_first;
  logic                               product_last;
  logic                               product_negate;
  logic                               expected_valid;
  tone_t                              expected_y;

  logic                               done_r;
  logic                               open_r;
  logic signed [           ACC_W-1:0] sum_re_r;
  logic signed [           ACC_W-1:0] sum_im_r;
  logic signed [           ACC_W-1:0] sum_re_base;
  logic signed [           ACC_W-1:0] sum_im_base;

  // carry the received pilot until the expected one is formed
  oui_delay #(
      .WIDTH($bits(tone_t)),
      .DEPTH(EXPECTED_LATENCY)
  ) u_pilot_delay (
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
      .DEPTH(EXPECTED_LATENCY + MULTIPLY_LATENCY)
  ) u_mark_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data ({i_first, i_last, i_negate[0]}),
      .o_valid(),
      .o_data ({product_first, product_last, product_negate})
  );

  // advance the valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      multiply_valid_r <= '0;
      done_r           <= 1'b0;
    end else begin
      multiply_valid_r <= {multiply_valid_r[MULTIPLY_LATENCY-2:0], expected_valid};
      done_r           <= product_valid && product_last;
    end
  end

  // register the selected pilot
  always_ff @(posedge i_clk) begin
    selected_h_r <= i_h;
    selected_negate_r <= i_negate;
  end

  // add the streams in pairs, sign relative to the first of each pair
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      if (selected_negate_r[2*p] ^ selected_negate_r[2*p+1]) begin
        pair_re_r[p] <= PAIR_W'(selected_h_r[2*p].re) - PAIR_W'(selected_h_r[2*p+1].re);
        pair_im_r[p] <= PAIR_W'(selected_h_r[2*p].im) - PAIR_W'(selected_h_r[2*p+1].im);
      end else begin
        pair_re_r[p] <= PAIR_W'(selected_h_r[2*p].re) + PAIR_W'(selected_h_r[2*p+1].re);
        pair_im_r[p] <= PAIR_W'(selected_h_r[2*p].im) + PAIR_W'(selected_h_r[2*p+1].im);
      end
    end
  end

  // combine the pairs into the expected pilot, up to the sign of stream 0
  if (PAIRS == 1) begin : g_one_pair
    always_ff @(posedge i_clk) begin
      expected_re_r <= X_W'(pair_re_r[0]);
      expected_im_r <= X_W'(pair_im_r[0]);
    end
  end else begin : g_two_pairs
    logic pair_flip_r;

    always_ff @(posedge i_clk) begin
      pair_flip_r <= selected_negate_r[0] ^ selected_negate_r[2];
      if (pair_flip_r) begin
        expected_re_r <= X_W'(pair_re_r[0]) - X_W'(pair_re_r[1]);
        expected_im_r <= X_W'(pair_im_r[0]) - X_W'(pair_im_r[1]);
      end else begin
        expected_re_r <= X_W'(pair_re_r[0]) + X_W'(pair_re_r[1]);
        expected_im_r <= X_W'(pair_im_r[0]) + X_W'(pair_im_r[1]);
      end
    end
  end

  // multiply the received pilot by the conjugate of the expected one, in three stages
  assign multiplicand[0] = expected_y.re;
  assign multiplier[0]   = expected_re_r;
  assign multiplicand[1] = expected_y.im;
  assign multiplier[1]   = expected_im_r;
  assign multiplicand[2] = expected_y.re;
  assign multiplier[2]   = expected_im_r;
  assign multiplicand[3] = expected_y.im;
  assign multiplier[3]   = expected_re_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 4; m++) begin
      low_product_r[m]  <= multiplicand[m] * $signed({1'b0, multiplier[m][LOW_W-1:0]});
      high_product_r[m] <= multiplicand[m] * $signed(multiplier[m][X_W-1:LOW_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 4; m++) begin
      product_r[m] <= (FULL_PRODUCT_W'(high_product_r[m]) <<< LOW_W)
                    + FULL_PRODUCT_W'(low_product_r[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    product_re_r <= PROD_W'(product_r[0]) + PROD_W'(product_r[1]);
    product_im_r <= PROD_W'(product_r[3]) - PROD_W'(product_r[2]);
  end

  assign product_valid = multiply_valid_r[MULTIPLY_LATENCY-1];

  // accumulate, restarting at the first term of a pilot
  assign sum_re_base   = product_first ? '0 : sum_re_r;
  assign sum_im_base   = product_first ? '0 : sum_im_r;

  // Reset the sums even though the first term never reads them. A mapped adder need not mask
  // every old sum bit with the first mark, so an unknown sum would leak into gate-level runs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
    end else if (product_valid) begin
      if (product_negate) begin
        sum_re_r <= sum_re_base - ACC_W'(product_re_r);
        sum_im_r <= sum_im_base - ACC_W'(product_im_r);
      end else begin
        sum_re_r <= sum_re_base + ACC_W'(product_re_r);
        sum_im_r <= sum_im_base + ACC_W'(product_im_r);
      end
    end
  end

  assign o_valid = done_r;
  assign o_re    = sum_re_r;
  assign o_im    = sum_im_r;

`ifndef SYNTHESIS
  // a pilot opens with its first term and closes with its last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else if (product_valid) open_r <= !product_last;
  end

  a_term_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_valid |-> (product_first == !open_r));
`endif

endmodule
