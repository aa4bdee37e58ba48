// LLR weighting and saturation

module oui_det_weight
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic signed [    G_W-1:0] i_g,
    input  logic                      i_negative,
    input  logic                      i_odd,
    input  logic        [    C_W-1:0] i_c,
    input  logic signed [    J_W-1:0] i_shift,
    input  logic        [SCALE_W-1:0] i_scale,
    output logic signed [  LLR_W-1:0] o_llr
);

  localparam logic signed [P_W-1:0] RAW_MAX = P_W'((1 << (L_W - 1)) - 1);
  localparam logic signed [P_W-1:0] RAW_MIN = -P_W'(1 << (L_W - 1));
  localparam logic signed [SCALED_W-1:0] OUT_MAX = SCALED_W'(LLR_MAX);
  localparam logic signed [SCALED_W-1:0] OUT_MIN = -SCALED_W'(LLR_MAX);
  localparam int SHIFT_W = $clog2(P_W + 1);

  // the shift only changes at a symbol start, so its decode is registered
  logic                       shift_up_r;
  logic        [ SHIFT_W-1:0] up_shift_r;
  logic        [ SHIFT_W-1:0] down_shift_r;
  logic        [     P_W-1:0] keep_mask_r;

  logic signed [     P_W-1:0] product;
  logic                       sign;
  logic signed [     P_W-1:0] moved_r;
  logic                       overflow_r;
  logic signed [     P_W-1:0] rounded_r;
  logic                       overflow_rr;
  logic                       product_negative_r;
  logic                       product_negative_rr;
  logic signed [     L_W-1:0] llr_raw_r;
  logic signed [SCALED_W-1:0] scaled_r;
  logic signed [SCALED_W-1:0] scaled_rounded;
  logic signed [   LLR_W-1:0] llr_r;
  logic signed [   LLR_W-1:0] llr_magnitude;

  // decode the weight shift
  always_ff @(posedge i_clk) begin
    shift_up_r   <= (i_shift >= 0);
    up_shift_r   <= (i_shift >= 0) ? SHIFT_W'(i_shift) : '0;
    down_shift_r <= (i_shift < 0) ? SHIFT_W'(-i_shift - J_W'(1)) : '0;
    keep_mask_r  <= (i_shift >= 0) ? ({P_W{1'b1}} << (L_W - 1 - int'(i_shift))) : '0;
  end

  // weight by the SNR term over two stages
  oui_det_wide_mul #(
      .A_W(G_W),
      .B_W(C_W + 1)
  ) u_multiply (
      .i_clk(i_clk),
      .i_a  (i_g),
      .i_b  ($signed({1'b0, i_c})),
      .o_p  (product)
  );

  // carry the sign of an odd bit to the last stage
  oui_delay #(
      .WIDTH(1),
      .DEPTH(WEIGHT_LAT - 1)
  ) u_sign_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (i_negative && i_odd),
      .o_valid(),
      .o_data (sign)
  );

  // shift to six fractional bits, flagging an upward overflow
  always_ff @(posedge i_clk) begin
    moved_r            <= shift_up_r ? (product <<< up_shift_r) : (product >>> down_shift_r);
    overflow_r         <= shift_up_r && (((product ^ {P_W{product[P_W-1]}}) & keep_mask_r) != '0);
    product_negative_r <= product[P_W-1];
  end

  // round a downward shift
  always_ff @(posedge i_clk) begin
    rounded_r           <= shift_up_r ? moved_r : ((moved_r + P_W'(1)) >>> 1);
    overflow_rr         <= overflow_r;
    product_negative_rr <= product_negative_r;
  end

  // saturate to the raw LLR width
  always_ff @(posedge i_clk) begin
    if (overflow_rr) llr_raw_r <= product_negative_rr ? L_W'(RAW_MIN) : L_W'(RAW_MAX);
    else if (rounded_r > RAW_MAX) llr_raw_r <= L_W'(RAW_MAX);
    else if (rounded_r < RAW_MIN) llr_raw_r <= L_W'(RAW_MIN);
    else llr_raw_r <= L_W'(rounded_r);
  end

  // apply the packet scale
  always_ff @(posedge i_clk) begin
    scaled_r <= llr_raw_r * $signed({1'b0, i_scale});
  end

  // round, saturate to six bits and restore the sign of an odd bit
  assign scaled_rounded = (scaled_r + SCALED_W'(1 << (SCALE_SHIFT - 1))) >>> SCALE_SHIFT;

  always_comb begin
    if (scaled_rounded > OUT_MAX) llr_magnitude = LLR_W'(OUT_MAX);
    else if (scaled_rounded < OUT_MIN) llr_magnitude = LLR_W'(OUT_MIN);
    else llr_magnitude = LLR_W'(scaled_rounded);
  end

  always_ff @(posedge i_clk) begin
    llr_r <= sign ? -llr_magnitude : llr_magnitude;
  end

  assign o_llr = llr_r;

endmodule
