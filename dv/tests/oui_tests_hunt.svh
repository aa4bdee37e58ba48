// Packet boundary tests

// count samples to the data end
function automatic int pkt_samples(oui_pkt_item pkt);
  int n_ltf;
  int symbol_len;
  n_ltf = (pkt.nss <= 1) ? 1 : (pkt.nss == 2) ? 2 : 4;
  symbol_len = (pkt.gi_short ? GI_SHORT : GI_LONG) + FFT_N;
  return 384 + MTF_START + MTF_LEN * n_ltf + pkt.len * symbol_len;
endfunction

// shared hunt test checks
class oui_hunt_test extends oui_test;
  int detections = 0;
  int ends_base[6];
  int ends_checked = 0;
  int headers_checked = 0;
  bit check_ends = 1;

  function new(string name);
    super.new(name);
  endfunction

  // count detections for the tag
  task count_detections(oui_env env);
    forever begin
      env.wait_cycles(1);
      if (!env.rst_n_now) detections = 0;
      else if (env.probe.det_valid) detections++;
    end
  endtask

  // check LAST_PKT after each end
  task watch_ends(oui_env env);
    int seen[6];
    seen = env.model.n_pkt_end;
    forever begin
      int        cause;
      int        tag;
      longint    reset_mark;
      oui_apb_op op;

      // find a new packet end
      env.wait_cycles(1);
      cause = -1;
      foreach (seen[c]) if (env.model.n_pkt_end[c] != seen[c]) cause = c;
      if (cause < 0) continue;
      seen = env.model.n_pkt_end;
      tag = (detections + 15) % 16;
      reset_mark = env.reset_end_cycle;

      // Wait 60 cycles, because a false alarm reaches the DUT 31 cycles after the model.
      env.wait_cycles(60);

      // read LAST_PKT if no reset
      if (!check_ends || reset_mark != env.reset_end_cycle) continue;
      op = env.apb.read(oui_regs::LAST_PKT);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      if (op.aborted || reset_mark != env.reset_end_cycle) continue;

      // check LAST_PKT
      ends_checked++;
      if (op.rdata[8] !== 1'b1 || int'(op.rdata[6:4]) != cause || int'(op.rdata[3:0]) != tag)
        oui_log::error($sformatf(
                       "seed %0d: LAST_PKT %03h after a packet end, expected tag %0d cause %0d",
                       env.cfg.seed,
                       op.rdata[8:0],
                       tag,
                       cause
                       ));
      else oui_log::info($sformatf("LAST_PKT tag %0d cause %0d as expected", tag, cause));
    end
  endtask

  // check LAST_HDR after each packet
  task watch_headers(oui_env env);
    forever begin
      sym_desc_t desc;
      longint    reset_mark;
      oui_apb_op op;

      // wait for the last descriptor
      env.wait_cycles(1);
      if (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA &&
            env.probe.desc.last))
        continue;
      desc = env.probe.desc;
      reset_mark = env.reset_end_cycle;

      // read LAST_HDR if no reset
      env.wait_cycles(2);
      op = env.apb.read(oui_regs::LAST_HDR);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      if (op.aborted || reset_mark != env.reset_end_cycle) continue;

      // check the fields
      if (op.rdata[31] !== 1'b1 || int'(op.rdata[2:0]) != int'(desc.nss_m1) + 1 ||
          op.rdata[5:4] != desc.modu || int'(op.rdata[19:8]) != int'(desc.idx) + 1 ||
          op.rdata[27:24] != desc.ctx.tag)
        oui_log::error($sformatf(
                       "seed %0d: LAST_HDR %08h, expected tag %0d nss %0d mod %0d len %0d",
                       env.cfg.seed,
                       op.rdata,
                       desc.ctx.tag,
                       int'(desc.nss_m1) + 1,
                       desc.modu,
                       int'(desc.idx) + 1
                       ));
      else headers_checked++;
    end
  endtask

  // start the watchers
  task start_watch(oui_env env);
    ends_base = env.model.n_pkt_end;
    fork
      count_detections(env);
      watch_ends(env);
      watch_headers(env);
    join_none
  endtask

  // restart the end counts
  function void mark_reset(oui_env env);
    ends_base = env.model.n_pkt_end;
  endfunction

  function int ends_since(oui_env env, int cause);
    return env.model.n_pkt_end[cause] - ends_base[cause];
  endfunction

  // check the end state
  task check_end_state(oui_env env);
    bit [31:0] irq;
    bit [31:0] status;
    int        completed;
    int        aborts;
    int        false_alarms;

    // count the ends since reset
    env.read_reg(oui_regs::IRQ_STATUS, irq);
    env.read_reg(oui_regs::STATUS, status);
    completed = ends_since(env, PKT_OK);
    false_alarms = ends_since(env, PKT_FALSE_ALARM);
    aborts = ends_since(env, PKT_HDR_INVALID) + ends_since(env, PKT_UNSUPPORTED) +
        ends_since(env, PKT_HDR_TIMEOUT) + ends_since(env, PKT_PREEMPTED);

    // check IRQ_STATUS and STATUS
    if (irq[oui_regs::IRQ_DONE] != (completed > 0) || irq[oui_regs::IRQ_ABORT] != (aborts > 0) ||
        irq[oui_regs::IRQ_FALSE_ALARM] != (false_alarms > 0))
      oui_log::error($sformatf(
                     "IRQ_STATUS %02h, model ends since reset: %0d completed, %0d aborted, %0d false alarms",
                     irq,
                     completed,
                     aborts,
                     false_alarms
                     ));
    if (status[3:0] != 4'b0000)
      oui_log::error($sformatf("STATUS %01h after the drain, expected idle", status[3:0]));

    // check o_irq enabled and disabled
    begin
      oui_apb_op op;
      op = env.apb.write(oui_regs::IRQ_ENABLE, 32'h7f);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      env.wait_cycles(3);
      if (env.sys.irq !== (irq[6:0] != 0))
        oui_log::error($sformatf("o_irq %0b with IRQ_STATUS %02h fully enabled", env.sys.irq, irq));
      op = env.apb.write(oui_regs::IRQ_ENABLE, 32'h0);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      env.wait_cycles(3);
      if (env.sys.irq !== 1'b0) oui_log::error("o_irq high with IRQ_ENABLE cleared");
    end
    oui_log::info($sformatf(
                  "%0d packet ends checked in LAST_PKT, %0d headers in LAST_HDR",
                  ends_checked,
                  headers_checked
                  ));
  endtask

  virtual task body(oui_env env);
    start_watch(env);
  endtask

  virtual task check(oui_env env);
    check_end_state(env);
  endtask
endclass

// send packets closer than 16 us
class oui_test_hunt_b2b extends oui_hunt_test;
  function new();
    super.new("hunt_b2b");
  endfunction

  virtual function void configure(oui_env env);
    int          n_pkt;
    int          gap;
    int          stf_at;
    int          len;
    int          bad_pkt;
    int          never_pkt;
    oui_pkt_item prev;

    // read the plan
    n_pkt = env.cfg.arg_int("npkt", 4);
    gap = env.cfg.arg_int("gap", 0);
    stf_at = env.cfg.arg_int("stf_at", 9999);
    len = env.cfg.arg_int("len", 2);
    bad_pkt = env.cfg.arg_int("bad", -1);
    never_pkt = env.cfg.arg_int("never", -1);
    env.cfg.check_latency = 0;

    // Start each packet +gap idle sets after the one before, or with +stf_at its STF that many
    // samples after the last data sample of the one before, where 1 is the re-arm sample.
    for (int i = 0; i < n_pkt; i++) begin
      oui_pkt_item pkt;
      bit          bw;
      bw = (env.cfg.arg_int("mixbw", 1) != 0) ? (i % 2 == 0) : 1;
      pkt = make_pkt(bw && BW_MAX, i % 3 != 1, 1 + (i * 3) % MAX_STREAMS, i % 4, len + i % 2);
      pkt.gap = (i == 0) ? 600 : gap;
      pkt.level_x100 = env.cfg.arg_int("level", -1800);
      if (i > 0 && stf_at != 9999) pkt.overlap = pkt_samples(prev) - 1 + stf_at;
      pkt.hdr_bad = (i == bad_pkt);
      if (i == never_pkt) pkt.hdr_timing = HDR_NEVER;
      env.add_packet(pkt);
      prev = pkt;
    end
  endfunction

  virtual task check(oui_env env);
    int planned;
    int bad_pkt;
    int never_pkt;

    // count the planned completions
    bad_pkt = env.cfg.arg_int("bad", -1);
    never_pkt = env.cfg.arg_int("never", -1);
    planned = env.pkts.size() - ((bad_pkt >= 0 && bad_pkt < env.pkts.size()) ? 1 : 0) -
        ((never_pkt >= 0 && never_pkt < env.pkts.size() && never_pkt != bad_pkt) ? 1 : 0);

    // check they all completed
    if (env.model.n_pkt_end[PKT_OK] != planned)
      oui_log::error(
          $sformatf(
          "%0d packets completed in the model, %0d planned", env.model.n_pkt_end[PKT_OK], planned));
    check_end_state(env);
  endtask
endclass

// restart once or twice
class oui_test_hunt_restart extends oui_hunt_test;
  function new();
    super.new("hunt_restart");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    int          overlap2;

    // let the model decide outcomes
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = env.cfg.arg_int("hold", 0) > 0;
    env.cfg.drain_cycles = 20000;

    // set the AGC target
    oui_dpi_scn_agc(1, -1500);
    overlap2 = env.cfg.arg_int("overlap2", 0);

    // send a weak packet
    pkt = make_pkt(BW_MAX, 1, env.cfg.arg_int("nss1", 1), MOD_QPSK, env.cfg.arg_int("len", 6));
    pkt.level_x100 = (overlap2 > 0) ? -4500 : -3000;
    pkt.hdr_may_fail = 1;
    env.add_packet(pkt);

    // overlap it 20 dB stronger
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 3);
    pkt.level_x100 = (overlap2 > 0) ? -2500 : -1000;
    pkt.overlap = env.cfg.arg_int("overlap", 100);
    pkt.hdr_may_fail = 1;
    env.add_packet(pkt);
    oui_log::info($sformatf(
                  "packet 1 starts at packet sample %0d of packet 0, whose data starts at %0d",
                  pkt.overlap - 3 * LTF_LEN,
                  env.pkts[0].field_start(oui_pkt_item::FIELD_DATA) - 3 * LTF_LEN
                  ));

    // add a third with +overlap2
    if (overlap2 > 0) begin
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM64, 3);
      pkt.level_x100 = -500;
      pkt.overlap = overlap2;
      pkt.hdr_may_fail = 1;
      env.add_packet(pkt);
    end
  endfunction

  // Return the header of packet 0 +ret_off cycles after the strobe of set +ret_set, the set on
  // which the restart takes effect. From one cycle after that strobe the packet has ended, so
  // the return is sent as one that nothing awaits.
  task place_return(oui_env env, int ret_set);
    oui_hdr_agent::ret_s ret;
    int                  offset;
    offset = env.cfg.arg_int("ret_off", 1);
    while (env.timeline.count() < ret_set && !env.wd.fired) env.wait_cycles(1);
    ret.tag = 0;
    ret.ok = 1;
    ret.nss = env.pkts[0].nss;
    ret.modu = env.pkts[0].modu;
    ret.len = env.pkts[0].len;
    ret.stray = offset >= 1;
    ret.at_deadline = 0;
    ret.on_strobe = 0;
    ret.offset = 0;
    ret.at = env.timeline.cycle_of(ret_set - 1) + SMP_PERIOD + offset;
    env.hdr.ret_q.push_back(ret);
    oui_log::info($sformatf(
                  "header of tag 0 returned at cycle %0d, %0d after the strobe of set %0d",
                  ret.at,
                  offset,
                  ret_set
                  ));
  endtask

  virtual task body(oui_env env);
    int hold;
    int ret_set;
    start_watch(env);

    // return at +ret_set
    ret_set = env.cfg.arg_int("ret_set", -1);
    if (ret_set > 0)
      fork
        place_return(env, ret_set);
      join_none

    // hold TREADY low with +hold
    hold = env.cfg.arg_int("hold", 0);
    if (hold == 0) return;
    while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA) &&
           !env.wd.fired)
      env.wait_cycles(1);
    env.mon.hold = 1;
    oui_log::info("TREADY held low from the first data descriptor");

    // release it after the restart
    while (!env.probe.restart_valid && env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired)
      env.wait_cycles(1);
    env.wait_cycles(hold);
    env.mon.hold = 0;
    oui_log::info("TREADY released");
  endtask

  virtual task check(oui_env env);
    int ends;
    int expect_preempt;

    // Count false alarms as ends, because a strong packet on the STF of a weak one can turn its
    // acquisition into one.
    ends = env.model.n_pkt_end[PKT_OK] + env.model.n_pkt_end[PKT_PREEMPTED] +
        env.model.n_pkt_end[PKT_FALSE_ALARM];
    oui_log::info($sformatf(
                  "model ends: %0d completed, %0d pre-empted, %0d restarts matched",
                  env.model.n_pkt_end[PKT_OK],
                  env.model.n_pkt_end[PKT_PREEMPTED],
                  env.chk[REC_RESTART].n_match
                  ));

    // check every packet ended
    if (ends != env.pkts.size() || env.model.n_pkt_end[PKT_OK] == 0)
      oui_log::error($sformatf(
                     "%0d of %0d packets completed, pre-empted or false alarms, and the last must complete",
                     ends,
                     env.pkts.size()
                     ));

    // check a restart per pre-emption
    if (env.chk[REC_RESTART].n_match != env.model.n_pkt_end[PKT_PREEMPTED])
      oui_log::error($sformatf(
                     "%0d restart events matched, %0d packets pre-empted",
                     env.chk[REC_RESTART].n_match,
                     env.model.n_pkt_end[PKT_PREEMPTED]
                     ));

    // check +expect_preempt
    expect_preempt = env.cfg.arg_int("expect_preempt", -1);
    if (expect_preempt >= 0 && env.model.n_pkt_end[PKT_PREEMPTED] != expect_preempt)
      oui_log::error($sformatf(
                     "%0d packets pre-empted, the test plans %0d",
                     env.model.n_pkt_end[PKT_PREEMPTED],
                     expect_preempt
                     ));
    check_end_state(env);
  endtask
