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

  localparam int SQ_W = 2 * H_W;
  localparam int NORM_STAGES = 4;
  localparam int QP_W = H_W + RS_Y_W + 1;
  localparam int MY_W = RS_M_W + RS_Y_W;
  localparam int SNRP_W = R_W + RS_Y_W;

  typedef h_t [NUM_ANT-1:0] h_ant_t;

  logic                                          valid_r   [1:NORM_STAGES];
  logic        [ META_W-1:0]                     meta_r    [1:NORM_STAGES];
  h_ant_t                                        h_r       [1:NORM_STAGES];
  logic        [NUM_ANT-1:0][     1:0][SQ_W-1:0] sq_r;
  logic        [NUM_ANT-1:0][  SQ_W:0]           ant_r;
  logic        [        1:0][SQ_W+1:0]           half_r;
  logic        [ RS_X_W-1:0]                     n2_r;
  logic                                          b_valid_r [          1:4];
  logic        [ META_W-1:0]                     b_meta_r  [          1:4];
  h_ant_t                                        rs_h;
  logic        [ META_W-1:0]                     rs_meta;
  logic signed [NUM_ANT-1:0][     1:0][QP_W-1:0] qp_r;
  logic        [   MY_W-1:0]                     my_r;
  logic        [ RS_J_W-1:0]                     j_r;
  q_t          [NUM_ANT-1:0]                     q_r       [          2:4];
  logic        [    R_W-1:0]                     r_r       [          2:4];
  logic        [ SNRP_W-1:0]                     snrp_r;
  logic        [  SNR_W-1:0]                     snr_r;
  logic        [     MY_W:0]                     r_round;
  logic        [   SNRP_W:0]                     snr_round;

  // valid and side data through the norm
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= NORM_STAGES; i++) valid_r[i] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid;
      for (int i = 2; i <= NORM_STAGES; i++) valid_r[i] <= valid_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[1] <= i_meta;
    h_r[1]    <= i_h;
    for (int i = 2; i <= NORM_STAGES; i++) begin
      meta_r[i] <= meta_r[i-1];
      h_r[i]    <= h_r[i-1];
    end
  end

  // squared norm of the column
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      sq_r[a][0] <= SQ_W'(i_h[a].re * i_h[a].re);
      sq_r[a][1] <= SQ_W'(i_h[a].im * i_h[a].im);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) ant_r[a] <= (SQ_W + 1)'(sq_r[a][0]) + (SQ_W + 1)'(sq_r[a][1]);
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_ANT / 2; h++) begin
      half_r[h] <= (SQ_W + 2)'(ant_r[2*h]) + (SQ_W + 2)'(ant_r[2*h+1]);
    end
  end

  always_ff @(posedge i_clk) n2_r <= RS_X_W'(half_r[0]) + RS_X_W'(half_r[1]);

  // reciprocal square root of max(n2, 1)
  assign o_rs_valid      = valid_r[NORM_STAGES];
  assign o_rs_x          = {n2_r[RS_X_W-1:1], n2_r[0] | (n2_r == '0)};
  assign o_rs_tag        = {meta_r[NORM_STAGES], h_r[NORM_STAGES]};
  assign {rs_meta, rs_h} = i_rs_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 1; i <= 4; i++) b_valid_r[i] <= 1'b0;
    end else begin
      b_valid_r[1] <= i_rs_valid;
      for (int i = 2; i <= 4; i++) b_valid_r[i] <= b_valid_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    b_meta_r[1] <= rs_meta;
    for (int i = 2; i <= 4; i++) b_meta_r[i] <= b_meta_r[i-1];
  end

  // scale the column and the norm
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      qp_r[a][0] <= QP_W'(rs_h[a].re) * $signed(QP_W'(i_rs_y));
      qp_r[a][1] <= QP_W'(rs_h[a].im) * $signed(QP_W'(i_rs_y));
    end
    my_r <= MY_W'(i_rs_m) * MY_W'(i_rs_y);
    j_r  <= i_rs_j;
  end

  // round q to Q1.14 and r to an integer
  assign r_round = ((MY_W + 1)'(my_r) + ((MY_W + 1)'(1) << (28 - int'(j_r)))) >> (29 - int'(j_r));

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      q_r[2][a].re <= sat_q(qp_r[a][0], j_r);
      q_r[2][a].im <= sat_q(qp_r[a][1], j_r);
    end
    if (r_round == '0) r_r[2] <= R_W'(1);
    else if (r_round > (MY_W + 1)'({R_W{1'b1}})) r_r[2] <= {R_W{1'b1}};
    else r_r[2] <= R_W'(r_round);
  end

  // LLR weight r / sigma^2
  always_ff @(posedge i_clk) begin
    snrp_r <= SNRP_W'(r_r[2]) * SNRP_W'(i_inv_m);
    q_r[3] <= q_r[2];
    r_r[3] <= r_r[2];
  end

  assign snr_round = ((SNRP_W + 1)'(snrp_r) + (SNRP_W + 1)'(1 << 16)) >> 17;

  always_ff @(posedge i_clk) begin
    snr_r  <= (snr_round > (SNRP_W + 1)'({SNR_W{1'b1}})) ? {SNR_W{1'b1}} : SNR_W'(snr_round);
    q_r[4] <= q_r[3];
    r_r[4] <= r_r[3];
  end

  assign o_valid = b_valid_r[4];
  assign o_meta  = b_meta_r[4];
  assign o_q     = q_r[4];
  assign o_r     = r_r[4];
  assign o_snr   = snr_r;

  // house rounding by j + 1 and saturation to Q_W bits
  function automatic logic signed [Q_W-1:0] sat_q(logic signed [QP_W-1:0] p, logic [RS_J_W-1:0] j);
    logic signed [QP_W:0] rounded;
    rounded = ((QP_W + 1)'(p) + ((QP_W + 1)'(1) <<< j)) >>> (int'(j) + 1);
    if (rounded > (QP_W + 1)'((1 <<< (Q_W - 1)) - 1)) return Q_W'((1 <<< (Q_W - 1)) - 1);
    if (rounded < -(QP_W + 1)'(1 <<< (Q_W - 1))) return Q_W'(-(1 <<< (Q_W - 1)));
    return Q_W'(rounded);
  endfunction

`ifndef SYNTHESIS
  // every tone comes back from the shared unit in order
  a_rsqrt_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rs_valid |-> ##(RS_LAT) i_rs_valid);
`endif

endmodule
