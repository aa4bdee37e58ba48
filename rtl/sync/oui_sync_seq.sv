// Synchronizer sequencer

module oui_sync_seq
  import oui_pkg::*;
  import oui_sync_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Only the search fields of the configuration are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                          i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          i_arm,
    // header state of the running packet
    input  logic                          i_hdr_accepted,
    input  logic        [      NSS_W-1:0] i_hdr_streams,
    // input stage
    input  logic                          i_accept,
    input  logic        [  SMP_IDX_W-1:0] i_accept_index,
    input  logic                          i_in_valid,
    input  logic        [  SMP_IDX_W-1:0] i_in_idx,
    output det_meta_t                     o_meta,
    // detector
    input  logic                          i_det_valid,
    // The threshold in the returned settings was used by the detector.
    // verilator lint_off UNUSEDSIGNAL
    input  det_meta_t                     i_det_meta,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          i_det_ok,
    input  logic                          i_det_periodic,
    input  logic                          i_det_dominant,
    input  logic signed [  DET_SUM_W-1:0] i_det_c_re,
    input  logic signed [  DET_SUM_W-1:0] i_det_c_im,
    input  logic        [  DET_SUM_W-1:0] i_det_p,
    // fine timing and fine CFO
    output logic                          o_abort,
    output logic                          o_tim_start,
    output logic        [  SMP_IDX_W-1:0] o_tim_start_index,
    output logic                          o_tim_bw40,
    output logic                          o_tim_open,
    output logic        [  SMP_IDX_W-1:0] o_tim_open_index,
    input  logic                          i_tim_done,
    input  logic                          i_tim_found,
    input  logic        [  SMP_IDX_W-1:0] i_tim_p0,
    input  logic        [  SMP_IDX_W-1:0] i_tim_decide_index,
    input  logic                          i_tim_early_fail,
    output logic                          o_fine_start,
    output logic        [  SMP_IDX_W-1:0] o_fine_p0,
    input  logic                          i_fine_done,
    input  logic signed [ FINE_SUM_W-1:0] i_fine_re,
    input  logic signed [ FINE_SUM_W-1:0] i_fine_im,
    // shared CORDIC
    output logic                          o_cordic_valid,
    output logic signed [CORDIC_IN_W-1:0] o_cordic_re,
    output logic signed [CORDIC_IN_W-1:0] o_cordic_im,
    input  logic                          i_cordic_valid,
    input  logic signed [    ANGLE_W-1:0] i_cordic_angle,
    // NCO and events
    output logic                          o_nco_clear,
    output logic                          o_nco_load,
    output logic                          o_nco_fine,
    output logic signed [      NCO_W-1:0] o_nco_freq,
    output logic                          o_gain_lock,
    output logic                          o_det_valid,
    output logic                          o_tim_valid,
    output logic                          o_fine_valid,
    output logic signed [    ANGLE_W-1:0] o_fine_angle,
    output logic                          o_fail_valid,
    output logic                          o_restart_valid,
    output sync_info_t                    o_info
);

  localparam int POWER_W = $bits(o_info.power);
  // a restart reaches the NCO commands three samples after its own at the minimum spacing
  localparam int RESTART_REACH = 3;

  localparam logic [SMP_IDX_W-1:0] TRAIN_END_2_INDEX = SMP_IDX_W'(TRAIN_END_2);
  localparam logic [SMP_IDX_W-1:0] TRAIN_END_4_INDEX = SMP_IDX_W'(TRAIN_END_4);
  localparam logic [DOMINANT_W-1:0] DOMINANT_FULL = DOMINANT_W'(DOMINANT_RUN);

  typedef enum logic [2:0] {
    ST_SEARCH  = 3'd0,
    ST_PACKET  = 3'd1,
    ST_REARM   = 3'd2,
    ST_RESTART = 3'd3,
    ST_SETTLE  = 3'd4
  } state_e;

  // search and packet state
  state_e                        state_r;
  logic                          epoch_r;
  logic        [  PLATEAU_W-1:0] run_r;
  logic        [  SMP_IDX_W-1:0] det_index_r;
  logic        [  SMP_IDX_W-1:0] p0_r;
  logic        [  SMP_IDX_W-1:0] rearm_index_r;
  logic                          clear_pending_r;
  logic                          open_wait_r;
  logic                          tim_open_r;
  logic        [  SMP_IDX_W-1:0] open_index_r;

  // restart check, one cycle behind the detector
  logic                          check_valid_r;
  logic                          check_ok_r;
  logic        [  DET_SUM_W-1:0] check_power_r;
  logic        [  PLATEAU_W-1:0] check_plateau_r;
  logic        [  SMP_IDX_W-1:0] check_index_r;
  logic                          check_periodic_r;
  logic                          check_dominant_r;
  logic                          check_span_r;
  logic                          check_train_r;
  logic        [  DET_SUM_W-1:0] reference_r;
  logic        [  PLATEAU_W-1:0] strong_run_r;
  logic        [ DOMINANT_W-1:0] dominant_run_r;
  logic        [  SMP_IDX_W-1:0] restart_index_r;
  logic                          settle_load_r;
  logic        [  SMP_IDX_W-1:0] settle_index_r;

  // training span, with the marks of the last two samples by index parity
  logic                          span_wait_r;
  logic                          span_r;
  logic        [            1:0] span_mark_r;
  logic                          train_done_r;
  logic        [            1:0] train_mark_r;

  // CFO progress
  logic                          coarse_wait_r;
  logic                          coarse_busy_r;
  logic                          coarse_ready_r;
  logic signed [      NCO_W-1:0] coarse_freq_r;
  logic                          fail_ahead_r;
  logic                          fine_busy_r;
  logic                          fine_ready_r;
  logic signed [      NCO_W-1:0] fine_total_r;

  // registered outputs
  logic                          abort_r;
  logic                          tim_start_r;
  logic                          tim_bw40_r;
  logic                          fine_start_r;
  logic                          cordic_valid_r;
  logic signed [CORDIC_IN_W-1:0] cordic_re_r;
  logic signed [CORDIC_IN_W-1:0] cordic_im_r;
  logic                          nco_clear_r;
  logic                          nco_load_r;
  logic                          nco_fine_r;
  logic signed [      NCO_W-1:0] nco_freq_r;
  logic                          gain_lock_r;
  logic                          det_valid_r;
  logic                          tim_valid_r;
  logic                          fine_valid_r;
  logic signed [    ANGLE_W-1:0] fine_angle_r;
  logic                          fail_valid_r;
  logic                          restart_valid_r;
  sync_info_t                    info_r;

  // decisions of this cycle
  logic                          det_effective;
  logic        [  PLATEAU_W-1:0] run_nxt;
  logic        [  PLATEAU_W-1:0] plateau_min;
  logic                          detect;
  logic        [  SMP_IDX_W-1:0] lead;
  logic                          tim_fail;
  logic                          tim_pass;
  logic                          fail;
  logic                          clear_now;
  logic                          coarse_take;
  logic                          plateau_end;
  logic                          coarse_due;
  logic                          fine_due;
  logic signed [      NCO_W-1:0] coarse_freq;
  logic signed [      NCO_W-1:0] fine_freq;
  logic                          search_ok;
  logic                          arm_effective;
  logic                          in_packet;
  logic                          stronger;
  logic        [  PLATEAU_W-1:0] strong_run_nxt;
  logic        [ DOMINANT_W-1:0] dominant_run_nxt;
  logic                          part_pass;
  logic                          restart_take;
  logic                          restart_early;
  logic                          restart_apply;
  logic                          settle_end;
  logic        [   SETTLE_W-1:0] settle_length;
  logic        [  SMP_IDX_W-1:0] packet_sample;
  logic                          span_mark;
  logic                          span_start;
  logic                          span_sample;
  logic                          train_mark;
  logic                          train_end;
  logic                          train_sample;

  // mark each sample with the search state
  assign search_ok = i_cfg.enable && (BW40_EN || !i_cfg.bw40);

  always_comb begin
    o_meta.idx     = i_in_idx;
    o_meta.search  = (state_r == ST_SEARCH) && search_ok;
    o_meta.epoch   = epoch_r;
    o_meta.bw40    = i_cfg.bw40;
    o_meta.thr     = i_cfg.det_thr;
    o_meta.plateau = i_cfg.plateau_len;
    o_meta.ratio   = i_cfg.restart_ratio;
  end

  // an arm while searching or settling only clears the NCO
  assign arm_effective = i_arm && (state_r != ST_SEARCH) && (state_r != ST_SETTLE);
  assign in_packet = (state_r == ST_PACKET) || (state_r == ST_RESTART);

  // count the plateau and detect
  assign det_effective     = i_det_valid && i_det_meta.search && (i_det_meta.epoch == epoch_r) &&
                       (state_r == ST_SEARCH);
  assign run_nxt = !(det_effective && i_det_ok) ? '0 : (&run_r) ? run_r : run_r + 1'b1;
  assign plateau_min = (i_det_meta.plateau == '0) ? PLATEAU_W'(1) : i_det_meta.plateau;
  assign detect = det_effective && i_det_ok && (run_nxt >= plateau_min);

  // hold the detector result of each sample for the restart check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= i_det_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_ok_r       <= 1'b0;
      check_periodic_r <= 1'b0;
      check_dominant_r <= 1'b0;
      check_span_r     <= 1'b0;
      check_train_r    <= 1'b0;
      check_power_r    <= '0;
      check_plateau_r  <= '0;
      check_index_r    <= '0;
    end else if (i_det_valid) begin
      check_ok_r       <= i_det_ok;
      check_periodic_r <= i_det_periodic;
      check_dominant_r <= i_det_dominant;
      check_span_r     <= span_sample;
      check_train_r    <= train_sample;
      check_power_r    <= i_det_p >> i_det_meta.ratio;
      check_plateau_r  <= plateau_min;
      check_index_r    <= i_det_meta.idx;
    end
  end

  // mark the first span sample as it arrives
  assign packet_sample = i_in_idx - p0_r;
  assign span_mark = span_wait_r && (packet_sample == SMP_IDX_W'(TRAIN_START));

  // mark the samples that may end the training span, with the header state of their cycle
  always_comb begin
    train_mark = 1'b0;
    if (i_hdr_accepted) begin
      if (i_hdr_streams == NSS_W'(0)) train_mark = 1'b1;
      else if (i_hdr_streams == NSS_W'(1)) train_mark = (packet_sample >= TRAIN_END_2_INDEX);
      else train_mark = (packet_sample >= TRAIN_END_4_INDEX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_mark_r  <= '0;
      train_mark_r <= '0;
    end else if (i_in_valid) begin
      span_mark_r[i_in_idx[0]]  <= span_mark;
      train_mark_r[i_in_idx[0]] <= train_mark;
    end
  end

  // The marks of a sample are read with its detector result, 19 cycles on. By then the next
  // sample may have arrived, but not the one after it, which reuses the slot.
  assign span_start    = span_wait_r && span_mark_r[i_det_meta.idx[0]];
  assign span_sample   = span_start || span_r;
  assign train_end    = span_sample && train_mark_r[i_det_meta.idx[0]];
  assign train_sample = span_sample && !train_done_r && !train_end;

  // start the span once per packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_wait_r <= 1'b0;
      span_r      <= 1'b0;
    end else if (arm_effective || fail || restart_apply) begin
      span_wait_r <= 1'b0;
      span_r      <= 1'b0;
    end else if (tim_pass) begin
      span_wait_r <= 1'b1;
    end else if (i_det_valid && span_start) begin
      span_wait_r <= 1'b0;
      span_r      <= 1'b1;
    end
  end

  // end the training span once per packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) train_done_r <= 1'b0;
    else if (arm_effective || fail || restart_apply) train_done_r <= 1'b0;
    else if (i_det_valid && train_end) train_done_r <= 1'b1;
  end

  // Follow the window power while searching, so that the reference holds P[n_d] from the
  // detection on without a load on the detection path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reference_r <= '0;
    else if (i_det_valid && (state_r == ST_SEARCH)) reference_r <= i_det_p;
  end

  // count a plateau of a stronger packet and its dominant run
  assign stronger = check_ok_r && (check_power_r > reference_r);
  assign strong_run_nxt = !((state_r == ST_PACKET) && stronger) ? '0 :
                          (&strong_run_r) ? strong_run_r : strong_run_r + 1'b1;
  assign dominant_run_nxt = !((state_r == ST_PACKET) && stronger && check_dominant_r) ? '0 :
                            (dominant_run_r == DOMINANT_FULL) ? dominant_run_r :
                                                                dominant_run_r + 1'b1;

  // test the part of the packet and decide the restart
  assign part_pass = check_train_r ? (dominant_run_nxt == DOMINANT_FULL) : check_periodic_r;
  assign restart_take = check_valid_r && (state_r == ST_PACKET) && stronger &&
                        (strong_run_nxt >= check_plateau_r) && part_pass &&
                        !arm_effective && !fail;

  // end the packet four samples later, then hold the search off while the AGC settles
  assign restart_apply = i_accept && (state_r == ST_RESTART) &&
                         (i_accept_index == restart_index_r) && !arm_effective;
  assign settle_end = i_accept && (state_r == ST_SETTLE) && !settle_load_r &&
                      (i_accept_index == settle_index_r);
  assign settle_length = (i_cfg.agc_settle == '0) ? SETTLE_W'(1) : i_cfg.agc_settle;

  // judge the fine timing result
  assign lead = i_tim_p0 - det_index_r;
  assign tim_fail = i_tim_done && (state_r == ST_PACKET) &&
                    (!i_tim_found || (lead < SMP_IDX_W'(TIM_MIN_LEAD)));
  assign tim_pass = i_tim_done && (state_r == ST_PACKET) && !tim_fail && !arm_effective;
  assign fail = tim_fail && !arm_effective;

  // let a restart that comes in time bring back a coarse load held for a false alarm
  assign restart_early = (check_index_r - det_index_r) <= SMP_IDX_W'(COARSE_LOAD - RESTART_REACH);

  // open the fine timing window where the plateau ends
  assign plateau_end = i_det_valid && (state_r == ST_PACKET) && open_wait_r && !i_det_ok;

  // pick the sample for each NCO action
  assign clear_now   = i_accept && (clear_pending_r || i_arm || restart_apply || settle_end ||
                                    ((state_r == ST_REARM) && (i_accept_index == rearm_index_r)));
  assign coarse_take = i_det_valid && (state_r == ST_PACKET) && coarse_wait_r &&
                       (i_det_meta.idx == det_index_r + SMP_IDX_W'(COARSE_END));
  assign coarse_due  = i_accept && in_packet && coarse_ready_r && !fail_ahead_r &&
                       (i_accept_index == det_index_r + SMP_IDX_W'(COARSE_LOAD));
  assign fine_due    = i_accept && in_packet && fine_ready_r &&
                       (i_accept_index == p0_r + SMP_IDX_W'(FINE_CFO_LAND));

  // scale the angles to NCO increments
  assign coarse_freq = NCO_W'(i_cordic_angle) <<< COARSE_GAIN;
  assign fine_freq = NCO_W'(i_cordic_angle) <<< FINE_GAIN;

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_SEARCH;
      epoch_r         <= 1'b0;
      run_r           <= '0;
      strong_run_r    <= '0;
      dominant_run_r  <= '0;
      settle_load_r   <= 1'b0;
      clear_pending_r <= 1'b0;
    end else begin
      if (i_det_valid) run_r <= run_nxt;
      if (check_valid_r) begin
        strong_run_r   <= strong_run_nxt;
        dominant_run_r <= dominant_run_nxt;
      end
      if (arm_effective) begin
        state_r <= ST_SEARCH;
      end else if (fail) begin
        state_r <= ST_REARM;
      end else if (detect) begin
        state_r <= ST_PACKET;
        epoch_r <= !epoch_r;
      end else if (restart_take) begin
        state_r <= ST_RESTART;
      end else if (restart_apply) begin
        state_r <= ST_SETTLE;
      end else if (settle_end || (clear_now && (state_r == ST_REARM))) begin
        state_r <= ST_SEARCH;
      end
      settle_load_r <= restart_apply;
      if (i_accept) clear_pending_r <= 1'b0;
      else if (i_arm) clear_pending_r <= 1'b1;
    end
  end

  // hold the sample indices of the packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_index_r     <= '0;
      open_index_r    <= '0;
      p0_r            <= '0;
      rearm_index_r   <= '0;
      restart_index_r <= '0;
      settle_index_r  <= '0;
    end else begin
      if (detect) det_index_r <= i_det_meta.idx;
      if (plateau_end) open_index_r <= i_det_meta.idx;
      if (tim_pass) p0_r <= i_tim_p0;
      if (fail) rearm_index_r <= i_tim_decide_index + SMP_IDX_W'(REARM_DELAY);
      if (restart_take) restart_index_r <= check_index_r + SMP_IDX_W'(RESTART_DELAY);
      if (settle_load_r) settle_index_r <= restart_index_r + settle_length;
    end
  end

  // Hold the coarse load back from a first hit that must end as a false alarm before the
  // load sample. The decision itself comes up to three samples after that load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fail_ahead_r <= 1'b0;
    else if (arm_effective || fail || restart_apply || detect) fail_ahead_r <= 1'b0;
    else if (restart_take && restart_early) fail_ahead_r <= 1'b0;
    else if (i_tim_early_fail && (state_r == ST_PACKET)) fail_ahead_r <= 1'b1;
  end

  // track CFO progress through the packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_wait_r    <= 1'b0;
      coarse_wait_r  <= 1'b0;
      coarse_busy_r  <= 1'b0;
      coarse_ready_r <= 1'b0;
      fine_busy_r    <= 1'b0;
      fine_ready_r   <= 1'b0;
    end else if (arm_effective || fail || restart_apply) begin
      open_wait_r    <= 1'b0;
      coarse_wait_r  <= 1'b0;
      coarse_busy_r  <= 1'b0;
      coarse_ready_r <= 1'b0;
      fine_busy_r    <= 1'b0;
      fine_ready_r   <= 1'b0;
    end else begin
      if (detect) open_wait_r <= 1'b1;
      else if (plateau_end) open_wait_r <= 1'b0;
      if (detect) coarse_wait_r <= 1'b1;
      else if (coarse_take) coarse_wait_r <= 1'b0;
      if (coarse_take) coarse_busy_r <= 1'b1;
      else if (i_cordic_valid) coarse_busy_r <= 1'b0;
      if (i_cordic_valid && coarse_busy_r) coarse_ready_r <= 1'b1;
      else if (coarse_due) coarse_ready_r <= 1'b0;
      if (i_fine_done && (state_r == ST_PACKET)) fine_busy_r <= 1'b1;
      else if (i_cordic_valid) fine_busy_r <= 1'b0;
      if (i_cordic_valid && fine_busy_r) fine_ready_r <= 1'b1;
      else if (fine_due) fine_ready_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cordic_valid && coarse_busy_r) coarse_freq_r <= coarse_freq;
    if (i_cordic_valid && fine_busy_r) begin
      fine_total_r <= coarse_freq_r + fine_freq;
      fine_angle_r <= i_cordic_angle;
    end
  end

  // feed the shared CORDIC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cordic_valid_r <= 1'b0;
    else
      cordic_valid_r <= !arm_effective && !fail &&
                        (coarse_take || (i_fine_done && (state_r == ST_PACKET)));
  end

  always_ff @(posedge i_clk) begin
    if (coarse_take) begin
      cordic_re_r <= CORDIC_IN_W'(i_det_c_re);
      cordic_im_r <= CORDIC_IN_W'(i_det_c_im);
    end else if (i_fine_done) begin
      cordic_re_r <= CORDIC_IN_W'(i_fine_re);
      cordic_im_r <= CORDIC_IN_W'(i_fine_im);
    end
  end

  // NCO commands ride with the accepted sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nco_clear_r <= 1'b0;
      nco_load_r  <= 1'b0;
      nco_fine_r  <= 1'b0;
      nco_freq_r  <= '0;
    end else begin
      nco_clear_r <= clear_now;
      nco_load_r  <= !clear_now && (coarse_due || fine_due) && !fail;
      nco_fine_r  <= !clear_now && !coarse_due && fine_due && !fail;
      if (coarse_due) nco_freq_r <= coarse_freq_r;
      else if (fine_due) nco_freq_r <= fine_total_r;
    end
  end

  // report events, gain lock and packet information
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r         <= 1'b0;
      tim_open_r      <= 1'b0;
      tim_start_r     <= 1'b0;
      tim_bw40_r      <= 1'b0;
      fine_start_r    <= 1'b0;
      gain_lock_r     <= 1'b0;
      det_valid_r     <= 1'b0;
      tim_valid_r     <= 1'b0;
      fine_valid_r    <= 1'b0;
      fail_valid_r    <= 1'b0;
      restart_valid_r <= 1'b0;
      info_r          <= '0;
    end else begin
      abort_r         <= arm_effective || fail || restart_take;
      tim_open_r      <= plateau_end && !arm_effective && !fail;
      tim_start_r     <= detect;
      fine_start_r    <= tim_pass;
      det_valid_r     <= detect;
      tim_valid_r     <= tim_pass;
      fine_valid_r    <= i_cordic_valid && fine_busy_r && !arm_effective && !fail;
      fail_valid_r    <= fail;
      restart_valid_r <= restart_apply;
      if (arm_effective || fail || restart_apply) gain_lock_r <= 1'b0;
      else if (detect) gain_lock_r <= 1'b1;
      if (detect) begin
        tim_bw40_r   <= i_det_meta.bw40;
        info_r.power <= POWER_W'(i_det_p);
      end
      if (tim_pass) info_r.p0 <= i_tim_p0;
      if (coarse_due && !clear_now && !fail) info_r.coarse_freq <= coarse_freq_r;
      if (i_cordic_valid && fine_busy_r && !arm_effective && !fail) info_r.fine_freq <= fine_freq;
    end
  end

  assign o_abort           = abort_r;
  assign o_tim_start       = tim_start_r;
  assign o_tim_start_index = det_index_r;
  assign o_tim_bw40        = tim_bw40_r;
  assign o_tim_open        = tim_open_r;
  assign o_tim_open_index  = open_index_r;
  assign o_fine_start      = fine_start_r;
  assign o_fine_p0         = p0_r;
  assign o_cordic_valid    = cordic_valid_r;
  assign o_cordic_re       = cordic_re_r;
  assign o_cordic_im       = cordic_im_r;
  assign o_nco_clear       = nco_clear_r;
  assign o_nco_load        = nco_load_r;
  assign o_nco_fine        = nco_fine_r;
  assign o_nco_freq        = nco_freq_r;
  assign o_gain_lock       = gain_lock_r;
  assign o_det_valid       = det_valid_r;
  assign o_tim_valid       = tim_valid_r;
  assign o_fine_valid      = fine_valid_r;
  assign o_fine_angle      = fine_angle_r;
  assign o_fail_valid      = fail_valid_r;
  assign o_restart_valid   = restart_valid_r;
  assign o_info            = info_r;

`ifndef SYNTHESIS
  // the coarse CFO is ready before its load sample
  a_coarse_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept && (state_r == ST_PACKET) && (coarse_wait_r || coarse_busy_r) |->
      (i_accept_index != det_index_r + SMP_IDX_W'(COARSE_LOAD)));

  // the fine CFO is ready before its load sample
  a_fine_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept && in_packet && fine_busy_r |->
      (i_accept_index != p0_r + SMP_IDX_W'(FINE_CFO_LAND)));

  // a fine estimate in flight at a restart belongs to a sample before the decision
  a_restart_fine_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_take && fine_busy_r |->
      (check_index_r - (p0_r + SMP_IDX_W'(FINE_LAST))) inside {[1 : (1 << (SMP_IDX_W - 1)) - 1]});

  // the restart is decided before its end sample arrives, and no CORDIC result is left
  a_restart_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_take |->
      !(i_accept && (i_accept_index == check_index_r + SMP_IDX_W'(RESTART_DELAY))));

  a_restart_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_apply |-> !coarse_busy_r && !fine_busy_r);

  // restart and false alarm never end the same packet
  a_restart_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(restart_valid_r && fail_valid_r));

  // a false alarm is decided before its re-arm sample arrives
  a_rearm_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail |-> !(i_accept && (i_accept_index == i_tim_decide_index + SMP_IDX_W'(REARM_DELAY))));

  // a first hit held as a false alarm comes before the coarse load and ends as one
  a_fail_ahead_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tim_early_fail && (state_r == ST_PACKET) |-> coarse_wait_r || coarse_busy_r || coarse_ready_r);

  a_fail_ahead_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tim_done && (state_r == ST_PACKET) && fail_ahead_r |-> tim_fail);

  // a restart is decided before the sample it reaches is accepted
  a_restart_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_take |-> ((i_in_idx - check_index_r) < SMP_IDX_W'(RESTART_REACH)) &&
      !(i_accept && (i_accept_index == check_index_r + SMP_IDX_W'(RESTART_REACH))));

  // the two CORDIC requests never meet
  a_cordic_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(coarse_busy_r && fine_busy_r));

  // gain lock is high exactly while a packet is in progress
  a_gain_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gain_lock == in_packet);

  // the marks of a sample are still in their slots when its detector result arrives
  logic [SMP_IDX_W-1:0] span_slot_index[2];

  always_ff @(posedge i_clk) begin
    if (i_in_valid) span_slot_index[i_in_idx[0]] <= i_in_idx;
  end

  a_span_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det_valid |-> (span_slot_index[i_det_meta.idx[0]] == i_det_meta.idx));

  // the span starts once per timed packet, at its packet sample TRAIN_START
  a_span_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det_valid && span_start |->
      in_packet && ((i_det_meta.idx - p0_r) == SMP_IDX_W'(TRAIN_START)));

  // the latch runs once per packet and ends with it
  a_span_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(span_wait_r && span_r));

  a_span_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (span_wait_r || span_r) |-> in_packet);

  // the training span ends once
  a_train_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_train_r |-> check_span_r);

  a_train_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) train_done_r |-> span_r);

  // the dominant run saturates and never outruns the restart count
  a_dominant_run_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dominant_run_r <= DOMINANT_FULL);

  a_dominant_run_strong :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PLATEAU_W'(dominant_run_r) <= strong_run_r);

  // a restart in the training span needs a full dominant run, and elsewhere the periodicity
  // test
  a_train_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_take && check_train_r |-> check_dominant_r &&
      (dominant_run_r >= DOMINANT_FULL - 1'b1));

  a_periodic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_take && !check_train_r |-> check_periodic_r);

  // the reference of a running packet is its power at detection, above the detector floor
  a_reference_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_PACKET) |-> (reference_r >= DET_SUM_W'(DET_P_MIN)));

  a_reference_detection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_packet |-> (reference_r == info_r.power[DET_SUM_W-1:0]));

  // the fine mark comes only with a load
  a_nco_fine_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nco_fine |-> o_nco_load);
`endif

endmodule