endclass

// hold TREADY low across packets
class oui_test_hunt_stall extends oui_hunt_test;
  function new();
    super.new("hunt_stall");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    int          n_pkt;

    // let the model decide outcomes
    n_pkt = env.cfg.arg_int("npkt", 3);
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 30000;

    // send the stalled packets
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, env.cfg.arg_int("len", 6));
    pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
    env.add_packet(pkt);
    for (int i = 1; i < n_pkt; i++) begin
      pkt = make_pkt(BW_MAX, i % 2 == 1, 1 + i % 2, MOD_QAM16, 2);
      pkt.gap = (i == 1) ? env.cfg.arg_int("gap", 200) : 300;
      pkt.hdr_may_fail = 1;
      env.add_packet(pkt);
    end

    // send the final packet
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QPSK, 2);
    pkt.gap = 1500;
    env.add_packet(pkt);
  endfunction

  // log the tone buffer
  task log_tone_buffer(oui_env env);
    bit held;
    held = 0;
    forever begin
      env.wait_cycles(1);
      if (!env.mon.hold && env.probe.tb_release)
        oui_log::info($sformatf("tone buffer release in cycle %0d", env.sys.cycle));
      if (!env.mon.hold && env.probe.tb_sym_valid && !held)
        oui_log::info($sformatf(
                      "tone buffer holds tag %0d kind %0d symbol %0d bank %0d from cycle %0d",
                      env.probe.tb_sym_desc.ctx.tag,
                      env.probe.tb_sym_desc.kind,
                      env.probe.tb_sym_desc.idx,
                      env.probe.tb_sym_desc.qr_bank,
                      env.sys.cycle
                      ));
      if (!env.mon.hold && env.probe.tone_valid && env.probe.tone.first &&
          env.probe.tone.desc.kind inside {SYM_HDR, SYM_DATA})
        oui_log::info($sformatf(
                      "first tone of tag %0d kind %0d symbol %0d in cycle %0d",
                      env.probe.tone.desc.ctx.tag,
                      env.probe.tone.desc.kind,
                      env.probe.tone.desc.idx,
                      env.sys.cycle
                      ));
      if (!env.mon.hold && env.probe.corr_valid)
        oui_log::info($sformatf(
                      "correction for tag %0d kind %0d symbol %0d in cycle %0d",
                      env.probe.corr.tag,
                      env.probe.corr.kind,
                      env.probe.corr.idx,
                      env.sys.cycle
                      ));
      if (!env.mon.hold && env.probe.qr_done)
        oui_log::info($sformatf(
                      "QR pass done in cycle %0d, banks ready %b, tags %0d %0d",
                      env.sys.cycle,
                      env.probe.qr_ready,
                      env.probe.qr_info[0].tag,
                      env.probe.qr_info[1].tag
                      ));
      held = env.probe.tb_sym_valid;
    end
  endtask

  virtual task body(oui_env env);
    int timings;
    int release_pkt;
    start_watch(env);
    fork
      log_tone_buffer(env);
    join_none

    // release before the last packet
    release_pkt = env.cfg.arg_int("release_pkt", 1);
    if (release_pkt > env.pkts.size() - 2) release_pkt = env.pkts.size() - 2;

    // hold TREADY at +hold_at
    wait_headers(env, 1);
    env.wait_cycles(env.cfg.arg_int("hold_at", 200));
    env.mon.hold = 1;
    oui_log::info("TREADY held low in the data of packet 0");

    // release it at +release
    timings = 1;
    while (timings <= release_pkt && !env.wd.fired) begin
      env.wait_cycles(1);
      if (env.probe.tim_valid) timings++;
    end
    env.wait_cycles(env.cfg.arg_int("release", 9000));
    env.mon.hold = 0;
    oui_log::info($sformatf("TREADY released after the fine timing of packet %0d", release_pkt));
  endtask

  virtual task check(oui_env env);
    oui_log::info($sformatf(
                  "model ends: %0d completed, %0d header timeouts, %0d header invalid",
                  env.model.n_pkt_end[PKT_OK],
                  env.model.n_pkt_end[PKT_HDR_TIMEOUT],
                  env.model.n_pkt_end[PKT_HDR_INVALID]
                  ));

    // check two packets completed
    if (env.model.n_pkt_end[PKT_OK] < 2)
      oui_log::error(
          $sformatf(
          "%0d packets completed, the first and the last must", env.model.n_pkt_end[PKT_OK]));
    check_end_state(env);
  endtask
