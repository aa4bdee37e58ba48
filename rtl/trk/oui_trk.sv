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
  logic                                                beat_valid_r;
  tone_beat_t                                          beat_r;

  // symbol being captured
  logic                                                track_r;
  trk_sym_t                                            sym_r;
  trk_sym_t                                            sym_nxt;
  logic         [SYMBOL_NUMBER_W-1:0]                  polarity_number;
  logic         [         PN_IDX_W:0]                  polarity_fold;
  logic         [       PN_IDX_W-1:0]                  polarity_idx;
  logic         [        COUNT_W-1:0]                  num_pilots;

  // pilot match
  pilot_bins_t                                         bin_list;
  logic                                                pilot_hit;
  logic         [    PILOT_IDX_W-1:0]                  pilot_m;

  // captured pilots in arrival order
  tone_word_t   [     MAX_PILOTS-1:0]                  capture_y_r;
  logic         [     MAX_PILOTS-1:0][PILOT_IDX_W-1:0] capture_m_r;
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
  logic         [    PILOT_IDX_W-1:0]                  issue_m;
  tone_t                                               issue_y;
  h_t           [    MAX_STREAMS-1:0]                  issue_h;
  logic         [    MAX_STREAMS-1:0]                  issue_neg;

  // pilot angles and fit
  logic         [          TAG_W-1:0]                  pass_tag_r;
  sym_kind_e                                           pass_kind_r;
  logic         [      SYM_IDX_W-1:0]                  pass_idx_r;
  logic                                                acc_valid;
  logic signed  [          ACC_W-1:0]                  acc_re;
  logic signed  [          ACC_W-1:0]                  acc_im;
  logic                                                angle_valid;
  logic signed  [        ANGLE_W-1:0]                  angle;
  logic         [        COUNT_W-1:0]                  angle_count_r;
  logic                                                angle_first;
  logic                                                angle_last;
  logic signed  [            K_W-1:0]                  angle_tone;
  pilot_tones_t                                        tone_list;
  logic                                                fit_valid;
  logic signed  [        ANGLE_W-1:0]                  fit_res_phase;
  logic signed  [        ANGLE_W-1:0]                  fit_res_slope;
  logic signed  [        ANGLE_W-1:0]                  fit_phase;
  logic signed  [        ANGLE_W-1:0]                  fit_slope;
  logic signed  [        ANGLE_W-1:0]                  hdr_phase_r;

  // loops
  logic signed  [        ANGLE_W-1:0]                  pred_phase;
  logic signed  [        ANGLE_W-1:0]                  pred_slope;
  logic                                                pred_busy;
  logic                                                corr_valid_r;
  trk_corr_t                                           corr_r;

  // register the tone beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_valid_r <= 1'b0;
    else beat_valid_r <= i_tone_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_tone_valid) beat_r <= i_tone;
  end

  // fold the polarity index mod 127, since 128 = 1 mod 127
  assign polarity_number = (beat_r.desc.kind == SYM_DATA) ? SYMBOL_NUMBER_W'(beat_r.desc.idx) + SYMBOL_NUMBER_W'(2)
                                                : SYMBOL_NUMBER_W'(beat_r.desc.idx);
  assign polarity_fold = (PN_IDX_W + 1)'(polarity_number[SYMBOL_NUMBER_W-1:PN_IDX_W]) + (PN_IDX_W + 1)'(polarity_number[PN_IDX_W-1:0]);
  assign polarity_idx = (polarity_fold >= (PN_IDX_W + 1)'(PN_LEN)) ? PN_IDX_W'(polarity_fold - (PN_IDX_W + 1)'(PN_LEN))
                                                       : PN_IDX_W'(polarity_fold);

  always_comb begin
    sym_nxt.tag     = beat_r.desc.ctx.tag;
    sym_nxt.kind    = beat_r.desc.kind;
    sym_nxt.idx     = beat_r.desc.idx;
    sym_nxt.nss_m1  = beat_r.desc.nss_m1;
    sym_nxt.bw40    = BW40_EN && beat_r.desc.ctx.bw40;
    sym_nxt.pol_neg = PN[polarity_idx];
  end

  // open a symbol at its first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (beat_valid_r && beat_r.first) begin
      track_r <= (beat_r.desc.kind == SYM_HDR) || (beat_r.desc.kind == SYM_DATA);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sym_r <= '0;
    else if (beat_valid_r && beat_r.first) sym_r <= sym_nxt;
  end

  assign num_pilots = sym_r.bw40 ? COUNT_W'(PILOTS_40) : COUNT_W'(PILOTS_20);

  // match the bin against the pilot bins of the bandwidth
  assign bin_list   = sym_r.bw40 ? PILOT_BINS_40 : PILOT_BINS_20;

  always_comb begin
    pilot_hit = 1'b0;
    pilot_m   = '0;
    for (int m = 0; m < MAX_PILOTS; m++) begin
      if ((COUNT_W'(m) < num_pilots) && (beat_r.bin == bin_list[m])) begin
        pilot_hit = 1'b1;
        pilot_m   = PILOT_IDX_W'(m);
      end
    end
  end

  // capture the pilots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_count_r <= '0;
    end else if (beat_valid_r && beat_r.first) begin
      capture_count_r <= '0;
    end else if (beat_valid_r && track_r && pilot_hit) begin
      capture_count_r <= capture_count_r + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r && track_r && pilot_hit && !beat_r.first) begin
      capture_y_r[capture_count_r[PILOT_IDX_W-1:0]] <= beat_r.data;
      capture_m_r[capture_count_r[PILOT_IDX_W-1:0]] <= pilot_m;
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
  assign issue_sum_first  = (sym_r.kind == SYM_HDR) ? issue_first : issue_term_first;
  assign issue_sum_last   = (sym_r.kind == SYM_HDR) ? issue_last : issue_term_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_pilot_r   <= '0;
      issue_antenna_r <= '0;
    end else if (beat_valid_r && beat_r.first) begin
      issue_pilot_r   <= '0;
      issue_antenna_r <= '0;
    end else if (issue_valid) begin
      issue_antenna_r <= issue_antenna_r + STREAM_W'(1);
      if (issue_antenna_r == STREAM_W'(NUM_ANT - 1)) issue_pilot_r <= issue_pilot_r + COUNT_W'(1);
    end
  end

  // select the tone, the channel and the signs of the term
  assign issue_m = capture_m_r[issue_pilot_r[PILOT_IDX_W-1:0]];
  assign issue_y = capture_y_r[issue_pilot_r[PILOT_IDX_W-1:0]][issue_antenna_r];

  always_comb begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      issue_neg[s] = PSI_NEG[issue_m][s] ^ sym_r.pol_neg;
      if (sym_r.kind == SYM_HDR) begin
        issue_h[s] = (s == 0) ? ltf_h_r[issue_m][issue_antenna_r] : '0;
      end else begin
        issue_h[s] = (s <= int'(sym_r.nss_m1)) ? mtf_h_r[issue_m][s][issue_antenna_r] : '0;
      end
    end
  end

  oui_trk_corr u_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_valid),
      .i_first(issue_sum_first),
      .i_last (issue_sum_last),
      .i_y    (issue_y),
      .i_h    (issue_h),
      .i_neg  (issue_neg),
      .o_valid(acc_valid),
      .o_re   (acc_re),
      .o_im   (acc_im)
  );

  // hold the symbol fields for the result
  always_ff @(posedge i_clk) begin
    if (issue_valid && issue_last) begin
      pass_tag_r  <= sym_r.tag;
      pass_kind_r <= sym_r.kind;
      pass_idx_r  <= sym_r.idx;
    end
  end

  oui_trk_angle u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(acc_valid),
      .i_re   (acc_re),
      .i_im   (acc_im),
      .o_valid(angle_valid),
      .o_angle(angle)
  );

  // keep the angle of a header sum
  always_ff @(posedge i_clk) begin
    if (angle_valid && (sym_r.kind == SYM_HDR)) hdr_phase_r <= angle;
  end

  // count the pilot angles of a symbol in arrival order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) angle_count_r <= '0;
    else if (angle_valid && angle_last) angle_count_r <= '0;
    else if (angle_valid) angle_count_r <= angle_count_r + COUNT_W'(1);
  end

  assign angle_first = (angle_count_r == '0);
  assign angle_last  = (sym_r.kind == SYM_HDR) || (angle_count_r == num_pilots - COUNT_W'(1));
  assign tone_list   = sym_r.bw40 ? PILOT_TONES_40 : PILOT_TONES_20;
  assign angle_tone  = tone_list[capture_m_r[angle_count_r[PILOT_IDX_W-1:0]]];

  oui_trk_fit u_fit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (angle_valid),
      .i_first     (angle_first),
      .i_last      (angle_last),
      .i_angle     (angle),
      .i_tone      (angle_tone),
      .i_bw40      (sym_r.bw40),
      .i_pred_phase(pred_phase),
      .i_pred_slope(pred_slope),
      .o_valid     (fit_valid),
      .o_res_phase (fit_res_phase),
      .o_res_slope (fit_res_slope),
      .o_phase     (fit_phase),
      .o_slope     (fit_slope)
  );

  oui_trk_loop u_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_loop_gain (i_cfg.loop_gain),
      .i_sym_valid (beat_valid_r && beat_r.first),
      .i_sym_desc  (beat_r.desc),
      .i_fit_valid (fit_valid),
      .i_res_phase (fit_res_phase),
      .i_res_slope (fit_res_slope),
      .o_pred_phase(pred_phase),
      .o_pred_slope(pred_slope),
      .o_pred_busy (pred_busy),
      .o_trim_valid(o_trim_valid),
      .o_trim_freq (o_trim_freq),
      .o_trim_idx  (o_trim_idx),
      .o_slip_valid(o_slip_valid),
      .o_slip      (o_slip)
  );

  // deliver the correction, a header with its summed angle and no slope
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) corr_valid_r <= 1'b0;
    else corr_valid_r <= fit_valid;
  end

  always_ff @(posedge i_clk) begin
    if (fit_valid) begin
      corr_r.tag   <= pass_tag_r;
      corr_r.kind  <= pass_kind_r;
      corr_r.idx   <= pass_idx_r;
      corr_r.phase <= (pass_kind_r == SYM_HDR) ? hdr_phase_r : fit_phase;
      corr_r.slope <= (pass_kind_r == SYM_HDR) ? '0 : fit_slope;
    end
  end

  assign o_corr_valid = corr_valid_r;
  assign o_corr       = corr_r;

  // exponents scale every term alike and leave the angle unchanged
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_pil.expo, beat_r.expo};

`ifndef SYNTHESIS
  // pilot count of a tracked symbol
  a_pilot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && beat_r.last && track_r |-> (capture_count_r == num_pilots));

  // the previous pass is complete before a new symbol opens
  a_pass_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && beat_r.first |-> !issue_valid);

  // the channel copy belongs to the symbol
  a_copy_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue_first |->
      (sym_r.tag == ((sym_r.kind == SYM_HDR) ? ltf_tag_r : mtf_tag_r)));

  // the prediction is in place before the pilots of its symbol
  a_pred_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid |-> !pred_busy);

  // pilot index in range
  a_pil_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pil_valid |-> (int'(i_pil.pilot) < MAX_PILOTS));
`endif

endmodule
