// Design review tests

// Row 14: an old symbol released a few cycles before the next packet's symbol is accepted
class oui_test_bank_window extends oui_test;
  // each step is a held packet, a packet lost under the hold and the packet that waits
  int               n_steps;
  int               first_gap;
  int               calib_lead;

  // per step
  int               held_tag        [$];
  int               waiting_tag     [$];

  // timing of the first step, taken as the reference for the others
  longint           release_delay   = -1;
  longint           accept_offset   = -1;

  // results
  int               n_window        = 0;
  string            summary         = "";

  function new();
    super.new("bank_window");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    n_steps = env.cfg.arg_int("steps", 9);
    first_gap = env.cfg.arg_int("first_gap", 1);
    calib_lead = env.cfg.arg_int("calib_lead", 150);
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 30000;
    for (int k = 0; k <= n_steps; k++) begin
      pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 6);
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      pkt.gap = 400;
      env.add_packet(pkt);
      if (k == n_steps) break;

      // Its header symbols reach a full tone buffer, so it is never decoded. Take its return
      // plan back, because the agent hands the plans out in decoding order.
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      pkt.gap = 400;
      pkt.hdr_timing = HDR_NEVER;
      env.add_packet(pkt);
      void'(env.hdr.plan_timing.pop_back());
      void'(env.hdr.plan_delay.pop_back());
      void'(env.hdr.plan_bad.pop_back());
      void'(env.hdr.plan_may_fail.pop_back());
    end
  endfunction

  // predicted strobe cycle of a set index, from the newest strobe
  function longint strobe_cycle(oui_env env, longint idx);
    longint newest;
    newest = env.timeline.count() - 1;
    if (idx <= newest) return env.timeline.cycle_of(idx);
    return env.timeline.cycle_of(newest) + SMP_PERIOD * (idx - newest);
  endfunction

  virtual task body(oui_env env);
    int decoded;
    decoded = 0;
    for (int k = 0; k < n_steps && !env.wd.fired; k++) begin
      sym_desc_t held;
      int beats;
      int next_tag;
      longint p0;
      longint hdr_end_strobe;
      longint accept_pred;
      longint release_at;
      longint release_cycle;
      longint accept_cycle;
      longint pass_cycle;
      int gap;
      bit pass_bank;
      bit calibrating;

      // hold TREADY from the end of the held packet's header, before its first data beat
      wait_headers(env, decoded + 1);
      decoded++;
      env.wait_cycles(200);
      env.mon.hold = 1;
      beats = env.mon.n_beats;

      // the det freezes in data symbol 2 once the buffer holds symbols 0 and 1
      while (!(env.probe.tb_sym_valid && env.probe.tb_sym_desc.kind == SYM_DATA &&
               env.probe.tb_sym_desc.idx == 2) && !env.wd.fired)
      env.wait_cycles(1);
      held = env.probe.tb_sym_desc;
      held_tag.push_back(int'(held.ctx.tag));
      oui_log::info($sformatf(
                    "step %0d: tag %0d data symbol 2 holds QR bank %0d under TREADY low",
                    k,
                    held.ctx.tag,
                    held.qr_bank
                    ));

      // the next header pass into that bank comes with the next packet's long symbol 0
      while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_LTF &&
               env.probe.desc.idx == 0 && env.probe.desc.qr_bank == held.qr_bank &&
               env.probe.desc.ctx.tag != held.ctx.tag) && !env.wd.fired)
      env.wait_cycles(1);
      next_tag = int'(env.probe.desc.ctx.tag);
      waiting_tag.push_back(next_tag);
      p0 = env.timeline.full_index(int'(env.probe.desc.win)) + WIN_BACKOFF;
      hdr_end_strobe = strobe_cycle(env, p0 + HDR_START + GI_LONG - WIN_BACKOFF + FFT_N - 1);

      // place the release, early on the first step, which measures the delays
      calibrating = (k == 0);
      gap = first_gap + k - 1;
      if (calibrating) begin
        release_at = strobe_cycle(env, p0 + calib_lead);
        accept_pred = -1;
      end else begin
        accept_pred = hdr_end_strobe + accept_offset;
        release_at = accept_pred - gap - release_delay;
      end
      if (env.sys.cycle >= release_at)
        oui_log::error($sformatf(
                       "step %0d: release cycle %0d already passed at %0d", k, release_at,
                       env.sys.cycle));
      while (env.sys.cycle < release_at && !env.wd.fired) env.wait_cycles(1);
      if (env.mon.n_beats != beats)
        oui_log::error($sformatf(
                       "step %0d: %0d beats left under TREADY low", k, env.mon.n_beats - beats));
      if (!(env.probe.tb_sym_valid && env.probe.tb_sym_desc == held))
        oui_log::error($sformatf("step %0d: held symbol left the tone buffer before the release",
                                 k));
      env.mon.hold = 0;

      // watch the held symbol's release, the waiting pass and the new symbol's acceptance
      release_cycle = -1;
      accept_cycle = -1;
      pass_cycle = -1;
      while ((release_cycle < 0 || accept_cycle < 0 || pass_cycle < 0) && !env.wd.fired) begin
        if (release_cycle < 0 && env.probe.tb_release) release_cycle = env.sys.cycle;
        if (accept_cycle < 0 && env.probe.tone_valid && env.probe.tone.first &&
            env.probe.tone.desc.kind == SYM_HDR && env.probe.tone.desc.idx == 0 &&
            env.probe.tone.desc.ctx.tag == 4'(next_tag)) begin
          accept_cycle = env.sys.cycle;
          pass_bank = env.probe.tone.desc.qr_bank;
        end
        if (pass_cycle < 0 && env.probe.qr_info[held.qr_bank].tag == 4'(next_tag) &&
            !env.probe.qr_info[held.qr_bank].mtf)
          pass_cycle = env.sys.cycle;
        env.wait_cycles(1);
      end
      if (env.wd.fired) break;

      if (calibrating) begin
        release_delay = release_cycle - release_at;
        accept_offset = accept_cycle - hdr_end_strobe;
        oui_log::info($sformatf(
                      "step 0: held symbol released %0d cycles after TREADY rose, header symbol 0 accepted %0d cycles after its last strobe",
                      release_delay,
                      accept_offset
                      ));
      end else begin
        if (accept_cycle != accept_pred)
          oui_log::error($sformatf(
                         "step %0d: header symbol 0 accepted at cycle %0d, predicted %0d",
                         k,
                         accept_cycle,
                         accept_pred
                         ));
        if (accept_cycle - release_cycle != gap)
          oui_log::error($sformatf(
                         "step %0d: release %0d cycles before the acceptance, planned %0d",
                         k,
                         accept_cycle - release_cycle,
                         gap
                         ));
        else n_window++;
        summary = {summary, $sformatf(" %0d:%0d", gap, pass_cycle - release_cycle)};
      end
      if (pass_bank != held.qr_bank)
        oui_log::error($sformatf(
                       "step %0d: the waiting pass took bank %0d, the held symbol uses bank %0d",
                       k,
                       pass_bank,
                       held.qr_bank
                       ));
      if (pass_cycle <= release_cycle)
        oui_log::error($sformatf(
                       "step %0d: the header pass into bank %0d began at cycle %0d, before the held symbol's release at %0d",
                       k,
                       held.qr_bank,
                       pass_cycle,
                       release_cycle
                       ));
      oui_log::info($sformatf(
                    "step %0d: released %0d cycles before header symbol 0 of tag %0d was accepted, its pass began %0d cycles after the release",
                    k,
                    accept_cycle - release_cycle,
                    next_tag,
                    pass_cycle - release_cycle
                    ));
    end
  endtask

  virtual task check(oui_env env);
    if (n_window != n_steps - 1)
      oui_log::error($sformatf(
                     "%0d of %0d steps placed the release on the planned cycle", n_window,
                     n_steps - 1));
    oui_log::info($sformatf(
                  "release cycles before the acceptance : pass start after the release,%0s",
                  summary));
  endtask
endclass