endclass

// reset inside packet 0
class oui_test_hunt_reset extends oui_hunt_test;
  function new();
    super.new("hunt_reset");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM16, 3);
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QAM64, 2);
    pkt.gap = env.cfg.arg_int("gap", 1200);
    env.add_packet(pkt);
  endfunction

  function bit desc_of(oui_env env, int kind);
    return env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == kind &&
        env.probe.desc.idx == 0;
  endfunction

  virtual task body(oui_env env);
    int        point;
    int        offset;
    int        reset_len;
    int        completed;
    bit [31:0] ctrl_reset;
    start_watch(env);
    point = env.cfg.arg_int("point", 0);
    offset = env.cfg.arg_int("offset", 0);
    reset_len = env.cfg.arg_int("rlen", 1);
    ctrl_reset = BW40_EN ? 32'h7 : 32'h5;

    // wait for the reset point
    // Point 4 also holds TREADY low from the first data block.
    case (point)
      0: while (!env.probe.tim_valid && !env.wd.fired) env.wait_cycles(1);
      1: while (!desc_of(env, SYM_HDR) && !env.wd.fired) env.wait_cycles(1);
      2: while (!desc_of(env, SYM_DATA) && !env.wd.fired) env.wait_cycles(1);
      default: begin
        if (point == 4) begin
          while (!desc_of(env, SYM_DATA) && !env.wd.fired) env.wait_cycles(1);
          env.mon.hold = 1;
        end
        while (env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired) env.wait_cycles(1);
      end
    endcase

    // pulse the reset
    env.wait_cycles(offset);
    oui_log::info($sformatf(
                  "asserting reset for %0d cycles at point %0d offset %0d", reset_len, point, offset
                  ));
    env.mon.hold = 0;
    completed = env.model.n_pkt_end[PKT_OK];
    env.reset_pulse(reset_len, 1);
    mark_reset(env);

    // check the first cycle
    while ((env.touch_read == null || !env.touch_read.done) && !env.wd.fired) env.wait_cycles(1);
    if (env.touch_read.aborted || env.touch_read.slverr || env.touch_read.rdata != ctrl_reset)
      oui_log::error($sformatf(
                     "APB read of CTRL in the first cycle after reset: %08h, expected %08h",
                     env.touch_read.rdata,
                     ctrl_reset
                     ));
    if (env.touch_read.done_cycle != env.reset_end_cycle + 1)
      oui_log::error($sformatf(
                     "APB read after reset completed at cycle %0d, expected %0d",
                     env.touch_read.done_cycle,
                     env.reset_end_cycle + 1
                     ));
    if (env.timeline.cycle_of(0) != env.reset_end_cycle + 1)
      oui_log::error("sample in the first cycle after reset was not taken");

    // wait for a completion
    while (env.model.n_pkt_end[PKT_OK] == completed && !env.wd.fired) env.wait_cycles(100);
    oui_log::info("a packet completed after the reset");
  endtask
