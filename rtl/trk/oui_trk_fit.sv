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
    input  logic signed [ANGLE_W-1:0] i_predicted_phase,
    input  logic signed [ANGLE_W-1:0] i_predicted_slope,
    // fit
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_residual_phase,
    output logic signed [ANGLE_W-1:0] o_residual_slope,
    output logic signed [ANGLE_W-1:0] o_phase,
    output logic signed [ANGLE_W-1:0] o_slope
);

  localparam int MOMENT_W = ANGLE_W + K_W;
  localparam int PHASE_PRODUCT_W = SR_W + WEIGHT_W + 1;
  localparam int SLOPE_PRODUCT_W = SK_W + WEIGHT_W + 1;
  localparam int PHASE_SHIFT = 16;
  localparam int SLOPE_SHIFT = 24;
  localparam int PHASE_QUOTIENT_W = PHASE_PRODUCT_W - PHASE_SHIFT;
  localparam int SLOPE_QUOTIENT_W = SLOPE_PRODUCT_W - SLOPE_SHIFT;
  localparam int SUM_W = ANGLE_W + 1;
  localparam int WIDE_W = 32;
  localparam int PREDICT_AT = 2;
  localparam int RESIDUAL_AT = 3;
  localparam int MOMENT_AT = 4;
  localparam int LOW_W = 16;
  localparam int PHASE_LOW_W = LOW_W + WEIGHT_W + 2;
  localparam int SLOPE_LOW_W = LOW_W + WEIGHT_W + 2;
  localparam int PHASE_HIGH_W = SR_W - LOW_W + WEIGHT_W + 1;
  localparam int SLOPE_HIGH_W = SK_W - LOW_W + WEIGHT_W + 1;

  // predicted tone phase
  logic signed [         ANGLE_W-1:0] predicted_angle;
  logic signed [         ANGLE_W-1:0] tilt_r;

  logic signed [         ANGLE_W-1:0] predicted_r;

  // residual and its moment
  logic signed [             K_W-1:0] residual_tone;
  logic                               moment_valid;
  logic                               moment_first;
  logic                               moment_last;
  logic signed [         ANGLE_W-1:0] residual_r;

  logic signed [         ANGLE_W-1:0] moment_residual_r;
  logic signed [        MOMENT_W-1:0] moment_product_r;

  // sums over the pilots
  logic                               sum_done_r;
  logic signed [            SR_W-1:0] residual_sum_r;
  logic signed [            SK_W-1:0] moment_sum_r;
  logic signed [            SR_W-1:0] residual_base;
  logic signed [            SK_W-1:0] moment_base;

  // weights, low and high parts of the sums first
  logic                               part_valid_r;
  logic signed [     PHASE_LOW_W-1:0] phase_low_r;
  logic signed [     SLOPE_LOW_W-1:0] slope_low_r;
  logic signed [    PHASE_HIGH_W-1:0] phase_high_r;
  logic signed [    SLOPE_HIGH_W-1:0] slope_high_r;
  logic                               weighted_valid_r;
  logic signed [ PHASE_PRODUCT_W-1:0] phase_weighted_r;
  logic signed [ SLOPE_PRODUCT_W-1:0] slope_weighted_r;
  logic        [        WEIGHT_W-1:0] phase_weight;
  logic        [        WEIGHT_W-1:0] slope_weight;

  // rounded fit
  logic                               rounded_valid_r;
  logic signed [ PHASE_PRODUCT_W-1:0] phase_rounded;
  logic signed [ SLOPE_PRODUCT_W-1:0] slope_rounded;
  logic signed [PHASE_QUOTIENT_W-1:0] phase_quotient;
  logic signed [SLOPE_QUOTIENT_W-1:0] slope_quotient;
  logic signed [         ANGLE_W-1:0] fit_phase_r;
  logic signed [         ANGLE_W-1:0] fit_slope_r;

  // correction
  logic                               out_valid_r;
  logic signed [         ANGLE_W-1:0] out_phase_r;
  logic signed [         ANGLE_W-1:0] out_slope_r;
  logic signed [           SUM_W-1:0] slope_sum;

  // saturate to the angle width
  function automatic logic signed [ANGLE_W-1:0] saturate_angle(input logic signed [WIDE_W-1:0] v);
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
    tilt_r <= ANGLE_W'(i_predicted_slope * ANGLE_W'(i_tone));
  end

  always_ff @(posedge i_clk) begin
    predicted_r <= i_predicted_phase + tilt_r;
  end

  // remove the prediction, wrapping to a half turn
  always_ff @(posedge i_clk) begin
    residual_r <= predicted_angle - predicted_r;
  end

  // weight the residual by its tone number
  always_ff @(posedge i_clk) begin
    moment_residual_r <= residual_r;
    moment_product_r  <= residual_r * residual_tone;
  end

  // sum over the pilots of the symbol
  assign residual_base = moment_first ? '0 : residual_sum_r;
  assign moment_base   = moment_first ? '0 : moment_sum_r;

  // Reset the sums because a mapped adder need not mask the old sum with the first mark.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residual_sum_r <= '0;
      moment_sum_r   <= '0;
    end else if (moment_valid) begin
      residual_sum_r <= residual_base + SR_W'(moment_residual_r);
      moment_sum_r   <= moment_base + SK_W'(moment_product_r);
    end
  end

  // apply the least-squares weights
  assign phase_weight = i_bw40 ? WEIGHT_W'(WA_40) : WEIGHT_W'(WA_20);
  assign slope_weight = i_bw40 ? WEIGHT_W'(WB_40) : WEIGHT_W'(WB_20);

  always_ff @(posedge i_clk) begin
    if (sum_done_r) begin
      phase_low_r  <= $signed({1'b0, residual_sum_r[LOW_W-1:0]}) * $signed({1'b0, phase_weight});
      slope_low_r  <= $signed({1'b0, moment_sum_r[LOW_W-1:0]}) * $signed({1'b0, slope_weight});
      phase_high_r <= $signed(residual_sum_r[SR_W-1:LOW_W]) * $signed({1'b0, phase_weight});
      slope_high_r <= $signed(moment_sum_r[SK_W-1:LOW_W]) * $signed({1'b0, slope_weight});
    end
  end

  // add the partial products
  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      phase_weighted_r <= (PHASE_PRODUCT_W'(phase_high_r) <<< LOW_W)
                        + PHASE_PRODUCT_W'(phase_low_r);
      slope_weighted_r <= (SLOPE_PRODUCT_W'(slope_high_r) <<< LOW_W)
                        + SLOPE_PRODUCT_W'(slope_low_r);
    end
  end

  // round and saturate the fit
  assign phase_rounded  = phase_weighted_r + PHASE_PRODUCT_W'(1 << (PHASE_SHIFT - 1));
  assign slope_rounded  = slope_weighted_r + SLOPE_PRODUCT_W'(1 << (SLOPE_SHIFT - 1));
  assign phase_quotient = phase_rounded[PHASE_PRODUCT_W-1:PHASE_SHIFT];
  assign slope_quotient = slope_rounded[SLOPE_PRODUCT_W-1:SLOPE_SHIFT];

  always_ff @(posedge i_clk) begin
    if (weighted_valid_r) begin
      fit_phase_r <= saturate_angle(WIDE_W'(phase_quotient));
      fit_slope_r <= saturate_angle(WIDE_W'(slope_quotient));
    end
  end

  // add the prediction back
  assign slope_sum = SUM_W'(i_predicted_slope) + SUM_W'(fit_slope_r);

  always_ff @(posedge i_clk) begin
    if (rounded_valid_r) begin
      out_phase_r <= i_predicted_phase + fit_phase_r;
      out_slope_r <= saturate_angle(WIDE_W'(slope_sum));
    end
  end

  // rounding bits below the quotients
  logic unused_round;
  assign unused_round     = ^{phase_rounded[PHASE_SHIFT-1:0], slope_rounded[SLOPE_SHIFT-1:0]};

  assign o_valid          = out_valid_r;
  assign o_residual_phase = fit_phase_r;
  assign o_residual_slope = fit_slope_r;
  assign o_phase          = out_phase_r;
  assign o_slope          = out_slope_r;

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
