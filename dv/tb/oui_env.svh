// Top-level environment

typedef class oui_test;

class oui_env;

  virtual oui_sys_if   sys;
  virtual oui_smp_if   smp_vif;
  virtual oui_llr_if   llr_vif;
  virtual oui_hdr_if   hdr_vif;
  virtual oui_apb_if   apb_vif;
  virtual oui_probe_if probe;

  oui_tb_cfg           cfg;
  oui_regs             regs;
  oui_timeline         timeline;
  oui_scoreboard       sb;
  oui_latency_monitor  lat;
  oui_hdr_agent        hdr;
  oui_model            model;
  oui_smp_driver       drv;
  oui_llr_monitor      mon;
  oui_apb_driver       apb;
  oui_watchdog         wd;
  oui_coverage         cov;
  oui_checkpoint       chk              [rec_kind_e];

  oui_pkt_item         pkts             [         $];

  // reset control
  int                  rst_hold                       = 0;
  bit                  rst_n_now                      = 0;
  bit                  touch_after_reset              = 0;
  longint              reset_end_cycle                = -1;
  oui_apb_op           touch_read;

  // planned register writes
  int                  cfg_smp          [         $];
  int                  cfg_bw40         [         $];
  int                  cfg_gi_short     [         $];

  // counts from the DUT
  int                  n_tb_drop                      = 0;

  function new(virtual oui_sys_if sys, virtual oui_smp_if smp_vif, virtual oui_llr_if llr_vif,
               virtual oui_hdr_if hdr_vif, virtual oui_apb_if apb_vif, virtual oui_probe_if probe);
    this.sys = sys;
    this.smp_vif = smp_vif;
    this.llr_vif = llr_vif;
    this.hdr_vif = hdr_vif;
    this.apb_vif = apb_vif;
    this.probe = probe;

    cfg = new;
    regs = new;
    timeline = new;
    sb = new(cfg);
    lat = new(cfg, timeline);
    hdr = new(hdr_vif, probe, cfg, timeline);
    model = new(cfg, sb, lat, hdr);
    hdr.model = model;
    model.timeline = timeline;
    regs.model = model;
    drv = new(smp_vif, cfg, timeline);
    drv.model = model;
    mon = new(llr_vif, cfg, sb, lat, hdr);
    apb = new(apb_vif, cfg, regs);
    wd = new;
    cov = new(this);
    oui_recorder::create(sys, smp_vif, llr_vif, hdr_vif, apb_vif);
    sys.rst_n = 1'b0;
  endfunction

  // Keep the descriptor fields in the order of the model records.
  string desc_label[$] = '{
      "tag",
      "bw40",
      "gi_short",
      "smooth",
      "sigma2_floor",
      "llr_scale",
      "kind",
      "idx",
      "win",
      "slip",
      "nss_m1",
      "mod",
      "last",
      "qr_bank"
  };
  int desc_width[$] = '{
      TAG_W,
      1,
      1,
      1,
      FLOOR_W,
      SCALE_W,
      3,
      SYM_IDX_W,
      SMP_IDX_W,
      2,
      NSS_W,
      2,
      1,
      1
  };

  function void push_desc(oui_rec rec, sym_desc_t desc);
    rec.v.push_back(int'(desc.ctx.tag));
    rec.v.push_back(int'(desc.ctx.bw40));
    rec.v.push_back(int'(desc.ctx.gi_short));
    rec.v.push_back(int'(desc.ctx.smooth));
    rec.v.push_back(int'(desc.ctx.sigma2_floor));
    rec.v.push_back(int'(desc.ctx.llr_scale));
    rec.v.push_back(int'(desc.kind));
    rec.v.push_back(int'(desc.idx));
    rec.v.push_back(int'(desc.win));
    rec.v.push_back(int'(desc.slip));
    rec.v.push_back(int'(desc.nss_m1));
    rec.v.push_back(int'(desc.modu));
    rec.v.push_back(int'(desc.last));
    rec.v.push_back(int'(desc.qr_bank));
  endfunction

  function oui_rec new_rec(longint now);
    oui_rec rec;
    rec = new;
    rec.cycle = now;
    return rec;
  endfunction

  // build the checkpoints
  function void build_checkpoints();
    string tone_label[$];
    int tone_width[$];
    string sync_label[$];
    string pil_label[$];
    int pil_width[$];
    string tb_sym_label[$];
    int tb_sym_width[$];

    // Compare sync events on the o_info they leave. The model appends the event sample,
    // which is logged and not compared.
    sync_label = '{"p0", "power", "coarse_freq", "fine_freq", "fine_angle", "sample"};
    chk[REC_DET] =
        new("sync.det", REC_DET, cfg.chk_sync, 1, cfg, sync_label, '{16, 32, NCO_W, NCO_W, 0, 0});
    chk[REC_TIM] =
        new("sync.tim", REC_TIM, cfg.chk_sync, 1, cfg, sync_label, '{16, 32, NCO_W, NCO_W, 0, 0});
    chk[REC_COARSE] =
        new("sync.coarse", REC_COARSE, cfg.chk_sync, 1, cfg, sync_label, '{0, 0, NCO_W, 0, 0, 0});
    chk[REC_FINE] = new("sync.fine", REC_FINE, cfg.chk_sync, 1, cfg, sync_label,
                        '{16, 32, NCO_W, NCO_W, ANGLE_W, 0});
    chk[REC_FAIL] =
        new("sync.fail", REC_FAIL, cfg.chk_sync, 0, cfg, sync_label, '{16, 32, NCO_W, NCO_W, 0, 0});
    chk[REC_GAIN] = new("gain_lock", REC_GAIN, cfg.chk_sync, 1, cfg, '{"level"}, '{1});
    chk[REC_RESTART] = new("sync.restart", REC_RESTART, cfg.chk_sync, 0, cfg, sync_label,
                           '{16, 32, NCO_W, NCO_W, 0, 0});

    // time the sync events
    chk[REC_DET].set_timing(timeline, 5, 0, 21);
    chk[REC_TIM].set_timing(timeline, 5, 7, 31);
    chk[REC_FINE].set_timing(timeline, 5, -9, 41);
    chk[REC_RESTART].set_timing(timeline, 5, 0, 1);

    // check the tone stream
    tone_label = '{
        "bin",
        "first",
        "last",
        "expo",
        "re0",
        "im0",
        "re1",
        "im1",
        "re2",
        "im2",
        "re3",
        "im3",
        "tag",
        "bw40",
        "gi_short",
        "smooth",
        "sigma2_floor",
        "llr_scale",
        "kind",
        "idx",
        "win",
        "slip",
        "nss_m1",
        "mod",
        "last",
        "qr_bank"
    };
    tone_width = '{
        BIN_W,
        1,
        1,
        EXP_W,
        TONE_W,
        TONE_W,
        TONE_W,
        TONE_W,
        TONE_W,
        TONE_W,
        TONE_W,
        TONE_W,
        TAG_W,
        1,
        1,
        1,
        FLOOR_W,
        SCALE_W,
        3,
        SYM_IDX_W,
        SMP_IDX_W,
        2,
        NSS_W,
        2,
        1,
        1
    };
    chk[REC_TONE] = new("fft.tone", REC_TONE, cfg.chk_tone, 1, cfg, tone_label, tone_width);

    // check tracking and noise
    chk[REC_CORR] = new(
        "trk.corr",
        REC_CORR,
        cfg.chk_corr,
        1,
        cfg,
        '{"tag", "kind", "idx", "phase", "slope"},
        '{TAG_W, 3, SYM_IDX_W, ANGLE_W, ANGLE_W}
    );
    chk[REC_TRIM] =
        new("trk.trim", REC_TRIM, cfg.chk_corr, 0, cfg, '{"freq", "idx"}, '{NCO_W, SMP_IDX_W});
    chk[REC_SLIP] = new("trk.slip", REC_SLIP, cfg.chk_corr, 0, cfg, '{"slip"}, '{2});
    chk[REC_SIGMA2] = new("chest.sigma2", REC_SIGMA2, cfg.chk_misc, 1, cfg, '{"sigma2"}, '{32});

    // check derotated samples
    chk[REC_ROT] = new(
        "cfo.rot",
        REC_ROT,
        cfg.chk_tone,
        1,
        cfg,
        '{"idx", "re0", "im0", "re1", "im1", "re2", "im2", "re3", "im3"},
        '{SMP_IDX_W, SMP_W, SMP_W, SMP_W, SMP_W, SMP_W, SMP_W, SMP_W, SMP_W}
    );

    // check descriptors and training events
    chk[REC_DESC] = new("ctl.desc", REC_DESC, cfg.chk_misc, 1, cfg, desc_label, desc_width);
    chk[REC_FLUSH] = new("fft.flush", REC_FLUSH, cfg.chk_misc, 1, cfg, desc_label, desc_width);
    chk[REC_TRAIN] = new(
        "ctl.train",
        REC_TRAIN,
        cfg.chk_misc,
        0,
        cfg,
        '{"tag", "n_ltf_log2", "nss_m1", "qr_bank"},
        '{TAG_W, 2, NSS_W, 1}
    );
    chk[REC_H_PASS] = new(
        "chest.pass",
        REC_H_PASS,
        cfg.chk_misc,
        1,
        cfg,
        '{"tag", "n_ltf_log2", "nss_m1", "qr_bank", "mtf", "expo"},
        '{TAG_W, 2, NSS_W, 1, 1, EXP_W}
    );
    // check the pilot channel
    pil_label = '{"mtf", "tag", "pilot", "expo"};
    pil_width = '{1, TAG_W, PILOT_IDX_W, EXP_W};
    for (int c = 0; c < H_COLS; c++)
    for (int a = 0; a < NUM_ANT; a++) begin
      pil_label.push_back($sformatf("h%0d%0d.re", c, a));
      pil_label.push_back($sformatf("h%0d%0d.im", c, a));
      pil_width.push_back(H_W);
      pil_width.push_back(H_W);
    end
    chk[REC_PIL] = new("chest.pil", REC_PIL, cfg.chk_misc, 1, cfg, pil_label, pil_width);

    // Check tone buffer symbols only without drops, because the model takes every symbol in.
    tb_sym_label = '{"expo"};
    tb_sym_width = '{EXP_W};
    foreach (desc_label[i]) begin
      tb_sym_label.push_back(desc_label[i]);
      tb_sym_width.push_back(desc_width[i]);
    end
    chk[REC_TB_SYM] = new(
        "fft.tb_sym",
        REC_TB_SYM,
        cfg.chk_misc && !cfg.allow_drop,
        1,
        cfg,
        tb_sym_label,
        tb_sym_width
    );
    model.chk = chk;
  endfunction

  // add a packet
  function void add_packet(oui_pkt_item pkt);
    int ret;
    pkt.index = pkts.size();
    pkts.push_back(pkt);
    oui_dpi_scn_gap(pkt.gap);
    if (pkt.overlap > 0) oui_dpi_scn_overlap(pkt.overlap);
    foreach (pkt.tx_gain_x1000[t])
    if (pkt.tx_gain_x1000[t] != 1000) oui_dpi_scn_tx_gain(t, pkt.tx_gain_x1000[t]);
    ret = oui_dpi_scn_packet(
        pkt.bw40,
        pkt.gi_short,
        pkt.nss,
        pkt.modu,
        pkt.len,
        pkt.chan,
        pkt.chan_seed,
        pkt.snr_x100,
        pkt.level_x100,
        pkt.cfo_hz,
        pkt.cfo_ltf_hz,
        pkt.sfo_ppm_x100,
        pkt.data_seed
    );
    if (ret < 0) oui_log::error($sformatf("model refused %0s", pkt.describe()));
    pkt.p0 = ret;

    // keep early strobes out
    if (ret >= 0) begin
      drv.busy_first.push_back(ret - 400);
      drv.busy_last.push_back(
          ret + MTF_START + MTF_LEN * 4 +
                              pkt.len * ((pkt.gi_short ? GI_SHORT : GI_LONG) + FFT_N) + 200);
    end

    // plan the header return
    if (pkt.hdr_timing inside {HDR_LATE, HDR_NEVER})
      oui_dpi_scn_hdr_plan(pkt.index, HDR_PLAN_TIMEOUT);
    else if (pkt.hdr_bad) oui_dpi_scn_hdr_plan(pkt.index, HDR_PLAN_INVALID);
    else oui_dpi_scn_hdr_plan(pkt.index, HDR_PLAN_ACCEPT);
    hdr.add_plan(pkt.index, ret, pkt.hdr_timing, pkt.hdr_delay, pkt.hdr_bad, pkt.hdr_may_fail);
    oui_log::info($sformatf("scenario %0s", pkt.describe()));
  endfunction

  // collect the generator's register writes
  function void plan_stream();
    int smp;
    int bw40;
    int gi_short;
    for (int i = 0; oui_dpi_scn_cfg_write(i, smp, bw40, gi_short) != 0; i++) begin
      cfg_smp.push_back(smp);
      cfg_bw40.push_back(bw40);
      cfg_gi_short.push_back(gi_short);
    end
  endfunction

  // write the planned CTRL fields
  function void auto_cfg();
    bit [31:0] word;
    if (!cfg.auto_cfg || cfg_smp.size() == 0) return;
    if (drv.next < cfg_smp[0] - 16) return;
    word = regs.word_with(oui_regs::F_BW40, cfg_bw40[0]);
    word[2] = 1'(cfg_gi_short[0]);
    void'(apb.write(oui_regs::CTRL, word));
    oui_log::info($sformatf(
                  "CTRL write %0h before set %0d (bw40 %0d gi_short %0d)",
                  word,
                  cfg_smp[0],
                  cfg_bw40[0],
                  cfg_gi_short[0]
                  ));
    void'(cfg_smp.pop_front());
    void'(cfg_bw40.pop_front());
    void'(cfg_gi_short.pop_front());
  endfunction

  // pass probe events on
  function void take_probe_events(longint now);
    // pass sync events
    while (probe.event_q.size() > 0) begin
      oui_rec rec;
      int kind;
      kind = int'(probe.event_q[0].kind);
      rec = new;
      rec.cycle = now;
      rec.v = '{
          int'(probe.event_q[0].p0),
          int'(probe.event_q[0].power),
          int'(probe.event_q[0].coarse),
          int'(probe.event_q[0].fine),
          int'(probe.event_q[0].angle)
      };
      void'(probe.event_q.pop_front());
      if (kind == int'(probe.EV_DROP)) n_tb_drop++;
      else if (chk.exists(rec_kind_e'(kind))) chk[rec_kind_e'(kind)].put_dut(rec);
    end

    // pass tone beats
    while (probe.tone_q.size() > 0) begin
      tone_beat_t tone;
      oui_rec rec;
      tone = probe.tone_q.pop_front();
      rec = new;
      rec.cycle = now;
      rec.v = '{int'(tone.bin), int'(tone.first), int'(tone.last), int'(tone.expo)};
      for (int a = 0; a < NUM_ANT; a++) begin
        rec.v.push_back(int'(tone.data[a].re));
        rec.v.push_back(int'(tone.data[a].im));
      end
      rec.v.push_back(int'(tone.desc.ctx.tag));
      rec.v.push_back(int'(tone.desc.ctx.bw40));
      rec.v.push_back(int'(tone.desc.ctx.gi_short));
      rec.v.push_back(int'(tone.desc.ctx.smooth));
      rec.v.push_back(int'(tone.desc.ctx.sigma2_floor));
      rec.v.push_back(int'(tone.desc.ctx.llr_scale));
      rec.v.push_back(int'(tone.desc.kind));
      rec.v.push_back(int'(tone.desc.idx));
      rec.v.push_back(int'(tone.desc.win));
      rec.v.push_back(int'(tone.desc.slip));
      rec.v.push_back(int'(tone.desc.nss_m1));
      rec.v.push_back(int'(tone.desc.modu));
      rec.v.push_back(int'(tone.desc.last));
      rec.v.push_back(int'(tone.desc.qr_bank));
      chk[REC_TONE].put_dut(rec);
    end

    // pass derotated samples
    while (probe.rot_q.size() > 0) begin
      oui_rec rec;
      rec = new_rec(now);
      rec.v.push_back(int'(probe.rot_q[0].idx));
      for (int a = 0; a < NUM_ANT; a++) begin
        rec.v.push_back(int'(probe.rot_q[0].data[a].re));
        rec.v.push_back(int'(probe.rot_q[0].data[a].im));
      end
      void'(probe.rot_q.pop_front());
      chk[REC_ROT].put_dut(rec);
    end

    // pass descriptors and flushes
    while (probe.desc_q.size() > 0) begin
      oui_rec rec;
      rec = new_rec(now);
      push_desc(rec, probe.desc_q.pop_front());
      chk[REC_DESC].put_dut(rec);
    end

    while (probe.flush_q.size() > 0) begin
      oui_rec rec;
      rec = new_rec(now);
      push_desc(rec, probe.flush_q.pop_front());
      chk[REC_FLUSH].put_dut(rec);
    end

    // pass training and channel events
    while (probe.train_q.size() > 0) begin
      oui_rec rec;
      train_done_t train;
      train = probe.train_q.pop_front();
      rec   = new_rec(now);
      rec.v = '{int'(train.tag), int'(train.n_ltf_log2), int'(train.nss_m1), int'(train.qr_bank)};
      chk[REC_TRAIN].put_dut(rec);
    end

    while (probe.h_pass_q.size() > 0) begin
      oui_rec rec;
      rec = new_rec(now);
      rec.v = '{
          int'(probe.h_pass_q[0].pass.tag),
          int'(probe.h_pass_q[0].pass.n_ltf_log2),
          int'(probe.h_pass_q[0].pass.nss_m1),
          int'(probe.h_pass_q[0].pass.qr_bank),
          int'(probe.h_pass_q[0].mtf),
          int'(probe.h_pass_q[0].expo)
      };
      void'(probe.h_pass_q.pop_front());
      chk[REC_H_PASS].put_dut(rec);
    end

    while (probe.pil_q.size() > 0) begin
      oui_rec   rec;
      pilot_h_t pil;
      pil   = probe.pil_q.pop_front();
      rec   = new_rec(now);
      rec.v = '{int'(pil.mtf), int'(pil.tag), int'(pil.pilot), int'(pil.expo)};
      for (int c = 0; c < H_COLS; c++)
      for (int a = 0; a < NUM_ANT; a++) begin
        rec.v.push_back(int'(pil.h[c][a].re));
        rec.v.push_back(int'(pil.h[c][a].im));
      end
      chk[REC_PIL].put_dut(rec);
    end

    // pass tone buffer symbols
    while (probe.tb_sym_q.size() > 0) begin
      oui_rec rec;
      rec = new_rec(now);
      rec.v.push_back(int'(probe.tb_sym_q[0].expo));
      push_desc(rec, probe.tb_sym_q[0].desc);
      void'(probe.tb_sym_q.pop_front());
      chk[REC_TB_SYM].put_dut(rec);
    end

    // pass tracker corrections
    while (probe.corr_q.size() > 0) begin
      trk_corr_t corr;
      oui_rec rec;
      corr = probe.corr_q.pop_front();
      rec = new;
      rec.cycle = now;
      rec.v = '{
          int'(corr.tag),
          int'(corr.kind),
          int'(corr.idx),
          int'(corr.phase),
          int'(corr.slope)
      };
      chk[REC_CORR].put_dut(rec);
    end
  endfunction

  // drive the reset
  function bit reset_tick(longint now);
    bit next;
    next = (rst_hold > 0) ? 1'b0 : 1'b1;
    if (rst_hold > 0) rst_hold--;

    // reset the components
    if (!next && rst_n_now) begin
      drv.reset_begins();
      apb.reset_begins();
      model.post_reset(now + 1);
      regs.reset(now + 1);
      oui_log::info($sformatf("reset asserted from cycle %0d", now + 1));
    end

    // touch the ports on release
    if (next && !rst_n_now) begin
      reset_end_cycle = now + 1;
      oui_log::info($sformatf("reset released, first cycle %0d", now + 1));
      if (touch_after_reset) begin
        touch_after_reset = 0;
        drv.strobe_at(now + 2);
        touch_read = apb.read(oui_regs::CTRL);
        hdr.stray_return(now + 2);
      end
    end
    rst_n_now = next;
    sys.rst_n = next;
    return next;
  endfunction

  // advance one cycle
  function void tick(longint now);
    bit rst_n_next;
    take_probe_events(now);
    rst_n_next = reset_tick(now);
    mon.tick(now, rst_n_next);
    auto_cfg();
    drv.tick(now, rst_n_next);
    apb.tick(now, rst_n_next);
    hdr.tick(now);
    model.tick(now);
    wd.tick(now);
    cov.tick(now);
  endfunction

  task clock_loop();
    forever begin
      @(negedge sys.clk);
      tick(sys.cycle);
    end
  endtask

  // test interface
  task wait_cycles(int n);
    repeat (n) @(negedge sys.clk);
  endtask

  task wait_set(int n);
    while (drv.next <= n && !wd.fired) @(negedge sys.clk);
  endtask

  task reset_pulse(int cycles, bit touch);
    touch_after_reset = touch;
    rst_hold = cycles;
    @(negedge sys.clk);
    while (!rst_n_now || rst_hold > 0) @(negedge sys.clk);
  endtask

  task write_field(oui_regs::field_e f, int value);
    oui_apb_op op;
    op = apb.write(regs.addr[f], regs.word_with(f, value));
    while (!op.done) @(negedge sys.clk);
    if (op.aborted) oui_log::error($sformatf("APB write to %03h aborted by reset", op.addr));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    oui_apb_op op;
    op = apb.read(addr);
    while (!op.done) @(negedge sys.clk);
    if (op.aborted || op.slverr)
      oui_log::error($sformatf(
                     "APB read of %03h failed (aborted %0d slverr %0d)", addr, op.aborted, op.slverr
                     ));
    data = op.rdata;
  endtask

  // run the stream and drain
  task run(oui_test test);
    longint stream_cycles;
    longint quiet;

    build_checkpoints();
    oui_dpi_scn_strobe(cfg.strobe_extra_max > 0, cfg.strobe_extra_max);
    plan_stream();
    drv.total = oui_dpi_scn_len();
    stream_cycles = 0;
    for (int n = 0; n < drv.total; n++) stream_cycles += oui_dpi_scn_gap_cycles(n);
    oui_log::info(
        $sformatf(
        "stream: %0d sample sets, %0d cycles, %0d packets", drv.total, stream_cycles, pkts.size()));
    if (cfg.watchdog == 0) cfg.watchdog = 2 * stream_cycles + 200000;
    wd.limit = cfg.watchdog;

    // reset, then play
    model.post_reset(0);
    regs.reset(0);
    rst_hold = 16;
    fork
      clock_loop();
      if (oui_recorder::active != null) oui_recorder::active.run();
    join_none
    while (rst_hold > 0 || !rst_n_now) @(negedge sys.clk);
    drv.start(sys.cycle);

    fork
      test.body(this);
    join_none

    // wait for the DUT to drain
    while (!drv.done() && !wd.fired) @(negedge sys.clk);
    quiet = 0;
    while (!wd.fired && quiet < cfg.drain_cycles) begin
      @(negedge sys.clk);
      // Stay busy while more blocks are pending than drops reported and not yet matched.
      if (llr_vif.tvalid || apb.busy() || sb.pending_blocks() > n_tb_drop - sb.n_dropped) quiet = 0;
      else quiet++;
    end
    if (!wd.fired) test.check(this);
    final_check();
    if (oui_recorder::active != null) oui_recorder::active.close(sb.n_beats, sb.n_dropped);
    cov.run_end();
  endtask

  // find the span of a packet
  function void pkt_span(int i, output longint first, output longint last);
    int n_ltf;
    n_ltf = (pkts[i].nss > 2) ? 4 : pkts[i].nss;
    first = pkts[i].p0 - LTF_LEN * 3;
    last = pkts[i].p0 + MTF_START + MTF_LEN * n_ltf +
        pkts[i].len * ((pkts[i].gi_short ? GI_SHORT : GI_LONG) + FFT_N) + 16;
  endfunction

  // check the header is clear
  // Packets 15 dB weaker or more are ignored.
  function bit hdr_clear(int i);
    longint first;
    longint last;
    foreach (pkts[j]) begin
      if (j == i || pkts[j].p0 < 0 || pkts[j].level_x100 <= pkts[i].level_x100 - 1500) continue;
      pkt_span(j, first, last);
      if (first <= pkts[i].p0 + MTF_START - 1 && last >= pkts[i].p0 + HDR_START) return 0;
    end
    return 1;
  endfunction

  task final_check();
    bit [31:0] irq;
    bit [31:0] drop_cnt;
    bit [31:0] discard_cnt;
    bit [31:0] clip_cnt;

    // check the status registers
    read_reg(oui_regs::IRQ_STATUS, irq);
    read_reg(oui_regs::DROP_CNT, drop_cnt);
    read_reg(oui_regs::DISCARD_CNT, discard_cnt);
    read_reg(oui_regs::CLIP_CNT, clip_cnt);
    if (clip_cnt != 32'((drv.n_clipped > 65535) ? 65535 : drv.n_clipped))
      oui_log::error($sformatf(
                     "CLIP_CNT %0d, clipped sets accepted since reset %0d", clip_cnt, drv.n_clipped
                     ));
    oui_log::info($sformatf(
                  "IRQ_STATUS %02h DROP_CNT %0d DISCARD_CNT %0d CLIP_CNT %0d, tone buffer drops seen %0d",
                  irq,
                  drop_cnt,
                  discard_cnt,
                  clip_cnt,
                  n_tb_drop
                  ));
    if (irq[oui_regs::IRQ_LLR_OVF]) oui_log::error("IRQ_STATUS.LLR_OVF set: a beat was lost");
    if (irq[oui_regs::IRQ_SMP_ERR] != (drv.n_early > 0))
      oui_log::error($sformatf(
                     "IRQ_STATUS.SMP_ERR is %0d after %0d early strobes",
                     irq[oui_regs::IRQ_SMP_ERR],
                     drv.n_early
                     ));
    if (discard_cnt != 32'(hdr.n_discard))
      oui_log::error(
          $sformatf(
          "DISCARD_CNT %0d, header returns not awaited since reset %0d", discard_cnt, hdr.n_discard
          ));

    // compare the clean headers
    foreach (hdr.decoded_info[i]) begin
      int sent;
      if (i >= pkts.size() || oui_dpi_scn_info(i, sent) != 0) continue;
      if (!hdr_clear(i)) begin
        oui_log::info($sformatf("packet %0d: another packet overlaps the header symbols", i));
        continue;
      end
      if (hdr.decoded_info[i] != 32'(sent) && pkts[i].snr_x100 >= 2500 && cfg.early_every == 0 &&
          !pkts[i].hdr_may_fail &&
          pkts[i].chan inside {oui_pkt_item::CHAN_IDENTITY, oui_pkt_item::CHAN_UNITARY})
        oui_log::error(
            $sformatf(
            "packet %0d: header decoded as %08h, sent %08h", i, hdr.decoded_info[i], sent));
    end

    // check the completed packets
    if (cfg.expect_complete == -1) begin
      cfg.expect_complete = -hdr.n_lost;
      foreach (pkts[i])
      if (pkts[i].hdr_timing inside {HDR_AFTER, HDR_DEADLINE, HDR_STROBE} && !pkts[i].hdr_bad)
        cfg.expect_complete++;
    end
    if (cfg.expect_complete >= 0 && model.n_pkt_end[PKT_OK] != cfg.expect_complete)
      oui_log::error($sformatf(
                     "%0d packets completed in the model, the test plans %0d",
                     model.n_pkt_end[PKT_OK],
                     cfg.expect_complete
                     ));

    // check the data and checkpoints
    sb.final_check();
    if (irq[oui_regs::IRQ_OVERFLOW] != (sb.n_dropped > 0))
      oui_log::error($sformatf(
                     "IRQ_STATUS.OVERFLOW is %0d with %0d blocks dropped",
                     irq[oui_regs::IRQ_OVERFLOW],
                     sb.n_dropped
                     ));
    if (drop_cnt != 32'(sb.n_dropped) || n_tb_drop != sb.n_dropped)
      oui_log::error($sformatf(
                     "drops: DROP_CNT %0d, o_tb_drop pulses %0d, blocks missing %0d",
                     drop_cnt,
                     n_tb_drop,
                     sb.n_dropped
                     ));
    if (cfg.expect_drop && sb.n_dropped == 0)
      oui_log::error("backpressure was meant to drop symbols, and none was dropped");
    foreach (chk[kind]) chk[kind].final_check();

    // report the run
    lat.report();
    hdr.report();
    oui_log::info($sformatf(
                  "samples: %0d accepted, %0d strobed in reset, %0d early, %0d clipped",
                  drv.n_accepted,
                  drv.n_in_reset,
                  drv.n_early,
                  drv.n_clipped
                  ));
    if (model.n_pushed != drv.n_accepted)
      oui_log::error($sformatf("model took %0d sets, DUT %0d", model.n_pushed, drv.n_accepted));
    oui_log::info($sformatf(
                  "LLR port: %0d beats, %0d stall cycles, backpressure %0s",
                  mon.n_beats,
                  mon.n_stall,
                  cfg.bp_name()
                  ));
  endtask

endclass