endclass

// return headers around the wait
class oui_test_hunt_hdr_window extends oui_hunt_test;
  function new();
    super.new("hunt_hdr_window");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    env.cfg.check_latency = 0;
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM16, 3);
    pkt.hdr_timing = HDR_NEVER;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QPSK, 2);
    pkt.gap = 800;
    env.add_packet(pkt);
    env.cfg.expect_complete = (env.cfg.arg_int("ok", 1) != 0) ? 2 : 1;
  endfunction

  function oui_hdr_agent::ret_s make_ret(oui_env env, int tag, longint at, bit stray, int ok);
    oui_hdr_agent::ret_s ret;
    ret.tag = tag;
    ret.ok = ok;
    ret.nss = env.pkts[0].nss;
    ret.modu = env.pkts[0].modu;
    ret.len = env.pkts[0].len;
    ret.stray = stray;
    ret.at_deadline = 0;
    ret.on_strobe = 0;
    ret.offset = 0;
    ret.at = at;
    return ret;
  endfunction

  virtual task body(oui_env env);
    longint timing_cycle;
    int     shift;
    int     stale;
    int     ok;
    start_watch(env);
    shift = env.cfg.arg_int("shift", 0);
    stale = env.cfg.arg_int("stale", 0);
    ok = env.cfg.arg_int("ok", 1);

    // wait for model fine timing
    while (env.chk[REC_TIM].ref_q.size() == 0 && !env.wd.fired) env.wait_cycles(1);
    timing_cycle = env.chk[REC_TIM].expected_cycle(env.chk[REC_TIM].ref_q[0]);
    oui_log::info($sformatf("fine timing of tag 0 due at cycle %0d", timing_cycle));

    // Return tag 0 marked invalid in the fine-timing cycle, where it is discarded.
    env.hdr.ret_q.push_back(make_ret(env, 0, timing_cycle + shift, 1, 0));

    // return a stale tag
    if (stale != 0) env.hdr.ret_q.push_back(make_ret(env, 5, timing_cycle + shift + 1, 1, 1));

    // return the header sent
    env.hdr.ret_q.push_back(make_ret(env, 0, timing_cycle + shift + 1 + stale, 0, ok));

    // log the next descriptors
    while (!env.probe.tim_valid && !env.wd.fired) env.wait_cycles(1);
    oui_log::info($sformatf("fine timing seen at cycle %0d", env.sys.cycle));
    for (int k = 0; k < 8; k++) begin
      if (env.probe.desc_valid)
        oui_log::info($sformatf(
                      "descriptor kind %0d idx %0d tag %0d presented in cycle %0d, ready %0b",
                      env.probe.desc.kind,
                      env.probe.desc.idx,
                      env.probe.desc.ctx.tag,
                      env.sys.cycle,
                      env.probe.desc_ready
                      ));
      env.wait_cycles(1);
    end

    // Mark tag 0 answered again once its header symbols arrive, because they restart the wait
    // of the agent for a tag that was answered already.
    if (ok != 0) begin
      while (!env.hdr.deadline_smp.exists(0) && !env.wd.fired) env.wait_cycles(1);
      env.hdr.answered[0] = 1;
    end
  endtask

  virtual task check(oui_env env);
    if (env.hdr.n_outcome[0] != 2 - ((env.cfg.arg_int("ok", 1) != 0) ? 0 : 1))
      oui_log::error($sformatf("%0d headers accepted", env.hdr.n_outcome[0]));
    check_end_state(env);
  endtask
