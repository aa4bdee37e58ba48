// Tone buffer release test

// release a held bank late
// Each step holds data symbol 2 of a packet in the tone buffer under TREADY low while the
// header symbols of the next packet drop. The held symbol is released gap cycles before
// header symbol 0 of the packet after that is accepted, whose header pass waits on its bank.
class oui_test_bank_window extends oui_test;
  localparam int HDR0_LAST = HDR_START + GI_LONG - WIN_BACKOFF + FFT_N - 1;

  int     n_steps;
  int     first_gap;
  int     calib_lead;
  int     pass_wait_max;

  // step 0 delays
  longint release_delay  = -1;
  longint accept_offset  = -1;

  int     n_placed       = 0;
  string  summary        = "";

  function new();
    super.new("bank_window");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    n_steps = env.cfg.arg_int("steps", 8);
    first_gap = env.cfg.arg_int("first_gap", 2);
    calib_lead = env.cfg.arg_int("calib_lead", 150);
    pass_wait_max = env.cfg.arg_int("pass_wait_max", 3000);
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 30000;
    for (int k = 0; k <= n_steps; k++) begin
      pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 6);
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      pkt.gap = 400;
      env.add_packet(pkt);
      if (k == n_steps) break;

      // The next packet meets a full tone buffer, so its header is never decoded.
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      pkt.gap = 400;
      pkt.hdr_timing = HDR_NEVER;
      env.add_packet(pkt);
    end
  endfunction

  // predict a strobe cycle
  function longint strobe_cycle(oui_env env, longint idx);
    longint newest;
    newest = env.timeline.count() - 1;
    if (idx <= newest) return env.timeline.cycle_of(idx);
    return env.timeline.cycle_of(newest) + SMP_PERIOD * (idx - newest);
  endfunction

  virtual task body(oui_env env);
    for (int k = 0; k < n_steps && !env.wd.fired; k++) begin
      sym_desc_t held;
      int beats;
      int next_tag;
      int gap;
      longint p0;
      longint hdr0_strobe;
      longint accept_pred;
      longint release_at;
      longint release_cycle;
      longint accept_cycle;
      longint pass_cycle;
      bit accept_bank;

      // hold TREADY after the header
      wait_headers(env, k + 1);
      env.wait_cycles(200);
      env.mon.hold = 1;
      beats = env.mon.n_beats;

      // wait for data symbol 2
      while (!(env.probe.tb_sym_valid && env.probe.tb_sym_desc.kind == SYM_DATA &&
               env.probe.tb_sym_desc.idx == 2) && !env.wd.fired)
      env.wait_cycles(1);
      held = env.probe.tb_sym_desc;
      oui_log::info($sformatf(
                    "step %0d: tag %0d data symbol 2 holds QR bank %0d under TREADY low",
                    k,
                    held.ctx.tag,
                    held.qr_bank
                    ));

      // find the next header pass
      while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_LTF &&
               env.probe.desc.idx == 0 && env.probe.desc.qr_bank == held.qr_bank &&
               env.probe.desc.ctx.tag != held.ctx.tag) && !env.wd.fired)
      env.wait_cycles(1);
      next_tag = int'(env.probe.desc.ctx.tag);
      p0 = env.timeline.full_index(int'(env.probe.desc.win)) + WIN_BACKOFF;
      hdr0_strobe = strobe_cycle(env, p0 + HDR0_LAST);

      // Place the release. Step 0 places it far ahead to measure the two delays.
      gap = first_gap + k - 1;
      if (k == 0) begin
        release_at  = strobe_cycle(env, p0 + calib_lead);
        accept_pred = -1;
      end else begin
        accept_pred = hdr0_strobe + accept_offset;
        release_at  = accept_pred - gap - release_delay;
      end
      if (env.sys.cycle >= release_at)
        oui_log::error($sformatf(
                       "step %0d: release cycle %0d passed before it was placed (cycle %0d)",
                       k,
                       release_at,
                       env.sys.cycle
                       ));
      while (env.sys.cycle < release_at && !env.wd.fired) env.wait_cycles(1);

      // check the hold, then release
      if (env.mon.n_beats != beats)
        oui_log::error($sformatf(
                       "step %0d: %0d beats left under TREADY low", k, env.mon.n_beats - beats));
      if (!(env.probe.tb_sym_valid && env.probe.tb_sym_desc == held))
        oui_log::error($sformatf(
                       "step %0d: the held symbol left the tone buffer before TREADY rose", k));
      env.mon.hold = 0;

      // watch release, accept and pass
      release_cycle = -1;
      accept_cycle = -1;
      pass_cycle = -1;
      while ((release_cycle < 0 || accept_cycle < 0 || pass_cycle < 0) && !env.wd.fired) begin
        if (release_cycle < 0 && env.probe.tb_release) release_cycle = env.sys.cycle;
        if (accept_cycle < 0 && env.probe.tone_valid && env.probe.tone.first &&
            env.probe.tone.desc.kind == SYM_HDR && env.probe.tone.desc.idx == 0 &&
            env.probe.tone.desc.ctx.tag == 4'(next_tag)) begin
          accept_cycle = env.sys.cycle;
          accept_bank  = env.probe.tone.desc.qr_bank;
        end
        if (pass_cycle < 0 && env.probe.qr_info[held.qr_bank].tag == 4'(next_tag) &&
            !env.probe.qr_info[held.qr_bank].mtf)
          pass_cycle = env.sys.cycle;
        if (accept_cycle >= 0 && pass_cycle < 0 && env.sys.cycle - accept_cycle == pass_wait_max)
          oui_log::error($sformatf(
                         "seed %0d step %0d: tag %0d header pass into bank %0d has not begun %0d cycles after its header symbol 0 was accepted at cycle %0d, the old symbol of tag %0d was released at cycle %0d",
                         env.cfg.seed,
                         k,
                         next_tag,
                         held.qr_bank,
                         pass_wait_max,
                         accept_cycle,
                         held.ctx.tag,
                         release_cycle
                         ));
        env.wait_cycles(1);
      end
      if (env.wd.fired) break;

      // check the pass and bank
      if (pass_cycle <= release_cycle)
        oui_log::error($sformatf(
                       "step %0d: the header pass into bank %0d began at cycle %0d, before the held symbol's release at %0d",
                       k,
                       held.qr_bank,
                       pass_cycle,
                       release_cycle
                       ));
      if (accept_bank != held.qr_bank)
        oui_log::error($sformatf(
                       "step %0d: header symbol 0 of tag %0d uses bank %0d, the held symbol bank %0d",
                       k,
                       next_tag,
                       accept_bank,
                       held.qr_bank
                       ));

      // measure or check the placement
      if (k == 0) begin
        release_delay = release_cycle - release_at;
        accept_offset = accept_cycle - hdr0_strobe;
        oui_log::info($sformatf(
                      "step 0: the held symbol is released %0d cycles after TREADY rises, header symbol 0 is accepted %0d cycles after its last strobe",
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
                         "step %0d: released %0d cycles before the acceptance, planned %0d",
                         k,
                         accept_cycle - release_cycle,
                         gap
                         ));
        else n_placed++;
        summary = {summary, $sformatf(" %0d:%0d", gap, pass_cycle - release_cycle)};
      end
      oui_log::info($sformatf(
                    "step %0d: released %0d cycles before header symbol 0 of tag %0d was accepted, its pass began %0d cycles after the release",
                    k,
                    accept_cycle - release_cycle,
                    next_tag,
                    pass_cycle - release_cycle
                    ));
    end
  endtask

  // check every step was placed
  virtual task check(oui_env env);
    if (n_placed != n_steps - 1)
      oui_log::error(
          $sformatf(
          "%0d of %0d steps released the held symbol on the planned cycle", n_placed, n_steps - 1));
    oui_log::info($sformatf(
                  "release cycles before the acceptance : pass start after the release,%0s", summary
                  ));
  endtask
endclass
