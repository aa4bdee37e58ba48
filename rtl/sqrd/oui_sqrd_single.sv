// One-stream QR of a tone

module oui_sqrd_single
  import oui_pkg::*;
  import oui_sqrd_pkg::*;
#(
    parameter int META_W = 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // tone in
    input  logic                                 i_valid,
    input  logic [                   META_W-1:0] i_meta,
    input  h_t   [                  NUM_ANT-1:0] i_h,
    // shared reciprocal square root
    output logic                                 o_rs_valid,
    output logic [                   RS_X_W-1:0] o_rs_x,
    output logic [META_W+$bits(h_t)*NUM_ANT-1:0] o_rs_tag,
    input  logic                                 i_rs_valid,
    input  logic [META_W+$bits(h_t)*NUM_ANT-1:0] i_rs_tag,
    input  logic [                   RS_M_W-1:0] i_rs_m,
    input  logic [                   RS_J_W-1:0] i_rs_j,
    input  logic [                   RS_Y_W-1:0] i_rs_y,
    // pass noise term
    input  logic [                   RS_Y_W-1:0] i_inv_m,
    // result
    output logic                                 o_valid,
    output logic [                   META_W-1:0] o_meta,
    output q_t   [                  NUM_ANT-1:0] o_q,
    output logic [                      R_W-1:0] o_r,
    output logic [                    SNR_W-1:0] o_snr
);

  localparam int SQUARE_W = 2 * H_W;
  localparam int NORM_STAGES = 4;
  localparam int Q_PRODUCT_W = H_W + RS_Y_W + 1;
  localparam int M_PRODUCT_W = RS_M_W + RS_Y_W;

  typedef h_t [NUM_ANT-1:0] h_column_t;
  typedef logic signed [Q_PRODUCT_W-1:0] q_product_t;
  typedef logic signed [Q_PRODUCT_W:0] q_biased_t;

  logic                                                     norm_valid;
  logic       [     META_W-1:0]                             norm_meta;
  h_column_t                                                norm_h;
  logic       [    NUM_ANT-1:0][         1:0][SQUARE_W-1:0] square_r;
  logic       [    NUM_ANT-1:0][  SQUARE_W:0]               antenna_r;
  logic       [            1:0][SQUARE_W+1:0]               half_r;
  logic       [     RS_X_W-1:0]                             n2_r;
  h_column_t                                                rs_h;
  logic       [     META_W-1:0]                             rs_meta;
  logic                                                     valid1;
  logic       [     META_W-1:0]                             meta1;
  logic       [     RS_J_W-1:0]                             j1;
  logic                                                     valid2;
  logic       [     META_W-1:0]                             meta2;
  logic       [     RS_J_W-1:0]                             j2;
  logic                                                     valid3;
  logic       [     META_W-1:0]                             meta3;
  q_product_t [    NUM_ANT-1:0][         1:0]               q_product_r;
  q_biased_t  [    NUM_ANT-1:0][         1:0]               q_biased_r;
  logic       [M_PRODUCT_W-1:0]                             m_y_r;
  logic       [  M_PRODUCT_W:0]                             r_biased_r;
  logic       [  M_PRODUCT_W:0]                             r_round;
  q_t         [    NUM_ANT-1:0]                             q3_r;
  logic       [        R_W-1:0]                             r3_r;

  // carry valid and side data through the norm
  oui_delay #(
      .WIDTH(META_W + $bits(h_column_t)),
      .DEPTH(NORM_STAGES)
  ) u_norm_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data ({i_meta, i_h}),
      .o_valid(norm_valid),
      .o_data ({norm_meta, norm_h})
  );

  // sum the squared column
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      square_r[a][0] <= SQUARE_W'(i_h[a].re * i_h[a].re);
      square_r[a][1] <= SQUARE_W'(i_h[a].im * i_h[a].im);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++)
    antenna_r[a] <= (SQUARE_W + 1)'(square_r[a][0]) + (SQUARE_W + 1)'(square_r[a][1]);
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_ANT / 2; h++) begin
      half_r[h] <= (SQUARE_W + 2)'(antenna_r[2*h]) + (SQUARE_W + 2)'(antenna_r[2*h+1]);
    end
  end

  always_ff @(posedge i_clk) n2_r <= RS_X_W'(half_r[0]) + RS_X_W'(half_r[1]);

  // ask for the reciprocal square root of max(n2, 1)
  assign o_rs_valid      = norm_valid;
  assign o_rs_x          = {n2_r[RS_X_W-1:1], n2_r[0] | (n2_r == '0)};
  assign o_rs_tag        = {norm_meta, norm_h};
  assign {rs_meta, rs_h} = i_rs_tag;

  // hold the tone and exponent for the answer
  oui_delay #(
      .WIDTH(META_W + RS_J_W),
      .DEPTH(1)
  ) u_answer1_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rs_valid),
      .i_data ({rs_meta, i_rs_j}),
      .o_valid(valid1),
      .o_data ({meta1, j1})
  );

  oui_delay #(
      .WIDTH(META_W + RS_J_W),
      .DEPTH(1)
  ) u_answer2_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid1),
      .i_data ({meta1, j1}),
      .o_valid(valid2),
      .o_data ({meta2, j2})
  );

  oui_delay #(
      .WIDTH(META_W),
      .DEPTH(1)
  ) u_answer3_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid2),
      .i_data (meta2),
      .o_valid(valid3),
      .o_data (meta3)
  );

  // scale the column and the norm in stage 1
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      q_product_r[a][0] <= Q_PRODUCT_W'(rs_h[a].re) * $signed(Q_PRODUCT_W'(i_rs_y));
      q_product_r[a][1] <= Q_PRODUCT_W'(rs_h[a].im) * $signed(Q_PRODUCT_W'(i_rs_y));
    end
    m_y_r <= M_PRODUCT_W'(i_rs_m) * M_PRODUCT_W'(i_rs_y);
  end

  // add the rounding biases of q (Q1.14) and r (an integer) in stage 2
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int c = 0; c < 2; c++)
      q_biased_r[a][c] <= (Q_PRODUCT_W + 1)'(q_product_r[a][c]) + ((Q_PRODUCT_W + 1)'(1) <<< j1);
    end
    r_biased_r <= (M_PRODUCT_W + 1)'(m_y_r) + ((M_PRODUCT_W + 1)'(1) << (28 - int'(j1)));
  end

  // shift and clamp q and r in stage 3
  assign r_round = r_biased_r >> (29 - int'(j2));

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      q3_r[a].re <= sat_q(q_biased_r[a][0], j2);
      q3_r[a].im <= sat_q(q_biased_r[a][1], j2);
    end
    if (r_round == '0) r3_r <= R_W'(1);
    else if (r_round > (M_PRODUCT_W + 1)'({R_W{1'b1}})) r3_r <= {R_W{1'b1}};
    else r3_r <= R_W'(r_round);
  end

  // form the LLR weight r / sigma^2 in stages 4 to 6
  oui_sqrd_snr u_snr (
      .i_clk   (i_clk),
      .i_r_diag(r3_r),
      .i_inv_m (i_inv_m),
      .o_snr   (o_snr)
  );

  // align q and r with the weight
  oui_delay #(
      .WIDTH(META_W + $bits(q_t) * NUM_ANT + R_W),
      .DEPTH(3)
  ) u_out_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid3),
      .i_data ({meta3, q3_r, r3_r}),
      .o_valid(o_valid),
      .o_data ({o_meta, o_q, o_r})
  );

  // round q by j + 1 and saturate to Q_W bits
  function automatic logic signed [Q_W-1:0] sat_q(logic signed [Q_PRODUCT_W:0] biased,
                                                  logic [RS_J_W-1:0] j);
    logic signed [Q_PRODUCT_W:0] rounded;
    rounded = biased >>> (int'(j) + 1);
    if (rounded > (Q_PRODUCT_W + 1)'((1 <<< (Q_W - 1)) - 1)) return Q_W'((1 <<< (Q_W - 1)) - 1);
    if (rounded < -(Q_PRODUCT_W + 1)'(1 <<< (Q_W - 1))) return Q_W'(-(1 <<< (Q_W - 1)));
    return Q_W'(rounded);
  endfunction

`ifndef SYNTHESIS
  // every tone comes back from the shared unit in order
  a_rsqrt_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rs_valid |-> ##(RS_LAT) i_rs_valid);
`endif

endmodule
