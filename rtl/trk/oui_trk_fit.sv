// Pilot residual fit

module oui_trk_fit
  import oui_pkg::*;
  import oui_trk_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // pilot angles of one symbol
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic                      i_last,
    input  logic signed [ANGLE_W-1:0] i_angle,
    input  logic signed [    K_W-1:0] i_tone,
    input  logic                      i_bw40,
    // prediction of the symbol
    input  logic signed [ANGLE_W-1:0] i_pred_phase,
    input  logic signed [ANGLE_W-1:0] i_pred_slope,
    // fit
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_res_phase,
    output logic signed [ANGLE_W-1:0] o_res_slope,
    output logic signed [ANGLE_W-1:0] o_phase,
    output logic signed [ANGLE_W-1:0] o_slope
);

  localparam int K_RESIDUAL_W = ANGLE_W + K_W;
  localparam int A_PRODUCT_W = SR_W + WEIGHT_W + 1;
  localparam int B_PRODUCT_W = SK_W + WEIGHT_W + 1;
  localparam int A_SHIFT = 16;
  localparam int B_SHIFT = 24;
  localparam int A_Q_W = A_PRODUCT_W - A_SHIFT;
  localparam int B_Q_W = B_PRODUCT_W - B_SHIFT;
  localparam int SUM_W = ANGLE_W + 1;
  localparam int WIDE_W = 32;
  localparam int PREDICT_AT = 2;
  localparam int RESIDUAL_AT = 3;
  localparam int MOMENT_AT = 4;
  localparam int LOW_W = 16;
  localparam int A_LOW_W = LOW_W + WEIGHT_W + 2;
  localparam int B_LOW_W = LOW_W + WEIGHT_W + 2;
  localparam int A_HIGH_W = SR_W - LOW_W + WEIGHT_W + 1;
  localparam int B_HIGH_W = SK_W - LOW_W + WEIGHT_W + 1;

  // predicted tone phase
  logic signed [     ANGLE_W-1:0] predicted_angle;
  logic signed [     ANGLE_W-1:0] tilt_r;

  logic signed [     ANGLE_W-1:0] predicted_r;

  // residual and its moment
  logic signed [         K_W-1:0] residual_tone;
  logic                           moment_valid;
  logic                           moment_first;
  logic                           moment_last;
  logic signed [     ANGLE_W-1:0] residual_r;

  logic signed [     ANGLE_W-1:0] moment_residual_r;
  logic signed [K_RESIDUAL_W-1:0] moment_k_residual_r;

  // sums over the pilots
  logic                           sum_done_r;
  logic signed [        SR_W-1:0] sum_r_r;
  logic signed [        SK_W-1:0] sum_k_r;
  logic signed [        SR_W-1:0] sum_r_base;
  logic signed [        SK_W-1:0] sum_k_base;

  // weights, low and high parts of the sums first
  logic                           part_valid_r;
  logic signed [     A_LOW_W-1:0] low_a_r;
  logic signed [     B_LOW_W-1:0] low_b_r;
  logic signed [    A_HIGH_W-1:0] high_a_r;
  logic signed [    B_HIGH_W-1:0] high_b_r;
  logic                           weighted_valid_r;
  logic signed [ A_PRODUCT_W-1:0] weighted_a_r;
  logic signed [ B_PRODUCT_W-1:0] weighted_b_r;
  logic        [    WEIGHT_W-1:0] weight_a;
  logic        [    WEIGHT_W-1:0] weight_b;

  // rounded fit
  logic                           rounded_valid_r;
  logic signed [ A_PRODUCT_W-1:0] rounded_a;
  logic signed [ B_PRODUCT_W-1:0] rounded_b;
  logic signed [       A_Q_W-1:0] quotient_a;
  logic signed [       B_Q_W-1:0] quotient_b;
  logic signed [     ANGLE_W-1:0] fit_a_r;
  logic signed [     ANGLE_W-1:0] fit_b_r;

  // correction
  logic                           out_valid_r;
  logic signed [     ANGLE_W-1:0] out_phase_r;
  logic signed [     ANGLE_W-1:0] out_slope_r;
  logic signed [       SUM_W-1:0] slope_sum;

  // saturate to the angle width
  function automatic logic signed [ANGLE_W-1:0] sat_angle(input logic signed [WIDE_W-1:0] v);
    if (v > WIDE_W'(2 ** (ANGLE_W - 1) - 1)) return {1'b0, {(ANGLE_W - 1) {1'b1}}};
    if (v < -WIDE_W'(2 ** (ANGLE_W - 1))) return {1'b1, {(ANGLE_W - 1) {1'b0}}};
    return ANGLE_W'(v);
  endfunction

  // advance the valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_done_r <= 1'b0;
      part_valid_r <= 1'b0;
      weighted_valid_r <= 1'b0;
      rounded_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      sum_done_r <= moment_valid && moment_last;
      part_valid_r <= sum_done_r;
      weighted_valid_r <= part_valid_r;
      rounded_valid_r <= weighted_valid_r;
      out_valid_r <= rounded_valid_r;
    end
  end

  // carry the pilot marks to the sums, the angle and the tone to their stages
  oui_delay #(
      .WIDTH(2),
      .DEPTH(MOMENT_AT)
  ) u_mark_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data ({i_first, i_last}),
      .o_valid(moment_valid),
      .o_data ({moment_first, moment_last})
  );

  oui_delay #(
      .WIDTH(ANGLE_W),
      .DEPTH(PREDICT_AT)
  ) u_angle_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (i_angle),
      .o_valid(),
      .o_data (predicted_angle)
  );

  oui_delay #(
      .WIDTH(K_W),
      .DEPTH(RESIDUAL_AT)
  ) u_tone_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data (i_tone),
      .o_valid(),
      .o_data (residual_tone)
  );

  // tilt the predicted phase to the pilot tone
  always_ff @(posedge i_clk) begin
    tilt_r <= ANGLE_W'(i_pred_slope * ANGLE_W'(i_tone));
  end

  always_ff @(posedge i_clk) begin
    predicted_r <= i_pred_phase + tilt_r;
  end

  // remove the prediction, wrapping to a half turn
  always_ff @(posedge i_clk) begin
    residual_r <= predicted_angle - predicted_r;
  end

  // weight the residual by its tone number
  always_ff @(posedge i_clk) begin
    moment_residual_r   <= residual_r;
    moment_k_residual_r <= residual_r * residual_tone;
  end

  // sum over the pilots of the symbol
  assign sum_r_base = moment_first ? '0 : sum_r_r;
  assign sum_k_base = moment_first ? '0 : sum_k_r;

  always_ff @(posedge i_clk) begin
    if (moment_valid) begin
      sum_r_r <= sum_r_base + SR_W'(moment_residual_r);
      sum_k_r <= sum_k_base + SK_W'(moment_k_residual_r);
    end
  end

  // apply the least-squares weights
  assign weight_a = i_bw40 ? WEIGHT_W'(WA_40) : WEIGHT_W'(WA_20);
  assign weight_b = i_bw40 ? WEIGHT_W'(WB_40) : WEIGHT_W'(WB_20);

  always_ff @(posedge i_clk) begin
    if (sum_done_r) begin
      low_a_r  <= $signed({1'b0, sum_r_r[LOW_W-1:0]}) * $signed({1'b0, weight_a});
      low_b_r  <= $signed({1'b0, sum_k_r[LOW_W-1:0]}) * $signed({1'b0, weight_b});
      high_a_r <= $signed(sum_r_r[SR_W-1:LOW_W]) * $signed({1'b0, weight_a});
      high_b_r <= $signed(sum_k_r[SK_W-1:LOW_W]) * $signed({1'b0, weight_b});
    end
  end

  // add the partial products
  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      weighted_a_r <= (A_PRODUCT_W'(high_a_r) <<< LOW_W) + A_PRODUCT_W'(low_a_r);
      weighted_b_r <= (B_PRODUCT_W'(high_b_r) <<< LOW_W) + B_PRODUCT_W'(low_b_r);
    end
  end

  // round and saturate the fit
  assign rounded_a  = weighted_a_r + A_PRODUCT_W'(1 << (A_SHIFT - 1));
  assign rounded_b  = weighted_b_r + B_PRODUCT_W'(1 << (B_SHIFT - 1));
  assign quotient_a = rounded_a[A_PRODUCT_W-1:A_SHIFT];
  assign quotient_b = rounded_b[B_PRODUCT_W-1:B_SHIFT];

  always_ff @(posedge i_clk) begin
    if (weighted_valid_r) begin
      fit_a_r <= sat_angle(WIDE_W'(quotient_a));
      fit_b_r <= sat_angle(WIDE_W'(quotient_b));
    end
  end

  // add the prediction back
  assign slope_sum = SUM_W'(i_pred_slope) + SUM_W'(fit_b_r);

  always_ff @(posedge i_clk) begin
    if (rounded_valid_r) begin
      out_phase_r <= i_pred_phase + fit_a_r;
      out_slope_r <= sat_angle(WIDE_W'(slope_sum));
    end
  end

  // rounding bits below the quotients
  logic unused_round;
  assign unused_round = ^{rounded_a[A_SHIFT-1:0], rounded_b[B_SHIFT-1:0]};

  assign o_valid      = out_valid_r;
  assign o_res_phase  = fit_a_r;
  assign o_res_slope  = fit_b_r;
  assign o_phase      = out_phase_r;
  assign o_slope      = out_slope_r;

`ifndef SYNTHESIS
  // a symbol opens with its first pilot
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else if (moment_valid) open_r <= !moment_last;
  end

  a_pilot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moment_valid |-> (moment_first == !open_r));
`endif

endmodule