endclass

// play an early strobe
class oui_test_hunt_strobe extends oui_hunt_test;
  function new();
    super.new("hunt_strobe");
  endfunction

  virtual function void configure(oui_env env);
    env.cfg.expect_complete = -2;
    for (int i = 0; i < 2; i++) begin
      oui_pkt_item pkt;
      pkt = make_pkt(BW_MAX, 1, (i == 0) ? MAX_STREAMS : 1, MOD_QAM16, 3);
      pkt.gap = 700;
      pkt.hdr_may_fail = 1;
      env.add_packet(pkt);
    end
  endfunction

  function bit desc_of(oui_env env, int kind);
    return env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == kind;
  endfunction

  // strobe the next but one early
  task early_strobe(oui_env env, string what);
    int n_early_before;
    n_early_before = env.drv.n_early;
    while (env.sys.cycle != env.drv.last_strobe && !env.wd.fired) env.wait_cycles(1);
    env.drv.strobe_at(env.sys.cycle + env.cfg.arg_int("early", 9));
    while (env.drv.n_early == n_early_before && !env.wd.fired) env.wait_cycles(1);
    oui_log::info($sformatf("early strobe at cycle %0d, %0s", env.drv.last_strobe, what));
  endtask

  virtual task body(oui_env env);
    int phase;
    start_watch(env);

    // wait for the +phase event
    phase = env.cfg.arg_int("phase", 0);
    case (phase)
      0: while (!env.probe.tim_valid && !env.wd.fired) env.wait_cycles(1);
      1: while (!desc_of(env, SYM_HDR) && !env.wd.fired) env.wait_cycles(1);
      2: while (!desc_of(env, SYM_MTF) && !env.wd.fired) env.wait_cycles(1);
      3: while (!desc_of(env, SYM_DATA) && !env.wd.fired) env.wait_cycles(1);
      default: while (env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired) env.wait_cycles(1);
    endcase

    // play the early strobe
    env.wait_cycles(env.cfg.arg_int("offset", 0));
    early_strobe(env, $sformatf("phase %0d", phase));
  endtask

  // Require one completed packet only, because a lost set in the header can lose the packet
  // it falls in, which the model decides.
  virtual task check(oui_env env);
    if (env.drv.n_early == 0) oui_log::error("no early strobe was played");
    if (env.model.n_pkt_end[PKT_OK] < 1)
      oui_log::error("the packet after the early strobe did not complete");
    check_end_state(env);
  endtask
