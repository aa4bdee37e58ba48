// Phase and timing loops

module oui_trk_loop
  import oui_pkg::*;
  import oui_trk_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [          7:0] i_loop_gain,
    // first beat of every symbol on the tone stream
    input  logic                        i_sym_valid,
    input  sym_desc_t                   i_sym_desc,
    // residual fit of the current symbol
    input  logic                        i_fit_valid,
    input  logic signed [  ANGLE_W-1:0] i_res_phase,
    input  logic signed [  ANGLE_W-1:0] i_res_slope,
    // prediction of the current symbol
    output logic signed [  ANGLE_W-1:0] o_pred_phase,
    output logic signed [  ANGLE_W-1:0] o_pred_slope,
    output logic                        o_pred_busy,
    // NCO trim
    output logic                        o_trim_valid,
    output logic signed [    NCO_W-1:0] o_trim_freq,
    output logic        [SMP_IDX_W-1:0] o_trim_idx,
    // window slip
    output logic                        o_slip_valid,
    output logic signed [          1:0] o_slip
);

  localparam int PART_W = FINE_W + 2;
  localparam int TPROD_W = ANGLE_W + RN_W + 1;
  localparam int MULT_W = 11;
  localparam int ADV_W = FINE_W + MULT_W + 1;
  localparam int HALF_SAMPLE = 2 ** (FINE_SHIFT + 8);
  localparam int SAMPLE_SHIFT = FINE_SHIFT + 9;
  localparam int ROUND_W = FINE_W + 1;

  typedef logic signed [FINE_W-1:0] fine_t;

  // gain fields
  typedef struct packed {
    logic [GAIN_W-1:0] kd;
    logic [GAIN_W-1:0] kt;
    logic [GAIN_W-1:0] ki;
    logic [GAIN_W-1:0] kp;
  } gain_t;

  // loop state
  logic                        active_r;
  logic        [    TAG_W-1:0] cur_tag_r;
  logic        [SYM_IDX_W-1:0] cur_idx_r;
  logic                        gi_short_r;
  gain_t                       gain_r;
  logic        [   FINE_W-1:0] ph_r;
  fine_t                       sl_r;
  fine_t                       dr_r;
  fine_t                       tp_r;
  logic signed [          1:0] q_r;

  // fit update
  logic                        upd0_valid_r;
  logic signed [  ANGLE_W-1:0] upd0_a_r;
  logic signed [  ANGLE_W-1:0] upd0_b_r;
  logic                        upd1_valid_r;
  logic        [   FINE_W-1:0] upd1_ph_r;
  logic signed [  TPROD_W-1:0] upd1_tprod_r;
  fine_t                       upd1_dr_r;
  logic signed [   PART_W-1:0] upd1_sl_r;
  logic                        upd2_valid_r;
  fine_t                       upd2_t_r;
  fine_t                       upd2_sl_r;
  logic signed [   PART_W-1:0] upd2_se;
  logic                        upd_done_r;
  logic signed [   PART_W-1:0] se_r;
  logic signed [          1:0] slip_dir;
  logic        [     RN_W-1:0] recip;
  logic signed [  TPROD_W-1:0] trim_round;

  // first beat of the next symbol
  logic                        ev_valid_r;
  sym_desc_t                   ev_desc_r;
  logic                        ev_data;
  logic                        ev_start;
  logic                        ev_cont;
  logic                        ev_send;
  logic signed [          1:0] ev_slip;

  // prediction
  logic                        adv1_valid_r;
  logic signed [          1:0] adv1_slip_r;
  fine_t                       adv1_ts_r;
  logic                        adv2_valid_r;
  logic signed [    ADV_W-1:0] adv2_p1_r;
  logic signed [    ADV_W-1:0] adv2_p2_r;
  logic                        adv3_valid_r;
  logic signed [    ADV_W-1:0] adv3_sum_r;
  logic                        adv4_valid_r;
  fine_t                       adv4_half_r;
  logic                        adv5_valid_r;
  logic signed [   MULT_W-1:0] span_now;
  logic signed [   MULT_W-1:0] span_prev;
  logic        [  ROUND_W-1:0] ph_round;
  logic signed [  ROUND_W-1:0] sl_round;
  logic signed [  ANGLE_W-1:0] pred_phase_r;
  logic signed [  ANGLE_W-1:0] pred_slope_r;

  // outputs
  logic                        trim_valid_r;
  fine_t                       trim_freq_r;
  logic        [SMP_IDX_W-1:0] trim_idx_r;
  logic                        slip_valid_r;
  logic signed [          1:0] slip_r;

  // saturate to the fine width
  function automatic fine_t sat_fine(input logic signed [PART_W-1:0] v);
    if (v > PART_W'(2 ** (FINE_W - 1) - 1)) return {1'b0, {(FINE_W - 1) {1'b1}}};
    if (v < -PART_W'(2 ** (FINE_W - 1))) return {1'b1, {(FINE_W - 1) {1'b0}}};
    return FINE_W'(v);
  endfunction

  // take the residual fit of a symbol in the loops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd0_valid_r <= 1'b0;
    else upd0_valid_r <= i_fit_valid && active_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_fit_valid) begin
      upd0_a_r <= i_res_phase;
      upd0_b_r <= i_res_slope;
    end
  end

  // apply the proportional and integral gains
  assign recip = gi_short_r ? RN_W'(RN_SHORT) : RN_W'(RN_LONG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd1_valid_r <= 1'b0;
    else upd1_valid_r <= upd0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (upd0_valid_r) begin
      upd1_ph_r <= ph_r + FINE_W'(FINE_W'(upd0_a_r) <<< (FINE_SHIFT - 1 - int'(gain_r.kp)));
      upd1_tprod_r <= upd0_a_r * $signed({1'b0, recip});
      upd1_dr_r <= sat_fine(
          PART_W'(dr_r) + (PART_W'(upd0_b_r) <<< (FINE_SHIFT - 3 - int'(gain_r.kd)))
      );
      upd1_sl_r <= PART_W'(sl_r) + (PART_W'(upd0_b_r) <<< (FINE_SHIFT - 1 - int'(gain_r.kt)));
    end
  end

  // round the trim, add the drift to the slope
  assign trim_round = upd1_tprod_r + (TPROD_W'(1) <<< (10 + int'(gain_r.ki)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd2_valid_r <= 1'b0;
    else upd2_valid_r <= upd1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (upd1_valid_r) begin
      upd2_t_r  <= FINE_W'(trim_round >>> (11 + int'(gain_r.ki)));
      upd2_sl_r <= sat_fine(upd1_sl_r + PART_W'(upd1_dr_r));
    end
  end

  // count the outstanding slip in the threshold test
  assign upd2_se = PART_W'(upd2_sl_r) + (PART_W'(q_r) <<< SAMPLE_SHIFT);

  always_ff @(posedge i_clk) begin
    if (upd2_valid_r) se_r <= upd2_se;
  end

  always_comb begin
    if (se_r > PART_W'(HALF_SAMPLE)) slip_dir = -2'sd1;
    else if (se_r < -PART_W'(HALF_SAMPLE)) slip_dir = 2'sd1;
    else slip_dir = 2'sd0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd_done_r <= 1'b0;
    else if (ev_valid_r) upd_done_r <= 1'b0;
    else if (upd2_valid_r) upd_done_r <= 1'b1;
  end

  // classify the next symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ev_valid_r <= 1'b0;
    else ev_valid_r <= i_sym_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_valid) ev_desc_r <= i_sym_desc;
  end

  assign ev_data = (ev_desc_r.kind == SYM_DATA);
  assign ev_start = ev_data && (ev_desc_r.idx == '0);
  assign ev_cont  = active_r && upd_done_r && ev_data && !ev_start
                 && (ev_desc_r.ctx.tag == cur_tag_r) && (ev_desc_r.idx == cur_idx_r + SYM_IDX_W'(1));
  assign ev_send = ev_cont && !ev_desc_r.last;
  assign ev_slip = ev_desc_r.slip;

  // start, continue or stop the loops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      q_r      <= '0;
    end else if (ev_valid_r) begin
      active_r <= ev_start || ev_cont;
      if (ev_send) q_r <= slip_dir;
      else q_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_valid_r) begin
      cur_tag_r <= ev_desc_r.ctx.tag;
      cur_idx_r <= ev_desc_r.idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gi_short_r <= 1'b0;
      gain_r     <= '0;
    end else if (ev_valid_r && ev_start) begin
      gi_short_r <= ev_desc_r.ctx.gi_short;
      gain_r     <= gain_t'(i_loop_gain);
    end
  end

  // send the trim and the slip decided from the previous symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_valid_r <= 1'b0;
      slip_valid_r <= 1'b0;
    end else begin
      trim_valid_r <= ev_valid_r && ev_send;
      slip_valid_r <= ev_valid_r && ev_send && (slip_dir != 2'sd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_valid_r && ev_send) begin
      trim_freq_r <= upd2_t_r;
      trim_idx_r  <= ev_desc_r.win + SMP_IDX_W'(TRIM_LEAD) + SMP_IDX_W'(slip_dir);
      slip_r      <= slip_dir;
    end
  end

  // weigh the two unlanded trims by the samples they span
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) adv1_valid_r <= 1'b0;
    else adv1_valid_r <= ev_valid_r && ev_cont;
  end

  always_ff @(posedge i_clk) begin
    if (ev_valid_r && ev_cont) begin
      adv1_slip_r <= ev_slip;
      adv1_ts_r   <= ev_send ? upd2_t_r : '0;
    end
  end

  assign span_now  = MULT_W'(2 * FFT_N) + (gi_short_r ? MULT_W'(2 * GI_SHORT) : MULT_W'(2 * GI_LONG))
                   + MULT_W'(2 * adv1_slip_r);
  assign span_prev = MULT_W'(TRIM_SPAN_X2) + MULT_W'(2 * adv1_slip_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adv2_valid_r <= 1'b0;
      adv3_valid_r <= 1'b0;
      adv4_valid_r <= 1'b0;
      adv5_valid_r <= 1'b0;
    end else begin
      adv2_valid_r <= adv1_valid_r;
      adv3_valid_r <= adv2_valid_r;
      adv4_valid_r <= adv3_valid_r;
      adv5_valid_r <= adv4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv1_valid_r) begin
      adv2_p1_r <= adv1_ts_r * span_now;
      adv2_p2_r <= tp_r * span_prev;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv2_valid_r) adv3_sum_r <= adv2_p1_r + adv2_p2_r;
  end

  always_ff @(posedge i_clk) begin
    if (adv3_valid_r) adv4_half_r <= FINE_W'((adv3_sum_r + ADV_W'(1)) >>> 1);
  end

  // update the loop state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ph_r <= '0;
      sl_r <= '0;
      dr_r <= '0;
      tp_r <= '0;
    end else if (ev_valid_r && ev_start) begin
      ph_r <= '0;
      sl_r <= '0;
      dr_r <= '0;
      tp_r <= '0;
    end else if (ev_valid_r && ev_cont) begin
      sl_r <= sat_fine(PART_W'(upd2_sl_r) + (PART_W'(ev_slip) <<< SAMPLE_SHIFT));
      dr_r <= upd1_dr_r;
    end else if (adv4_valid_r) begin
      ph_r <= upd1_ph_r + adv4_half_r;
      tp_r <= adv1_ts_r;
    end
  end

  // round the prediction to the angle width
  assign ph_round = ROUND_W'(ph_r) + ROUND_W'(2 ** (FINE_SHIFT - 1));
  assign sl_round = ROUND_W'(sl_r) + ROUND_W'(2 ** (FINE_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_phase_r <= '0;
      pred_slope_r <= '0;
    end else if (ev_valid_r && !ev_cont) begin
      pred_phase_r <= '0;
      pred_slope_r <= '0;
    end else if (adv5_valid_r) begin
      pred_phase_r <= ANGLE_W'(ph_round[FINE_W-1:FINE_SHIFT]);
      pred_slope_r <= (sl_round >>> FINE_SHIFT) > ROUND_W'(2 ** (ANGLE_W - 1) - 1)
                    ? {1'b0, {(ANGLE_W - 1) {1'b1}}} : ANGLE_W'(sl_round >>> FINE_SHIFT);
    end
  end

  // descriptor fields and rounding bits the loops do not need
  logic unused_bits;
  assign unused_bits = ^{ev_desc_r.nss_m1, ev_desc_r.modu, ev_desc_r.qr_bank, ph_round[ROUND_W-1],
                         ph_round[FINE_SHIFT-1:0]};

  assign o_pred_phase = pred_phase_r;
  assign o_pred_slope = pred_slope_r;
  assign o_pred_busy  = ev_valid_r || adv1_valid_r || adv2_valid_r || adv3_valid_r
                     || adv4_valid_r || adv5_valid_r;
  assign o_trim_valid = trim_valid_r;
  assign o_trim_freq = trim_freq_r;
  assign o_trim_idx = trim_idx_r;
  assign o_slip_valid = slip_valid_r;
  assign o_slip = slip_r;

`ifndef SYNTHESIS
  // outstanding slip, from the request to the symbol that carries it
  logic              outstanding_r;
  logic signed [1:0] outstanding_slip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r      <= 1'b0;
      outstanding_slip_r <= '0;
    end else if (slip_valid_r) begin
      outstanding_r      <= 1'b1;
      outstanding_slip_r <= slip_r;
    end else if (ev_valid_r && (ev_desc_r.kind == SYM_HDR || ev_start || ev_slip != 2'sd0)) begin
      outstanding_r <= 1'b0;
    end
  end

  a_one_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slip_valid_r |-> !outstanding_r);

  a_slip_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_valid_r && ev_data && (ev_slip != 2'sd0) |->
      outstanding_r && (ev_slip == outstanding_slip_r) && (ev_slip == q_r));

  a_fit_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_valid_r && active_r |-> upd_done_r);

  a_slip_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slip_valid_r |-> (slip_r == 2'sd1) || (slip_r == -2'sd1));

  // a data symbol carries a slip and sends the next trim at its first beat
  c_slip_with_trim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_valid_r && ev_send && (ev_slip != 2'sd0));
`endif

endmodule
