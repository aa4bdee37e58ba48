// Phase and timing loops

module oui_trk_loop
  import oui_pkg::*;
  import oui_trk_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [          7:0] i_loop_gain,
    // first beat of every symbol on the tone stream
    input  logic                        i_symbol_valid,
    input  sym_desc_t                   i_symbol_desc,
    // residual fit of the current symbol
    input  logic                        i_fit_valid,
    input  logic signed [  ANGLE_W-1:0] i_residual_phase,
    input  logic signed [  ANGLE_W-1:0] i_residual_slope,
    // prediction of the current symbol
    output logic signed [  ANGLE_W-1:0] o_predicted_phase,
    output logic signed [  ANGLE_W-1:0] o_predicted_slope,
    output logic                        o_prediction_busy,
    // NCO trim
    output logic                        o_trim_valid,
    output logic signed [    NCO_W-1:0] o_trim_freq,
    output logic        [SMP_IDX_W-1:0] o_trim_idx,
    // window slip
    output logic                        o_slip_valid,
    output logic signed [          1:0] o_slip
);

  localparam int PART_W = FINE_W + 2;
  localparam int TRIM_PRODUCT_W = ANGLE_W + RN_W + 1;
  localparam int MULTIPLIER_W = 11;
  localparam int ADVANCE_W = FINE_W + MULTIPLIER_W + 1;
  localparam int HALF_SAMPLE = 2 ** (FINE_SHIFT + 8);
  localparam int SAMPLE_SHIFT = FINE_SHIFT + 9;
  localparam int ROUND_W = FINE_W + 1;

  typedef logic signed [FINE_W-1:0] fine_t;

  // gain fields
  typedef struct packed {
    logic [GAIN_W-1:0] timing_integral;
    logic [GAIN_W-1:0] timing_proportional;
    logic [GAIN_W-1:0] phase_integral;
    logic [GAIN_W-1:0] phase_proportional;
  } gain_t;

  // loop state
  logic                             active_r;
  logic        [         TAG_W-1:0] current_tag_r;
  logic        [     SYM_IDX_W-1:0] current_index_r;
  logic                             gi_short_r;
  gain_t                            gain_r;
  logic        [        FINE_W-1:0] phase_r;
  fine_t                            slope_r;
  fine_t                            drift_r;
  fine_t                            previous_trim_r;
  logic signed [               1:0] pending_slip_r;

  // fit update
  logic                             update0_valid_r;
  logic signed [       ANGLE_W-1:0] residual_phase_r;
  logic signed [       ANGLE_W-1:0] residual_slope_r;
  logic                             update1_valid_r;
  logic        [        FINE_W-1:0] update1_phase_r;
  logic signed [TRIM_PRODUCT_W-1:0] update1_trim_product_r;
  fine_t                            update1_drift_r;
  logic signed [        PART_W-1:0] update1_slope_r;
  logic                             update2_valid_r;
  fine_t                            update2_trim_r;
  fine_t                            update2_slope_r;
  logic signed [        PART_W-1:0] update2_slip_slope;
  logic                             update_done_r;
  logic signed [        PART_W-1:0] slip_slope_r;
  logic signed [               1:0] slip_direction;
  logic        [          RN_W-1:0] reciprocal;
  logic signed [TRIM_PRODUCT_W-1:0] trim_round;

  // first beat of the next symbol
  logic                             event_valid_r;
  sym_desc_t                        event_desc_r;
  logic                             event_data;
  logic                             event_start;
  logic                             event_continue;
  logic                             event_send;
  logic signed [               1:0] event_slip;

  // prediction
  logic                             advance1_valid_r;
  logic signed [               1:0] advance1_slip_r;
  fine_t                            advance1_trim_r;
  logic                             advance2_valid_r;
  logic signed [     ADVANCE_W-1:0] advance2_current_r;
  logic signed [     ADVANCE_W-1:0] advance2_previous_r;
  logic                             advance3_valid_r;
  logic signed [     ADVANCE_W-1:0] advance3_sum_r;
  logic                             advance4_valid_r;
  fine_t                            advance4_half_r;
  logic                             advance5_valid_r;
  logic signed [  MULTIPLIER_W-1:0] span_current;
  logic signed [  MULTIPLIER_W-1:0] span_previous;
  logic        [       ROUND_W-1:0] phase_round;
  logic signed [       ROUND_W-1:0] slope_round;
  logic signed [       ANGLE_W-1:0] predicted_phase_r;
  logic signed [       ANGLE_W-1:0] predicted_slope_r;

  // outputs
  logic                             trim_valid_r;
  fine_t                            trim_freq_r;
  logic        [     SMP_IDX_W-1:0] trim_index_r;
  logic                             slip_valid_r;
  logic signed [               1:0] slip_r;

  // saturate to the fine width
  function automatic fine_t saturate_fine(input logic signed [PART_W-1:0] v);
    if (v > PART_W'(2 ** (FINE_W - 1) - 1)) return {1'b0, {(FINE_W - 1) {1'b1}}};
    if (v < -PART_W'(2 ** (FINE_W - 1))) return {1'b1, {(FINE_W - 1) {1'b0}}};
    return FINE_W'(v);
  endfunction

  // take the residual fit of a symbol in the loops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) update0_valid_r <= 1'b0;
    else update0_valid_r <= i_fit_valid && active_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_fit_valid) begin
      residual_phase_r <= i_residual_phase;
      residual_slope_r <= i_residual_slope;
    end
  end

  // apply the proportional and integral gains
  assign reciprocal = gi_short_r ? RN_W'(RN_SHORT) : RN_W'(RN_LONG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) update1_valid_r <= 1'b0;
    else update1_valid_r <= update0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (update0_valid_r) begin
      update1_phase_r <= phase_r + FINE_W'(
          FINE_W'(residual_phase_r) <<< (FINE_SHIFT - 1 - int'(gain_r.phase_proportional)));
      update1_trim_product_r <= residual_phase_r * $signed({1'b0, reciprocal});
      update1_drift_r <= saturate_fine(
          PART_W'(drift_r)
          + (PART_W'(residual_slope_r) <<< (FINE_SHIFT - 3 - int'(gain_r.timing_integral)))
      );
      update1_slope_r <= PART_W'(slope_r)
          + (PART_W'(residual_slope_r) <<< (FINE_SHIFT - 1 - int'(gain_r.timing_proportional)));
    end
  end

  // round the trim, add the drift to the slope
  assign trim_round = update1_trim_product_r
                    + (TRIM_PRODUCT_W'(1) <<< (10 + int'(gain_r.phase_integral)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) update2_valid_r <= 1'b0;
    else update2_valid_r <= update1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (update1_valid_r) begin
      update2_trim_r  <= FINE_W'(trim_round >>> (11 + int'(gain_r.phase_integral)));
      update2_slope_r <= saturate_fine(update1_slope_r + PART_W'(update1_drift_r));
    end
  end

  // count the outstanding slip in the threshold test
  assign update2_slip_slope = PART_W'(update2_slope_r) + (PART_W'(pending_slip_r) <<< SAMPLE_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slip_slope_r <= '0;
    else if (update2_valid_r) slip_slope_r <= update2_slip_slope;
  end

  always_comb begin
    if (slip_slope_r > PART_W'(HALF_SAMPLE)) slip_direction = -2'sd1;
    else if (slip_slope_r < -PART_W'(HALF_SAMPLE)) slip_direction = 2'sd1;
    else slip_direction = 2'sd0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) update_done_r <= 1'b0;
    else if (event_valid_r) update_done_r <= 1'b0;
    else if (update2_valid_r) update_done_r <= 1'b1;
  end

  // classify the next symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) event_valid_r <= 1'b0;
    else event_valid_r <= i_symbol_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) event_desc_r <= '0;
    else if (i_symbol_valid) event_desc_r <= i_symbol_desc;
  end

  assign event_data = (event_desc_r.kind == SYM_DATA);
  assign event_start = event_data && (event_desc_r.idx == '0);
  assign event_continue = active_r && update_done_r && event_data && !event_start
                        && (event_desc_r.ctx.tag == current_tag_r)
                        && (event_desc_r.idx == current_index_r + SYM_IDX_W'(1));
  assign event_send = event_continue && !event_desc_r.last;
  assign event_slip = event_desc_r.slip;

  // start, continue or stop the loops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      pending_slip_r <= '0;
    end else if (event_valid_r) begin
      active_r <= event_start || event_continue;
      if (event_send) pending_slip_r <= slip_direction;
      else pending_slip_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_tag_r   <= '0;
      current_index_r <= '0;
    end else if (event_valid_r) begin
      current_tag_r   <= event_desc_r.ctx.tag;
      current_index_r <= event_desc_r.idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gi_short_r <= 1'b0;
      gain_r     <= '0;
    end else if (event_valid_r && event_start) begin
      gi_short_r <= event_desc_r.ctx.gi_short;
      gain_r     <= gain_t'(i_loop_gain);
    end
  end

  // send the trim and the slip decided from the previous symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_valid_r <= 1'b0;
      slip_valid_r <= 1'b0;
    end else begin
      trim_valid_r <= event_valid_r && event_send;
      slip_valid_r <= event_valid_r && event_send && (slip_direction != 2'sd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_valid_r && event_send) trim_freq_r <= update2_trim_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_index_r <= '0;
      slip_r       <= '0;
    end else if (event_valid_r && event_send) begin
      trim_index_r <= event_desc_r.win + SMP_IDX_W'(TRIM_LEAD) + SMP_IDX_W'(slip_direction);
      slip_r       <= slip_direction;
    end
  end

  // weigh the two unlanded trims by the samples they span
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) advance1_valid_r <= 1'b0;
    else advance1_valid_r <= event_valid_r && event_continue;
  end

  always_ff @(posedge i_clk) begin
    if (event_valid_r && event_continue) begin
      advance1_slip_r <= event_slip;
      advance1_trim_r <= event_send ? update2_trim_r : '0;
    end
  end

  assign span_current  = MULTIPLIER_W'(2 * FFT_N)
                       + (gi_short_r ? MULTIPLIER_W'(2 * GI_SHORT) : MULTIPLIER_W'(2 * GI_LONG))
                       + MULTIPLIER_W'(2 * advance1_slip_r);
  assign span_previous = MULTIPLIER_W'(TRIM_SPAN_X2) + MULTIPLIER_W'(2 * advance1_slip_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance2_valid_r <= 1'b0;
      advance3_valid_r <= 1'b0;
      advance4_valid_r <= 1'b0;
      advance5_valid_r <= 1'b0;
    end else begin
      advance2_valid_r <= advance1_valid_r;
      advance3_valid_r <= advance2_valid_r;
      advance4_valid_r <= advance3_valid_r;
      advance5_valid_r <= advance4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance1_valid_r) begin
      advance2_current_r  <= advance1_trim_r * span_current;
      advance2_previous_r <= previous_trim_r * span_previous;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance2_valid_r) advance3_sum_r <= advance2_current_r + advance2_previous_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance3_valid_r) advance4_half_r <= FINE_W'((advance3_sum_r + ADVANCE_W'(1)) >>> 1);
  end

  // update the loop state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      slope_r <= '0;
      drift_r <= '0;
      previous_trim_r <= '0;
    end else if (event_valid_r && event_start) begin
      phase_r <= '0;
      slope_r <= '0;
      drift_r <= '0;
      previous_trim_r <= '0;
    end else if (event_valid_r && event_continue) begin
      slope_r <= saturate_fine(PART_W'(update2_slope_r) + (PART_W'(event_slip) <<< SAMPLE_SHIFT));
      drift_r <= update1_drift_r;
    end else if (advance4_valid_r) begin
      phase_r <= update1_phase_r + advance4_half_r;
      previous_trim_r <= advance1_trim_r;
    end
  end

  // round the prediction to the angle width
  assign phase_round = ROUND_W'(phase_r) + ROUND_W'(2 ** (FINE_SHIFT - 1));
  assign slope_round = ROUND_W'(slope_r) + ROUND_W'(2 ** (FINE_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      predicted_phase_r <= '0;
      predicted_slope_r <= '0;
    end else if (event_valid_r && !event_continue) begin
      predicted_phase_r <= '0;
      predicted_slope_r <= '0;
    end else if (advance5_valid_r) begin
      predicted_phase_r <= ANGLE_W'(phase_round[FINE_W-1:FINE_SHIFT]);
      predicted_slope_r <= (slope_round >>> FINE_SHIFT) > ROUND_W'(2 ** (ANGLE_W - 1) - 1)
                    ? {1'b0, {(ANGLE_W - 1) {1'b1}}} : ANGLE_W'(slope_round >>> FINE_SHIFT);
    end
  end

  // collect the descriptor fields and rounding bits the loops do not need
  logic unused_bits;
  assign unused_bits = ^{event_desc_r.nss_m1, event_desc_r.modu, event_desc_r.qr_bank,
                         phase_round[ROUND_W-1], phase_round[FINE_SHIFT-1:0]};

  assign o_predicted_phase = predicted_phase_r;
  assign o_predicted_slope = predicted_slope_r;
  assign o_prediction_busy = event_valid_r || advance1_valid_r || advance2_valid_r
                          || advance3_valid_r || advance4_valid_r || advance5_valid_r;
  assign o_trim_valid = trim_valid_r;
  assign o_trim_freq = trim_freq_r;
  assign o_trim_idx = trim_index_r;
  assign o_slip_valid = slip_valid_r;
  assign o_slip = slip_r;

`ifndef SYNTHESIS
  // track the outstanding slip from the request to the symbol that carries it
  logic              outstanding_r;
  logic signed [1:0] outstanding_slip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r      <= 1'b0;
      outstanding_slip_r <= '0;
    end else if (slip_valid_r) begin
      outstanding_r      <= 1'b1;
      outstanding_slip_r <= slip_r;
    end else if (event_valid_r &&
                 (event_desc_r.kind == SYM_HDR || event_start || event_slip != 2'sd0)) begin
      outstanding_r <= 1'b0;
    end
  end

  a_one_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slip_valid_r |-> !outstanding_r);

  a_slip_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid_r && event_data && (event_slip != 2'sd0) |->
      outstanding_r && (event_slip == outstanding_slip_r) && (event_slip == pending_slip_r));

  a_fit_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid_r && active_r |-> update_done_r);

  a_slip_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slip_valid_r |-> (slip_r == 2'sd1) || (slip_r == -2'sd1));

  // a data symbol carries a slip and sends the next trim at its first beat
  c_slip_with_trim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      event_valid_r && event_send && (event_slip != 2'sd0));
`endif

endmodule
