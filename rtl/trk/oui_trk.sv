// Pilot phase tracker

module oui_trk
  import oui_pkg::*;
  import oui_trk_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // tone stream
    input  logic                        i_tone_valid,
    input  tone_beat_t                  i_tone,
    // pilot channel
    input  logic                        i_pil_valid,
    input  pilot_h_t                    i_pil,
    // configuration
    input  cfg_t                        i_cfg,
    // correction to the detector
    output logic                        o_corr_valid,
    output trk_corr_t                   o_corr,
    // NCO trim
    output logic                        o_trim_valid,
    output logic signed [    NCO_W-1:0] o_trim_freq,
    output logic        [SMP_IDX_W-1:0] o_trim_idx,
    // window slip
    output logic                        o_slip_valid,
    output logic signed [          1:0] o_slip
);

  localparam int COUNT_W = PILOT_IDX_W + 1;
  localparam int SYMBOL_NUMBER_W = SYM_IDX_W + 1;

  // input beat
  logic                                                beat_valid;
  tone_beat_t                                          beat;

  // symbol being captured
  logic                                                track_r;
  trk_sym_t                                            symbol_r;
  trk_sym_t                                            symbol_nxt;
  logic         [SYMBOL_NUMBER_W-1:0]                  polarity_number;
  logic         [         PN_IDX_W:0]                  polarity_fold;
  logic         [       PN_IDX_W-1:0]                  polarity_index;
  logic         [        COUNT_W-1:0]                  num_pilots;

  // pilot match
  pilot_bins_t                                         bin_list;
  logic                                                pilot_hit;
  logic         [    PILOT_IDX_W-1:0]                  pilot_number;

  // captured pilots in arrival order
  tone_word_t   [     MAX_PILOTS-1:0]                  capture_y_r;
  logic         [     MAX_PILOTS-1:0][PILOT_IDX_W-1:0] capture_number_r;
  logic         [        COUNT_W-1:0]                  capture_count_r;

  // pilot channel copies
  h_t           [     MAX_PILOTS-1:0][    NUM_ANT-1:0] ltf_h_r;
  h_word_t      [     MAX_PILOTS-1:0]                  mtf_h_r;
  logic         [          TAG_W-1:0]                  ltf_tag_r;
  logic         [          TAG_W-1:0]                  mtf_tag_r;

  // term issue
  logic         [        COUNT_W-1:0]                  issue_pilot_r;
  logic         [       STREAM_W-1:0]                  issue_antenna_r;
  logic                                                issue_valid;
  logic                                                issue_first;
  logic                                                issue_last;
  logic                                                issue_term_first;
  logic                                                issue_term_last;
  logic                                                issue_sum_first;
  logic                                                issue_sum_last;
  logic         [    PILOT_IDX_W-1:0]                  issue_number;
  tone_t                                               issue_y;
  h_t           [    MAX_STREAMS-1:0]                  issue_h;
  logic         [    MAX_STREAMS-1:0]                  issue_negate;

  // pilot angles and fit
  logic         [          TAG_W-1:0]                  pass_tag_r;
  sym_kind_e                                           pass_kind_r;
  logic         [      SYM_IDX_W-1:0]                  pass_index_r;
  logic                                                sum_valid;
  logic signed  [          ACC_W-1:0]                  sum_re;
  logic signed  [          ACC_W-1:0]                  sum_im;
  logic                                                angle_valid;
  logic signed  [        ANGLE_W-1:0]                  angle;
  logic         [        COUNT_W-1:0]                  angle_count_r;
  logic                                                angle_first;
  logic                                                angle_last;
  logic signed  [            K_W-1:0]                  angle_tone;
  pilot_tones_t                                        tone_list;
  logic                                                fit_valid;
  logic signed  [        ANGLE_W-1:0]                  fit_residual_phase;
  logic signed  [        ANGLE_W-1:0]                  fit_residual_slope;
  logic signed  [        ANGLE_W-1:0]                  fit_phase;
  logic signed  [        ANGLE_W-1:0]                  fit_slope;
  logic signed  [        ANGLE_W-1:0]                  header_phase_r;

  // loops
  logic signed  [        ANGLE_W-1:0]                  predicted_phase;
  logic signed  [        ANGLE_W-1:0]                  predicted_slope;
  logic                                                prediction_busy;
  logic                                                correction_valid_r;
  trk_corr_t                                           correction_r;

  // register the tone beat
  oui_tone_beat_register u_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tone_valid),
      .i_beat (i_tone),
      .o_valid(beat_valid),
      .o_beat (beat)
  );

  // fold the polarity index mod 127, since 128 = 1 mod 127
  assign polarity_number = (beat.desc.kind == SYM_DATA) ? SYMBOL_NUMBER_W'(beat.desc.idx) + SYMBOL_NUMBER_W'(2)
                                                : SYMBOL_NUMBER_W'(beat.desc.idx);
  assign polarity_fold = (PN_IDX_W + 1)'(polarity_number[SYMBOL_NUMBER_W-1:PN_IDX_W]) + (PN_IDX_W + 1)'(polarity_number[PN_IDX_W-1:0]);
  assign polarity_index = (polarity_fold >= (PN_IDX_W + 1)'(PN_LEN)) ? PN_IDX_W'(polarity_fold - (PN_IDX_W + 1)'(PN_LEN))
                                                       : PN_IDX_W'(polarity_fold);

  always_comb begin
    symbol_nxt.tag     = beat.desc.ctx.tag;
    symbol_nxt.kind    = beat.desc.kind;
    symbol_nxt.idx     = beat.desc.idx;
    symbol_nxt.nss_m1  = beat.desc.nss_m1;
    symbol_nxt.bw40    = BW40_EN && beat.desc.ctx.bw40;
    symbol_nxt.pol_neg = PN[polarity_index];
  end

  // open a symbol at its first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (beat_valid && beat.first) begin
      track_r <= (beat.desc.kind == SYM_HDR) || (beat.desc.kind == SYM_DATA);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) symbol_r <= '0;
    else if (beat_valid && beat.first) symbol_r <= symbol_nxt;
  end

  assign num_pilots = symbol_r.bw40 ? COUNT_W'(PILOTS_40) : COUNT_W'(PILOTS_20);

  // match the bin against the pilot bins of the bandwidth
  assign bin_list   = symbol_r.bw40 ? PILOT_BINS_40 : PILOT_BINS_20;

  always_comb begin
    pilot_hit = 1'b0;
    pilot_number = '0;
    for (int m = 0; m < MAX_PILOTS; m++) begin
      if ((COUNT_W'(m) < num_pilots) && (beat.bin == bin_list[m])) begin
        pilot_hit = 1'b1;
        pilot_number = PILOT_IDX_W'(m);
      end
    end
  end

  // capture the pilots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_count_r <= '0;
    end else if (beat_valid && beat.first) begin
      capture_count_r <= '0;
    end else if (beat_valid && track_r && pilot_hit) begin
      capture_count_r <= capture_count_r + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid && track_r && pilot_hit && !beat.first) begin
      capture_y_r[capture_count_r[PILOT_IDX_W-1:0]] <= beat.data;
    end
  end

  // Reset the pilot numbers, because they select the channel and the signs in every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_number_r <= '0;
    end else if (beat_valid && track_r && pilot_hit && !beat.first) begin
      capture_number_r[capture_count_r[PILOT_IDX_W-1:0]] <= pilot_number;
    end
  end

  // keep the pilot channel of each pass
  always_ff @(posedge i_clk) begin
    if (i_pil_valid && !i_pil.mtf) begin
      for (int a = 0; a < NUM_ANT; a++) ltf_h_r[i_pil.pilot][a] <= i_pil.h[0][a];
      ltf_tag_r <= i_pil.tag;
    end
    if (i_pil_valid && i_pil.mtf) begin
      mtf_h_r[i_pil.pilot] <= i_pil.h;
      mtf_tag_r            <= i_pil.tag;
    end
  end

  // issue one term per cycle, pilot by pilot in arrival order
  assign issue_valid      = (issue_pilot_r < capture_count_r);
  assign issue_first      = (issue_pilot_r == '0) && (issue_antenna_r == '0);
  assign issue_last       = (issue_pilot_r == num_pilots - COUNT_W'(1)) && issue_term_last;
  assign issue_term_first = (issue_antenna_r == '0);
  assign issue_term_last  = (issue_antenna_r == STREAM_W'(NUM_ANT - 1));

  // sum a header over all its pilots, a data symbol pilot by pilot
  assign issue_sum_first  = (symbol_r.kind == SYM_HDR) ? issue_first : issue_term_first;
  assign issue_sum_last   = (symbol_r.kind == SYM_HDR) ? issue_last : issue_term_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_pilot_r   <= '0;
      issue_antenna_r <= '0;
    end else if (beat_valid && beat.first) begin
      issue_pilot_r   <= '0;
      issue_antenna_r <= '0;
    end else if (issue_valid) begin
      issue_antenna_r <= issue_antenna_r + STREAM_W'(1);
      if (issue_antenna_r == STREAM_W'(NUM_ANT - 1)) issue_pilot_r <= issue_pilot_r + COUNT_W'(1);
    end
  end

  // select the tone, the channel and the signs of the term
  assign issue_number = capture_number_r[issue_pilot_r[PILOT_IDX_W-1:0]];
  assign issue_y = capture_y_r[issue_pilot_r[PILOT_IDX_W-1:0]][issue_antenna_r];

  always_comb begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      issue_negate[s] = PSI_NEG[issue_number][s] ^ symbol_r.pol_neg;
      if (symbol_r.kind == SYM_HDR) begin
        issue_h[s] = (s == 0) ? ltf_h_r[issue_number][issue_antenna_r] : '0;
      end else begin
        issue_h[s] = (s <= int'(symbol_r.nss_m1)) ? mtf_h_r[issue_number][s][issue_antenna_r] : '0;
      end
    end
  end

  oui_trk_corr u_corr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue_valid),
      .i_first (issue_sum_first),
      .i_last  (issue_sum_last),
      .i_y     (issue_y),
      .i_h     (issue_h),
      .i_negate(issue_negate),
      .o_valid (sum_valid),
      .o_re    (sum_re),
      .o_im    (sum_im)
  );

  // hold the symbol fields for the result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_tag_r   <= '0;
      pass_kind_r  <= SYM_LTF;
      pass_index_r <= '0;
    end else if (issue_valid && issue_last) begin
      pass_tag_r   <= symbol_r.tag;
      pass_kind_r  <= symbol_r.kind;
      pass_index_r <= symbol_r.idx;
    end
  end

  oui_trk_angle u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_valid),
      .i_re   (sum_re),
      .i_im   (sum_im),
      .o_valid(angle_valid),
      .o_angle(angle)
  );

  // keep the angle of a header sum
  always_ff @(posedge i_clk) begin
    if (angle_valid && (symbol_r.kind == SYM_HDR)) header_phase_r <= angle;
  end

  // count the pilot angles of a symbol in arrival order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) angle_count_r <= '0;
    else if (angle_valid && angle_last) angle_count_r <= '0;
    else if (angle_valid) angle_count_r <= angle_count_r + COUNT_W'(1);
  end

  assign angle_first = (angle_count_r == '0);
  assign angle_last  = (symbol_r.kind == SYM_HDR) || (angle_count_r == num_pilots - COUNT_W'(1));
  assign tone_list   = symbol_r.bw40 ? PILOT_TONES_40 : PILOT_TONES_20;
  assign angle_tone  = tone_list[capture_number_r[angle_count_r[PILOT_IDX_W-1:0]]];

  oui_trk_fit u_fit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (angle_valid),
      .i_first          (angle_first),
      .i_last           (angle_last),
      .i_angle          (angle),
      .i_tone           (angle_tone),
      .i_bw40           (symbol_r.bw40),
      .i_predicted_phase(predicted_phase),
      .i_predicted_slope(predicted_slope),
      .o_valid          (fit_valid),
      .o_residual_phase (fit_residual_phase),
      .o_residual_slope (fit_residual_slope),
      .o_phase          (fit_phase),
      .o_slope          (fit_slope)
  );

  oui_trk_loop u_loop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_loop_gain      (i_cfg.loop_gain),
      .i_symbol_valid   (beat_valid && beat.first),
      .i_symbol_desc    (beat.desc),
      .i_fit_valid      (fit_valid),
      .i_residual_phase (fit_residual_phase),
      .i_residual_slope (fit_residual_slope),
      .o_predicted_phase(predicted_phase),
      .o_predicted_slope(predicted_slope),
      .o_prediction_busy(prediction_busy),
      .o_trim_valid     (o_trim_valid),
      .o_trim_freq      (o_trim_freq),
      .o_trim_idx       (o_trim_idx),
      .o_slip_valid     (o_slip_valid),
      .o_slip           (o_slip)
  );

  // deliver the correction, a header with its summed angle and no slope
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) correction_valid_r <= 1'b0;
    else correction_valid_r <= fit_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      correction_r.tag  <= '0;
      correction_r.kind <= SYM_LTF;
      correction_r.idx  <= '0;
    end else if (fit_valid) begin
      correction_r.tag   <= pass_tag_r;
      correction_r.kind  <= pass_kind_r;
      correction_r.idx   <= pass_index_r;
      correction_r.phase <= (pass_kind_r == SYM_HDR) ? header_phase_r : fit_phase;
      correction_r.slope <= (pass_kind_r == SYM_HDR) ? '0 : fit_slope;
    end
  end

  assign o_corr_valid = correction_valid_r;
  assign o_corr       = correction_r;

  // exponents scale every term alike and leave the angle unchanged
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_pil.expo, beat.expo};

`ifndef SYNTHESIS
  // pilot count of a tracked symbol
  a_pilot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && beat.last && track_r |-> (capture_count_r == num_pilots));

  // the previous pass is complete before a new symbol opens
  a_pass_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && beat.first |-> !issue_valid);

  // the channel copy belongs to the symbol
  a_copy_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue_first |->
      (symbol_r.tag == ((symbol_r.kind == SYM_HDR) ? ltf_tag_r : mtf_tag_r)));

  // the prediction is in place before the pilots of its symbol
  a_prediction_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid |-> !prediction_busy);

  // pilot index in range
  a_pilot_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pil_valid |-> (int'(i_pil.pilot) < MAX_PILOTS));
`endif

endmodule