endclass

// read and rewrite every register
class oui_test_hunt_apb extends oui_hunt_test;
  bit [11:0] read_addr[$] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h010,
      12'h014,
      12'h018,
      12'h01c,
      12'h020,
      12'h024,
      12'h028,
      12'h02c,
      12'h040,
      12'h044,
      12'h048,
      12'h04c,
      12'h050,
      12'h054,
      12'h060,
      12'h064,
      12'h070,
      12'h074,
      12'h078,
      12'h07c,
      12'h080,
      12'h084,
      12'h088,
      12'h08c
  };

  function new();
    super.new("hunt_apb");
  endfunction

  virtual function void configure(oui_env env);
    for (int i = 0; i < 3; i++) begin
      oui_pkt_item pkt;
      pkt = make_pkt(BW_MAX, 1, 1 + i % MAX_STREAMS, MOD_QAM64, 3);
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      pkt.gap = (i == 0) ? 600 : 100;
      env.add_packet(pkt);
    end
  endfunction

  virtual task body(oui_env env);
    bit [31:0] build_word;
    check_ends = 0;
    start_watch(env);
    build_word = BW40_EN ? (32'd864 << 16) | (32'd1 << 4) | 32'd4 : (32'd208 << 16) | 32'd2;
    while (!env.drv.done() && !env.wd.fired) begin
      foreach (read_addr[i]) begin
        oui_apb_op op;
        bit        lock_before;
        bit        valid_before;
        bit        lock_stable;
        bit        valid_stable;

        // read while watching the port
        lock_before = env.probe.gain_lock;
        valid_before = env.llr_vif.tvalid;
        op = env.apb.read(read_addr[i]);
        lock_stable = 1;
        valid_stable = 1;
        while (!op.done && !env.wd.fired) begin
          env.wait_cycles(1);
          if (env.probe.gain_lock != lock_before) lock_stable = 0;
          if (env.llr_vif.tvalid != valid_before) valid_stable = 0;
        end
        if (op.aborted || op.slverr) oui_log::error($sformatf("read of %03h failed", read_addr[i]));

        // check ID, BUILD and STATUS
        case (read_addr[i])
          12'h000:
          if (op.rdata != 32'h4f55_5258) oui_log::error($sformatf("ID read %08h", op.rdata));
          12'h008:
          if (op.rdata != build_word) oui_log::error($sformatf("BUILD read %08h", op.rdata));
          12'h040: begin
            if (lock_stable && op.rdata[2] != lock_before)
              oui_log::error($sformatf(
                             "STATUS %01h while o_gain_lock is %0b", op.rdata[3:0], lock_before));
            if (lock_before && lock_stable && !op.rdata[0])
              oui_log::error($sformatf("STATUS %01h: gain lock without BUSY", op.rdata[3:0]));
            if (valid_before && valid_stable && !op.rdata[3])
              oui_log::error($sformatf("STATUS %01h: TVALID high without LLR_PENDING", op.rdata[3:0]
                             ));
          end
          default: ;
        endcase

        // rewrite the writable registers
        if (read_addr[i] inside {[12'h010 : 12'h02c]}) void'(env.apb.write(read_addr[i], op.rdata));
        else if (read_addr[i] == 12'h064 || read_addr[i] == 12'h07c || read_addr[i] == 12'h060)
          void'(env.apb.write(read_addr[i], 32'h0));
      end
    end
  endtask
endclass
