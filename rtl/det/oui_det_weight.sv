// LLR weighting and saturation

module oui_det_weight
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic signed [    G_W-1:0] i_g,
    input  logic                      i_neg,
    input  logic                      i_odd,
    input  logic        [    C_W-1:0] i_c,
    input  logic signed [    J_W-1:0] i_shift,
    input  logic        [SCALE_W-1:0] i_scale,
    output logic signed [  LLR_W-1:0] o_llr
);

  localparam logic signed [P_W-1:0] L_MAX = P_W'((1 << (L_W - 1)) - 1);
  localparam logic signed [P_W-1:0] L_MIN = -P_W'(1 << (L_W - 1));
  localparam logic signed [SCALED_W-1:0] OUT_MAX = SCALED_W'(LLR_MAX);
  localparam logic signed [SCALED_W-1:0] OUT_MIN = -SCALED_W'(LLR_MAX);
  localparam int SHIFT_W = $clog2(P_W + 1);

  // the shift only changes at a symbol start, so its decode is registered
  logic                       up_r;
  logic        [ SHIFT_W-1:0] up_by_r;
  logic        [ SHIFT_W-1:0] down_by_r;
  logic        [     P_W-1:0] keep_mask_r;

  logic signed [     P_W-1:0] prod;
  logic                       sign;
  logic signed [     P_W-1:0] moved_r;
  logic                       over_r;
  logic signed [     P_W-1:0] round_r;
  logic                       over_rr;
  logic                       prod_neg_r;
  logic                       prod_neg_rr;
  logic signed [     L_W-1:0] llr_raw_r;
  logic signed [SCALED_W-1:0] scaled_r;
  logic signed [SCALED_W-1:0] scaled_round;
  logic signed [   LLR_W-1:0] llr_r;
  logic signed [   LLR_W-1:0] llr_mag;

  // decode the weight shift
  always_ff @(posedge i_clk) begin
    up_r        <= (i_shift >= 0);
    up_by_r     <= (i_shift >= 0) ? SHIFT_W'(i_shift) : '0;
    down_by_r   <= (i_shift < 0) ? SHIFT_W'(-i_shift - J_W'(1)) : '0;
    keep_mask_r <= (i_shift >= 0) ? ({P_W{1'b1}} << (L_W - 1 - int'(i_shift))) : '0;
  end

  // weight by the SNR term over two stages
  oui_det_wide_mul #(
      .A_W(G_W),
      .B_W(C_W + 1)
  ) u_mul (
      .i_clk(i_clk),
      .i_a  (i_g),
      .i_b  ($signed({1'b0, i_c})),
      .o_p  (prod)
  );

  // carry the sign of an odd bit to the last stage
  oui_delay #(
      .WIDTH(1),
      .DEPTH(WEIGHT_LAT - 1)
  ) u_sign_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (i_neg && i_odd),
      .o_valid(),
      .o_data (sign)
  );

  // shift to six fractional bits, flagging an upward overflow
  always_ff @(posedge i_clk) begin
    moved_r    <= up_r ? (prod <<< up_by_r) : (prod >>> down_by_r);
    over_r     <= up_r && (((prod ^ {P_W{prod[P_W-1]}}) & keep_mask_r) != '0);
    prod_neg_r <= prod[P_W-1];
  end

  // round a downward shift
  always_ff @(posedge i_clk) begin
    round_r     <= up_r ? moved_r : ((moved_r + P_W'(1)) >>> 1);
    over_rr     <= over_r;
    prod_neg_rr <= prod_neg_r;
  end

  // saturate to the raw LLR width
  always_ff @(posedge i_clk) begin
    if (over_rr) llr_raw_r <= prod_neg_rr ? L_W'(L_MIN) : L_W'(L_MAX);
    else if (round_r > L_MAX) llr_raw_r <= L_W'(L_MAX);
    else if (round_r < L_MIN) llr_raw_r <= L_W'(L_MIN);
    else llr_raw_r <= L_W'(round_r);
  end

  // apply the packet scale
  always_ff @(posedge i_clk) begin
    scaled_r <= llr_raw_r * $signed({1'b0, i_scale});
  end

  // round, saturate to six bits and restore the sign of an odd bit
  assign scaled_round = (scaled_r + SCALED_W'(1 << (SCALE_SHIFT - 1))) >>> SCALE_SHIFT;

  always_comb begin
    if (scaled_round > OUT_MAX) llr_mag = LLR_W'(OUT_MAX);
    else if (scaled_round < OUT_MIN) llr_mag = LLR_W'(OUT_MIN);
    else llr_mag = LLR_W'(scaled_round);
  end

  always_ff @(posedge i_clk) begin
    llr_r <= sign ? -llr_mag : llr_mag;
  end

  assign o_llr = llr_r;

endmodule
