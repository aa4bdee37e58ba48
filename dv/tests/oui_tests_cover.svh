// Cover point tests

// sweep the CFO
class oui_test_cover_cfo extends oui_test;
  function new();
    super.new("cover_cfo");
  endfunction

  virtual function void configure(oui_env env);
    int cfo[15] = '{
        -640000,
        -610000,
        -450000,
        -260000,
        -180000,
        -110000,
        -40000,
        0,
        40000,
        110000,
        180000,
        260000,
        450000,
        610000,
        640000
    };
    env.cfg.expect_complete = -2;
    foreach (cfo[i]) begin
      oui_pkt_item pkt;
      pkt = make_pkt(i % 2 == 0 && BW_MAX, 1, 1, MOD_QPSK, 1);
      pkt.chan = oui_pkt_item::CHAN_IDENTITY;
      pkt.snr_x100 = 3000;
      pkt.cfo_hz = cfo[i];
      pkt.gap = 700;

      // Allow a packet past the limit to be lost, because the coarse estimate wraps there.
      pkt.hdr_may_fail = cfo[i] > 590000 || cfo[i] < -590000;
      env.add_packet(pkt);
    end
  endfunction

  virtual task check(oui_env env);
    int in_range;
    in_range = 0;
    foreach (env.pkts[i]) if (!env.pkts[i].hdr_may_fail) in_range++;
    if (env.model.n_pkt_end[PKT_OK] < in_range)
      oui_log::error($sformatf(
                     "%0d packets completed, %0d were sent inside the CFO range",
                     env.model.n_pkt_end[PKT_OK],
                     in_range
                     ));
  endtask
endclass

// sweep the SNR up
class oui_test_cover_snr extends oui_test;
  function new();
    super.new("cover_snr");
  endfunction

  virtual function void configure(oui_env env);
    int snr[6] = '{400, 800, 1200, 1700, 2200, 2700};
    env.cfg.expect_complete = -2;
    foreach (snr[i]) begin
      oui_pkt_item pkt;
      pkt = make_pkt(BW_MAX, 1, 1, MOD_BPSK, 2);
      pkt.chan = (i % 2 == 0) ? oui_pkt_item::CHAN_FLAT_RAYLEIGH : oui_pkt_item::CHAN_MULTIPATH;
      pkt.snr_x100 = snr[i];
      pkt.cfo_hz = $urandom_range(100000) - 50000;
      pkt.hdr_may_fail = 1;
      pkt.gap = 700;
      env.add_packet(pkt);
    end
  endfunction

  virtual task check(oui_env env);
    if (env.hdr.n_decoded == 0) oui_log::error("no header was decoded");
  endtask
endclass

// return bad headers
class oui_test_cover_hdr extends oui_test;
  function new();
    super.new("cover_hdr");
  endfunction

  virtual function void configure(oui_env env);
    env.cfg.expect_complete = 2;
    for (int i = 0; i < 4; i++) begin
      oui_pkt_item pkt;
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 2);
      pkt.gap = 800;
      env.add_packet(pkt);
    end
    oui_dpi_scn_hdr_plan(1, HDR_PLAN_UNSUPPORTED);
    oui_dpi_scn_hdr_plan(2, HDR_PLAN_ZERO_LEN);
  endfunction

  // find the pending return
  function int pending_return(oui_env env);
    foreach (env.hdr.ret_q[i]) if (!env.hdr.ret_q[i].stray) return i;
    oui_log::error("no header return queued after the decode");
    return -1;
  endfunction

  virtual task body(oui_env env);
    int at;
    oui_hdr_agent::ret_s stray;

    // send another tag
    wait_headers(env, 1);
    at = pending_return(env);
    if (at >= 0) begin
      stray = env.hdr.ret_q[at];
      stray.tag = (stray.tag + 1) % 16;
      stray.stray = 1;
      stray.at = env.sys.cycle + 8;
      env.hdr.ret_q.push_front(stray);
      oui_log::info(
          $sformatf(
          "return with tag %0d sent while tag %0d waits", stray.tag, env.hdr.ret_q[at+1].tag));
    end

    // return too many streams
    wait_headers(env, 2);
    at = pending_return(env);
    if (at >= 0) env.hdr.ret_q[at].nss = MAX_STREAMS + 1;
    oui_log::info($sformatf("header of packet 1 returned with %0d streams", MAX_STREAMS + 1));

    // return a zero length
    wait_headers(env, 3);
    at = pending_return(env);
    if (at >= 0) env.hdr.ret_q[at].len = 0;
    oui_log::info("header of packet 2 returned with length zero");
  endtask

  virtual task check(oui_env env);
    if (env.model.n_pkt_end[PKT_UNSUPPORTED] != 1 || env.model.n_pkt_end[PKT_HDR_INVALID] != 1)
      oui_log::error($sformatf(
                     "model packet ends: %0d unsupported, %0d header invalid, expected one each",
                     env.model.n_pkt_end[PKT_UNSUPPORTED],
                     env.model.n_pkt_end[PKT_HDR_INVALID]
                     ));
    if (env.hdr.n_discard != 1)
      oui_log::error($sformatf("%0d header returns discarded, expected 1", env.hdr.n_discard));
  endtask
endclass

// reject a false alarm
class oui_test_cover_false_alarm extends oui_test;
  function new();
    super.new("cover_false_alarm");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    oui_dpi_scn_noise(-3000);
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
    pkt.gap = 4000;
    env.add_packet(pkt);
  endfunction

  virtual task body(oui_env env);
    int fails;
    fails = 0;

    // lower the threshold
    env.write_field(oui_regs::F_PLATEAU_LEN, 2);
    env.write_field(oui_regs::F_DET_THR, 'h0100);
    oui_log::info("threshold lowered while only noise is played");
    while (fails < 2 && env.drv.next < 2000 && !env.wd.fired) begin
      env.wait_cycles(1);
      if (env.probe.fail_valid) fails++;
    end

    // restore the threshold
    env.write_field(oui_regs::F_DET_THR, 'h1800);
    env.write_field(oui_regs::F_PLATEAU_LEN, 32);
    oui_log::info($sformatf("threshold restored after %0d false alarms", fails));
  endtask

  virtual task check(oui_env env);
    if (env.model.n_pkt_end[PKT_FALSE_ALARM] == 0) oui_log::error("no false alarm was played");
  endtask
endclass

// reset at five points
class oui_test_cover_reset extends oui_test;
  // reset packets and offsets from p0
  int victim[5] = '{1, 2, 4, 6, 7};
  int offset[5] = '{-1100, -250, 350, 800, 1400};
  string point[5] = '{
      "while idle",
      "after a detection",
      "in the header",
      "in the MIMO training",
      "in an LLR block"
  };

  function new();
    super.new("cover_reset");
  endfunction

  virtual function void configure(oui_env env);
    env.cfg.allow_drop = 1;
    env.cfg.expect_complete = -2;
    for (int i = 0; i < 9; i++) begin
      oui_pkt_item pkt;
      if (i inside {victim}) pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM16, 3);
      else pkt = make_pkt(BW_MAX, 0, 1, MOD_QPSK, 2);
      pkt.gap = 1500;
      env.add_packet(pkt);
    end
  endfunction

  virtual task body(oui_env env);
    foreach (victim[i]) begin
      int at;
      // wait for the reset point
      at = env.pkts[victim[i]].p0 + offset[i];
      while (env.drv.next < at && !env.wd.fired) env.wait_cycles(1);

      // Wait for a block to start leaving before the LLR reset.
      if (i == 4) while (!env.sb.in_block && !env.wd.fired) env.wait_cycles(1);
      oui_log::info($sformatf("asserting reset %0s, packet %0d", point[i], victim[i]));
      env.reset_pulse(16, 1);
    end
  endtask

  // check the other packets complete
  virtual task check(oui_env env);
    int clean;
    clean = env.pkts.size() - $size(victim);
    if (env.model.n_pkt_end[PKT_OK] < clean)
      oui_log::error($sformatf(
                     "%0d packets completed, the %0d packets without a reset must",
                     env.model.n_pkt_end[PKT_OK],
                     clean
                     ));
  endtask
endclass
