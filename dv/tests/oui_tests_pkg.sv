// Top-level tests

package oui_tests_pkg;

  import oui_pkg::*;
  import oui_dpi_pkg::*;
  import oui_tb_pkg::*;

  localparam bit BW_MAX = BW40_EN;

  // build a plain packet
  function automatic oui_pkt_item make_pkt(bit bw40, bit gi_short, int nss, int modu, int len);
    oui_pkt_item pkt;
    pkt = new;
    pkt.set(bw40 && BW40_EN, gi_short, (nss > MAX_STREAMS) ? MAX_STREAMS : nss, modu, len);
    return pkt;
  endfunction

  function automatic bit arg_bw40(oui_env env);
    return env.cfg.arg_int("bw", BW40_EN ? 40 : 20) == 40 && BW40_EN;
  endfunction

  function automatic bit arg_gi_short(oui_env env);
    return env.cfg.arg_int("gi_short", 1) != 0;
  endfunction

  // Set the multipath delay spread of the next packet from +spread (ns), else keep 50 ns.
  function automatic void arg_spread(oui_env env);
    int spread;
    spread = env.cfg.arg_int("spread", -1);
    if (spread >= 0) oui_dpi_scn_delay_spread(spread);
  endfunction

  // wait for n headers
  task automatic wait_headers(oui_env env, int n);
    while (env.hdr.n_decoded < n && !env.wd.fired) env.wait_cycles(1);
  endtask

  // compare a masked register
  task automatic expect_reg(oui_env env, bit [11:0] addr, bit [31:0] mask, bit [31:0] value,
                            string what);
    bit [31:0] data;
    env.read_reg(addr, data);
    if ((data & mask) != (value & mask))
      oui_log::error($sformatf(
                     "%0s: register %03h reads %08h, expected %08h under mask %08h",
                     what,
                     addr,
                     data,
                     value,
                     mask
                     ));
    else oui_log::info($sformatf("%0s: register %03h reads %08h as expected", what, addr, data));
  endtask

  // send one small packet
  class oui_test_smoke extends oui_test;
    function new();
      super.new("smoke");
    endfunction

    virtual function void configure(oui_env env);
      env.add_packet(make_pkt(0, 1, 1, MOD_QPSK, 2));
    endfunction
  endclass

  // send every modulation
  class oui_test_one_stream extends oui_test;
    function new();
      super.new("one_stream");
    endfunction

    virtual function void configure(oui_env env);
      for (int m = 0; m < 4; m++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(arg_bw40(env), arg_gi_short(env), 1, m, 3);
        pkt.chan = oui_pkt_item::CHAN_IDENTITY;
        pkt.cfo_hz = 20000 * (m + 1);
        env.add_packet(pkt);
      end
    endfunction
  endclass

  // spread the LLR range
  class oui_test_llr_range extends oui_test;
    function new();
      super.new("llr_range");
    endfunction

    virtual function void configure(oui_env env);
      for (int i = 0; i < 3; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(arg_bw40(env), i != 1, 1, (i == 0) ? MOD_QAM16 : MOD_QAM64, 3);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.snr_x100 = 2000;
        pkt.cfo_hz = $urandom_range(200000) - 100000;
        pkt.gap = 1000;
        env.add_packet(pkt);
      end
    endfunction

    virtual task body(oui_env env);
      env.write_field(oui_regs::F_LLR_SCALE, env.cfg.arg_int("llr_scale", 2));
    endtask

    virtual task check(oui_env env);
      if (env.sb.n_llr_mid < env.sb.n_llr_sat)
        oui_log::error($sformatf(
                       "LLRs mostly saturated (%0d inside the range, %0d saturated)",
                       env.sb.n_llr_mid,
                       env.sb.n_llr_sat
                       ));
    endtask
  endclass

  // run MRC through multipath
  class oui_test_mrc extends oui_test;
    function new();
      super.new("mrc");
    endfunction

    virtual function void configure(oui_env env);
      for (int i = 0; i < 3; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(arg_bw40(env), i != 1, 1, (i == 0) ? MOD_QAM16 : MOD_QAM64, 3);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.snr_x100 = 2500;
        pkt.cfo_hz = $urandom_range(400000) - 200000;
        pkt.sfo_ppm_x100 = $urandom_range(4000) - 2000;
        env.add_packet(pkt);
      end
    endfunction
  endclass

  // send several streams
  class oui_test_mimo extends oui_test;
    function new();
      super.new("mimo");
    endfunction

    virtual function void configure(oui_env env);
      int nss;
      nss = env.cfg.arg_int("nss", MAX_STREAMS);
      for (int i = 0; i < 2; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(arg_bw40(env), arg_gi_short(env), nss, MOD_QAM64, 4);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.snr_x100 = 3000;
        pkt.cfo_hz = $urandom_range(500000) - 250000;
        pkt.sfo_ppm_x100 = $urandom_range(4000) - 2000;
        env.add_packet(pkt);
      end
    endfunction
  endclass

  // run SIC at every modulation
  class oui_test_sic extends oui_test;
    function new();
      super.new("sic");
    endfunction

    virtual function void configure(oui_env env);
      int nss;
      nss = env.cfg.arg_int("nss", MAX_STREAMS);
      for (int modu = MOD_BPSK; modu <= MOD_QAM64; modu++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(arg_bw40(env), arg_gi_short(env), nss, modu, 2);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.snr_x100 = env.cfg.arg_int("snr", 3000);
        pkt.cfo_hz = $urandom_range(400000) - 200000;
        env.add_packet(pkt);
      end
    endfunction
  endclass

  // check every symbol latency
  class oui_test_latency extends oui_test;
    function new();
      super.new("latency");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item pkt;
      env.cfg.bp = BP_NONE;
      env.cfg.check_latency = 1;
      pkt = make_pkt(arg_bw40(env), arg_gi_short(env), env.cfg.arg_int("nss", MAX_STREAMS),
                     MOD_QAM64, env.cfg.arg_int("len", 12));
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      pkt.cfo_hz = env.cfg.arg_int("cfo", 150000);
      pkt.sfo_ppm_x100 = env.cfg.arg_int("sfo", 0);
      arg_spread(env);
      env.add_packet(pkt);
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM64, 6);
      env.add_packet(pkt);
    endfunction
  endclass

  // stall within the buffer
  class oui_test_bp_buffer extends oui_test;
    function new();
      super.new("bp_buffer");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item pkt;
      env.cfg.bp = BP_BUFFER;
      env.cfg.check_latency = 0;
      pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 12);
      pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
      env.add_packet(pkt);
      pkt = make_pkt(BW_MAX, 0, 2, MOD_QAM16, 6);
      env.add_packet(pkt);
    endfunction
  endclass

  // drop whole symbols only
  class oui_test_bp_heavy extends oui_test;
    function new();
      super.new("bp_heavy");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item pkt;
      env.cfg.bp = BP_HEAVY;
      env.cfg.allow_drop = 1;
      env.cfg.expect_drop = 1;
      env.cfg.check_latency = 0;
      env.cfg.drain_cycles = 30000;
      pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 16);
      env.add_packet(pkt);
    endfunction
  endclass

  // return on the deadline
  class oui_test_hdr_deadline extends oui_test;
    function new();
      super.new("hdr_deadline");
    endfunction

    virtual function void configure(oui_env env);
      int nss_list[$];
      nss_list = '{1, 2, 4};
      foreach (nss_list[i]) begin
        oui_pkt_item pkt;
        if (nss_list[i] > MAX_STREAMS) continue;
        pkt = make_pkt(BW_MAX, i != 0, nss_list[i], MOD_QAM16, 3);
        pkt.hdr_timing = HDR_DEADLINE;
        env.add_packet(pkt);
      end
    endfunction

    virtual task check(oui_env env);
      if (env.hdr.n_outcome[0] != env.pkts.size())
        oui_log::error($sformatf(
                       "%0d of %0d headers accepted on the deadline cycle",
                       env.hdr.n_outcome[0],
                       env.pkts.size()
                       ));
    endtask
  endclass

  // return one cycle late
  class oui_test_hdr_late extends oui_test;
    function new();
      super.new("hdr_late");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item pkt;
      pkt = make_pkt(BW_MAX, 1, 2 < MAX_STREAMS ? 2 : MAX_STREAMS, MOD_QAM16, 4);
      pkt.hdr_timing = HDR_LATE;
      env.add_packet(pkt);
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM64, 3);
      pkt.gap = 800;
      env.add_packet(pkt);
    endfunction

    virtual task body(oui_env env);
      while (env.hdr.n_timeout == 0 && !env.wd.fired) env.wait_cycles(1);
      env.wait_cycles(50);
      expect_reg(env, oui_regs::LAST_PKT, 32'h170, 32'h150, "header timeout in LAST_PKT");
      expect_reg(env, oui_regs::IRQ_STATUS, 32'h12, 32'h12, "ABORT and HDR_DISCARD in IRQ_STATUS");
    endtask

    virtual task check(oui_env env);
      if (env.hdr.n_timeout != 1 || env.hdr.n_late != 1)
        oui_log::error($sformatf(
                       "expected one timeout and one late return, saw %0d and %0d",
                       env.hdr.n_timeout,
                       env.hdr.n_late
                       ));
      if (env.model.n_pkt_end[PKT_HDR_TIMEOUT] != 1 || env.model.n_pkt_end[PKT_OK] != 1)
        oui_log::error($sformatf(
                       "model packet ends: %0d timeouts, %0d completed",
                       env.model.n_pkt_end[PKT_HDR_TIMEOUT],
                       env.model.n_pkt_end[PKT_OK]
                       ));
      if (env.sb.n_hdr_blocks != 4 || env.sb.n_blocks != 4 + 3)
        oui_log::error(
            $sformatf(
            "blocks: %0d header, %0d in all, expected 4 and 7", env.sb.n_hdr_blocks, env.sb.n_blocks
            ));
    endtask
  endclass

  // return in a strobe cycle
  class oui_test_hdr_strobe extends oui_test;
    function new();
      super.new("hdr_strobe");
    endfunction

    virtual function void configure(oui_env env);
      for (int i = 0; i < 3; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 3);
        pkt.hdr_timing = (i < 2) ? HDR_STROBE : HDR_AFTER;
        pkt.hdr_bad = (i == 0);
        pkt.gap = 800;
        env.add_packet(pkt);
      end
    endfunction

    virtual task check(oui_env env);
      if (env.model.n_pkt_end[PKT_HDR_INVALID] != 1)
        oui_log::error($sformatf(
                       "model packet ends: %0d header invalid, expected 1",
                       env.model.n_pkt_end[PKT_HDR_INVALID]
                       ));
    endtask
  endclass

  // clip until the AGC steps
  class oui_test_clip_agc extends oui_test;
    function new();
      super.new("clip_agc");
    endfunction

    virtual function void configure(oui_env env);
      oui_dpi_scn_agc(1, -1500);
      for (int i = 0; i < 4; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(i % 2 == 0 && BW_MAX, 1, (i < 2) ? 1 : 2, MOD_QAM16, 3);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.level_x100 = (i % 2 == 0) ? -1000 : 0;
        pkt.snr_x100 = 3000;
        pkt.gap = 1000;
        env.add_packet(pkt);
      end
    endfunction

    virtual task check(oui_env env);
      if (env.drv.n_clipped == 0) oui_log::error("no clipped sample set was played");
    endtask
  endclass

  // slip at the SFO limit
  class oui_test_sfo_slip extends oui_test;
    function new();
      super.new("sfo_slip");
    endfunction

    virtual function void configure(oui_env env);
      int len;
      len = env.cfg.arg_int("len", 160);
      for (int i = 0; i < 2; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, len);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.snr_x100 = 3000;
        pkt.sfo_ppm_x100 = (i == 0) ? 5000 : -5000;
        pkt.cfo_hz = (i == 0) ? 295000 : -295000;
        env.add_packet(pkt);
      end
    endfunction

    virtual task check(oui_env env);
      int need;
      need = env.cfg.arg_int("min_slips", 2);
      if (env.chk[REC_SLIP].n_match < need)
        oui_log::error(
            $sformatf(
            "only %0d slips matched, the test needs at least %0d", env.chk[REC_SLIP].n_match, need
            ));
      else oui_log::info($sformatf("%0d slips matched", env.chk[REC_SLIP].n_match));
    endtask
  endclass

  // step the SNR by 20 dB
  class oui_test_snr_step extends oui_test;
    function new();
      super.new("snr_step");
    endfunction

    virtual function void configure(oui_env env);
      int snr[3];
      snr = '{3500, 1500, 3500};
      foreach (snr[i]) begin
        oui_pkt_item pkt;
        pkt = make_pkt(BW_MAX, 1, 1 + i % MAX_STREAMS, MOD_QPSK, 2);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.snr_x100 = snr[i];
        pkt.gap = (i == 0) ? 300 : 700;
        env.add_packet(pkt);
      end
    endfunction
  endclass

  // test the CFO range edges
  class oui_test_cfo_edge extends oui_test;
    function new();
      super.new("cfo_edge");
    endfunction

    virtual function void configure(oui_env env);
      int step;
      step = env.cfg.arg_int("cfo_ltf", 140000);
      for (int i = 0; i < 5; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt((i == 2 || i == 3) ? 0 : BW_MAX, 1, MAX_STREAMS, MOD_QAM16, 3);
        pkt.snr_x100 = 3000;
        case (i)
          0: pkt.cfo_ltf_hz = step;
          1: pkt.cfo_ltf_hz = -step;
          2: pkt.cfo_ltf_hz = 80000;
          3: pkt.cfo_ltf_hz = -80000;
          default: pkt.cfo_hz = (env.cfg.seed % 2 == 1) ? -580000 : 580000;
        endcase

        // Allow a 20 MHz header to fail, because it does not survive a residual of 0.45 tone
        // spacing on the LTF.
        pkt.hdr_may_fail = (i < 2) && !pkt.bw40 && step > 80000;
        env.add_packet(pkt);
      end
    endfunction

    virtual task check(oui_env env);
      if (env.model.n_pkt_end[PKT_HDR_INVALID] != env.hdr.n_lost)
        oui_log::error($sformatf(
                       "%0d packets ended as header invalid, %0d headers failed CRC",
                       env.model.n_pkt_end[PKT_HDR_INVALID],
                       env.hdr.n_lost
                       ));
    endtask
  endclass

  // send a rank-deficient channel
  class oui_test_same_cols extends oui_test;
    function new();
      super.new("same_cols");
    endfunction

    virtual function void configure(oui_env env);
      for (int i = 0; i < 2; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, (i == 0) ? MOD_QAM16 : MOD_QAM64, 3);
        pkt.chan = oui_pkt_item::CHAN_SAME_COLS;
        pkt.snr_x100 = env.cfg.arg_int("snr", 3000);
        env.add_packet(pkt);
      end
    endfunction
  endclass

  // restart on a stronger packet
  class oui_test_restart extends oui_test;
    bit before_data;

    function new();
      super.new("restart");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item first;
      oui_pkt_item second;
      int          at;
      int          data_at;
      env.cfg.expect_complete = 1;
      oui_dpi_scn_agc(1, -1500);
      first = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 6);
      first.level_x100 = -3000;
      env.add_packet(first);
      second = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 3);
      second.level_x100 = -1000;
      second.overlap = env.cfg.arg_int("overlap", 100);
      env.add_packet(second);

      // place the stronger STF in the first packet
      at = second.overlap - 3 * LTF_LEN;
      data_at = first.field_start(oui_pkt_item::FIELD_DATA) - 3 * LTF_LEN;
      before_data = at < data_at;
      oui_log::info($sformatf(
                    "packet 1 starts at packet sample %0d of packet 0, whose MTF is %0d to %0d",
                    at,
                    MTF_START,
                    data_at - 1
                    ));
    endfunction

    virtual task check(oui_env env);
      int data_blocks;
      if (env.model.n_pkt_end[PKT_PREEMPTED] != 1)
        oui_log::error($sformatf(
                       "%0d packets pre-empted, expected 1", env.model.n_pkt_end[PKT_PREEMPTED]));
      if (env.chk[REC_RESTART].n_match != 1)
        oui_log::error($sformatf(
                       "%0d restart events matched, expected 1", env.chk[REC_RESTART].n_match));
      if (!before_data) return;

      // Expect only the stronger packet's data, because the first one ends before its data.
      data_blocks = env.sb.n_blocks - env.sb.n_hdr_blocks;
      if (data_blocks != env.pkts[1].len)
        oui_log::error($sformatf(
                       "%0d data blocks on the port, expected the %0d of packet 1",
                       data_blocks,
                       env.pkts[1].len
                       ));
      else oui_log::info($sformatf("packet 1 gave all %0d data blocks", data_blocks));
    endtask
  endclass

  // check the QR deadline
  class oui_test_qr_deadline extends oui_test;
    // Require the data-pass QR to finish at least one cycle before the first data tone.
    localparam longint QR_MARGIN_MIN = 1;

    function new();
      super.new("qr_deadline");
    endfunction

    virtual function void configure(oui_env env);
      env.cfg.auto_cfg = 0;
      for (int i = 0; i < 2; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(arg_bw40(env), arg_gi_short(env), env.cfg.arg_int("nss", MAX_STREAMS),
                       MOD_QAM64, 3);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.cfo_hz = env.cfg.arg_int("cfo", 0);
        pkt.sfo_ppm_x100 = env.cfg.arg_int("sfo", 0);
        pkt.gap = 1500;
        if (env.cfg.arg_int("hdr_deadline", 0) != 0) pkt.hdr_timing = HDR_DEADLINE;
        arg_spread(env);
        env.add_packet(pkt);
      end
    endfunction

    virtual task body(oui_env env);
      oui_apb_op op;
      op = env.apb.write(oui_regs::CTRL, {
                         28'd0,
                         env.cfg.arg_int("smooth", 1) != 0,
                         arg_gi_short(env),
                         arg_bw40(env),
                         1'b1
                         });
    endtask

    virtual task check(oui_env env);
      longint margin_min;
      bit     measured;
      measured = 0;
      if (env.probe.qr_checks != 2)
        oui_log::error(
            $sformatf(
            "%0d first data tones checked against the QR store, expected 2", env.probe.qr_checks));
      if (env.probe.qr_done_lost != 0)
        oui_log::error($sformatf(
                       "%0d qr_done pulses without a QR bank becoming ready", env.probe.qr_done_lost
                       ));

      // check each pair
      foreach (env.probe.qr_pair_q[i]) begin
        int     tag;
        longint tone_cycle;
        longint done_cycle;
        longint margin;
        tag = env.probe.qr_pair_q[i].tag;
        tone_cycle = env.probe.qr_pair_q[i].tone_cycle;
        done_cycle = env.probe.qr_pair_q[i].done_cycle;
        if (done_cycle < 0) begin
          oui_log::error(
              $sformatf(
              "tag %0d: first data tone at cycle %0d and no data-pass QR done", tag, tone_cycle));
          continue;
        end

        if (env.probe.qr_pair_q[i].done_bank != env.probe.qr_pair_q[i].bank)
          oui_log::error($sformatf(
                         "tag %0d: data-pass QR done in bank %0d, first data tone reads bank %0d",
                         tag,
                         env.probe.qr_pair_q[i].done_bank,
                         env.probe.qr_pair_q[i].bank
                         ));

        margin = tone_cycle - done_cycle;
        if (margin < QR_MARGIN_MIN)
          oui_log::error($sformatf(
                         "tag %0d: data-pass QR done at cycle %0d, first data tone at cycle %0d",
                         tag,
                         done_cycle,
                         tone_cycle
                         ));
        oui_log::info($sformatf(
                      "QR deadline: tag %0d data-pass QR done %0d cycles before its first data tone",
                      tag,
                      margin
                      ));
        if (!measured || margin < margin_min) margin_min = margin;
        measured = 1;
      end

      if (measured)
        oui_log::info($sformatf(
                      "QR deadline: smallest margin %0d cycles over %0d packets",
                      margin_min,
                      env.probe.qr_pair_q.size()
                      ));
    endtask
  endclass

  // stall into the next packet
  class oui_test_bp_stall_next extends oui_test;
    function new();
      super.new("bp_stall_next");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item first;
      oui_pkt_item second;
      env.cfg.check_latency = 0;
      env.cfg.allow_drop = 1;
      env.cfg.drain_cycles = 30000;
      first = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 8);
      first.chan = oui_pkt_item::CHAN_MULTIPATH;
      env.add_packet(first);
      second = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 4);
      second.chan = oui_pkt_item::CHAN_MULTIPATH;
      second.gap = 640;
      env.add_packet(second);
    endfunction

    // Stall from the data of the first packet until the header pass of the second.
    virtual task body(oui_env env);
      wait_headers(env, 1);
      env.wait_cycles(12000);
      env.mon.hold = 1;
      oui_log::info("TREADY held low in the first packet's data");
      while (env.probe.gain_lock && !env.wd.fired) env.wait_cycles(1);
      while (!env.probe.gain_lock && !env.wd.fired) env.wait_cycles(1);
      env.wait_cycles(5800);
      env.mon.hold = 0;
      oui_log::info("TREADY released before the second packet's header reaches the tone buffer");
    endtask
  endclass

  // reconfigure during packets
  class oui_test_back_to_back extends oui_test;
    bit bw[3];
    bit gi[3];
    bit smooth[3];

    function new();
      super.new("back_to_back");
    endfunction

    virtual function void configure(oui_env env);
      env.cfg.auto_cfg = 0;
      bw = '{BW_MAX, 0, BW_MAX};
      gi = '{0, 1, 0};
      smooth = '{0, 1, 1};
      foreach (bw[i]) begin
        oui_pkt_item pkt;
        pkt = make_pkt(bw[i], gi[i], 2, MOD_QAM16, 4);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.gap = (i == 0) ? 600 : 640;
        env.add_packet(pkt);
      end
    endfunction

    function bit [31:0] ctrl(int i);
      return {28'd0, smooth[i], gi[i], bw[i], 1'b1};
    endfunction

    virtual task body(oui_env env);
      oui_apb_op op;
      op = env.apb.write(oui_regs::CTRL, ctrl(0));
      for (int i = 1; i < 3; i++) begin
        wait_headers(env, i);
        env.wait_cycles(200);
        op = env.apb.write(oui_regs::CTRL, ctrl(i));
        oui_log::info($sformatf("CTRL %0h written during packet %0d", ctrl(i), i - 1));
      end
    endtask
  endclass

  // write while searching
  class oui_test_cfg_search extends oui_test;
    function new();
      super.new("cfg_search");
    endfunction

    virtual function void configure(oui_env env);
      for (int i = 0; i < 3; i++) begin
        oui_pkt_item pkt;
        pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM16, 3);
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        pkt.gap = 1500;
        env.add_packet(pkt);
      end
    endfunction

    virtual task body(oui_env env);
      // write before the first packet
      env.write_field(oui_regs::F_LLR_SCALE, 20);
      env.write_field(oui_regs::F_SIGMA2_FLOOR, 64);
      env.write_field(oui_regs::F_SMOOTH, 1);

      // write during packet 0
      wait_headers(env, 1);
      env.write_field(oui_regs::F_LLR_SCALE, 48);
      env.write_field(oui_regs::F_SMOOTH, 0);

      // write after packet 1
      wait_headers(env, 2);
      while (env.probe.gain_lock && !env.wd.fired) env.wait_cycles(1);
      env.wait_cycles(500);
      env.write_field(oui_regs::F_LLR_SCALE, 32);
      env.write_field(oui_regs::F_SIGMA2_FLOOR, 4);
    endtask
  endclass

  // reset in mid-packet
  class oui_test_reset_mid extends oui_test;
    function new();
      super.new("reset_mid");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item pkt;
      env.cfg.allow_drop = 0;
      env.cfg.expect_complete = 1;
      pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 8);
      env.add_packet(pkt);
      pkt = make_pkt(BW_MAX, 0, 1, MOD_QAM16, 3);
      pkt.gap = 1500;
      env.add_packet(pkt);
    endfunction

    virtual task body(oui_env env);
      bit [31:0] ctrl_reset;

      // reset after a data block
      while (env.sb.n_blocks < 3 && !env.wd.fired) env.wait_cycles(1);
      env.wait_cycles(200);
      oui_log::info("asserting reset in mid-packet, after the first data block");
      env.reset_pulse(20, 1);

      // check the first cycle
      while (env.touch_read == null || !env.touch_read.done) env.wait_cycles(1);
      ctrl_reset = {28'd0, 1'b0, 1'b1, 1'(BW40_EN), 1'b1};
      if (env.touch_read.aborted || env.touch_read.slverr || env.touch_read.rdata != ctrl_reset)
        oui_log::error($sformatf(
                       "APB read of CTRL in the first cycle after reset: %08h, expected %08h",
                       env.touch_read.rdata,
                       ctrl_reset
                       ));
      if (env.timeline.cycle_of(0) != env.reset_end_cycle + 1)
        oui_log::error("sample in the first cycle after reset was not taken");
      if (env.touch_read.done_cycle != env.reset_end_cycle + 1)
        oui_log::error($sformatf(
                       "APB read after reset completed at cycle %0d, expected %0d",
                       env.touch_read.done_cycle,
                       env.reset_end_cycle + 1
                       ));
    endtask
  endclass

  `include "oui_tests_random.svh"

  // look up a header symbol
  function automatic bit [31:0] hdr_sym(string name);
    int found;
    bit [31:0] value;
    value = oui_regs_hdr(name, found);
    if (found == 0) oui_log::error($sformatf("OUI_RX_%0s missing from sw/oui_rx_regs.h", name));
    return value;
  endfunction

  // run one APB transfer
  task automatic apb_access(oui_env env, bit write, bit [11:0] addr, bit [31:0] data,
                            bit [3:0] strb, output oui_apb_op op);
    op = write ? env.apb.write(addr, data) : env.apb.read(addr);
    op.strb = write ? strb : 4'h0;
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    if (op.aborted) oui_log::error($sformatf("APB access to %03h aborted", addr));
  endtask

  // check the register map
  class oui_test_regs extends oui_test;
    typedef enum int {
      ACC_RO,
      ACC_RW,
      ACC_W1C,
      ACC_WO
    } access_e;

    string          reg_name  [$];
    bit      [11:0] reg_offset[$];
    access_e        reg_access[$];
    bit      [31:0] reg_mask  [$];
    bit      [31:0] reg_reset [$];

    function new();
      super.new("regs");
    endfunction

    virtual function void configure(oui_env env);
      oui_pkt_item pkt;
      env.cfg.auto_cfg = 0;
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
      pkt.chan = oui_pkt_item::CHAN_IDENTITY;
      pkt.gap = 3000;
      env.add_packet(pkt);
    endfunction

    function void add(string name, access_e access, bit [31:0] mask, bit [31:0] reset);
      reg_name.push_back(name);
      reg_offset.push_back(12'(hdr_sym({name, "_OFFSET"})));
      reg_access.push_back(access);
      reg_mask.push_back(mask);
      reg_reset.push_back(reset);
    endfunction

    // list the registers
    function void build_table();
      bit [31:0] build_word;
      bit [31:0] ctrl_reset;
      build_word = BW40_EN ? (32'd864 << 16) | (32'd1 << 4) | 32'd4 : (32'd208 << 16) | 32'd2;
      ctrl_reset = BW40_EN ? 32'h7 : 32'h5;

      add("ID", ACC_RO, '1, 32'h4f55_5258);
      add("VERSION", ACC_RO, '1, 32'h0001_0000);
      add("BUILD", ACC_RO, hdr_sym("BUILD_MAX_STREAMS_MASK") | hdr_sym("BUILD_BW40_EN_MASK"
          ) | hdr_sym("BUILD_LLR_BUF_DEPTH_MASK"), build_word);
      add("CTRL", ACC_RW, hdr_sym("CTRL_ENABLE_MASK") | hdr_sym("CTRL_BW40_MASK") | hdr_sym(
          "CTRL_GI_SHORT_MASK") | hdr_sym("CTRL_SMOOTH_MASK"), ctrl_reset);
      add("DET_THR", ACC_RW, hdr_sym("DET_THR_MASK"), 32'h1800);
      add("PLATEAU_LEN", ACC_RW, hdr_sym("PLATEAU_LEN_MASK"), 32);
      add("RESTART_RATIO", ACC_RW, hdr_sym("RESTART_RATIO_MASK"), 3);
      add("AGC_SETTLE", ACC_RW, hdr_sym("AGC_SETTLE_MASK"), 64);
      add("SIGMA2_FLOOR", ACC_RW, hdr_sym("SIGMA2_FLOOR_MASK"), 16);
      add("LLR_SCALE", ACC_RW, hdr_sym("LLR_SCALE_MASK"), 32);
      add("LOOP_GAIN", ACC_RW, hdr_sym("LOOP_GAIN_MASK"), 32'h99);
      add("STATUS", ACC_RO, hdr_sym("STATUS_BUSY_MASK") | hdr_sym("STATUS_HDR_WAIT_MASK") | hdr_sym(
          "STATUS_GAIN_LOCK_MASK") | hdr_sym("STATUS_LLR_PENDING_MASK"), 0);
      add("LAST_PKT", ACC_RO, hdr_sym("LAST_PKT_TAG_MASK") | hdr_sym("LAST_PKT_CAUSE_MASK"
          ) | hdr_sym("LAST_PKT_VALID_MASK"), 0);
      add("LAST_HDR", ACC_RO, hdr_sym("LAST_HDR_NSS_MASK") | hdr_sym("LAST_HDR_MOD_MASK") | hdr_sym(
          "LAST_HDR_LEN_MASK") | hdr_sym("LAST_HDR_TAG_MASK") | hdr_sym("LAST_HDR_VALID_MASK"), 0);
      add("SYNC_POWER", ACC_RO, '1, 0);
      add("COARSE_FREQ", ACC_RO, '1, 0);
      add("FINE_FREQ", ACC_RO, '1, 0);
      add("IRQ_STATUS", ACC_W1C, hdr_sym("IRQ_ALL_MASK"), 0);
      add("IRQ_ENABLE", ACC_RW, hdr_sym("IRQ_ALL_MASK"), 0);
      add("DROP_CNT", ACC_RO, hdr_sym("CNT_MASK"), 0);
      add("DISCARD_CNT", ACC_RO, hdr_sym("CNT_MASK"), 0);
      add("CLIP_CNT", ACC_RO, hdr_sym("CNT_MASK"), 0);
      add("CNT_CLEAR", ACC_WO, hdr_sym("CNT_CLEAR_DROP_MASK") | hdr_sym("CNT_CLEAR_DISCARD_MASK"
          ) | hdr_sym("CNT_CLEAR_CLIP_MASK"), 0);
      for (int s = 0; s < 4; s++) add($sformatf("ERR_ENERGY%0d", s), ACC_RO, '1, 0);
    endfunction

    // check the header constants
    function void check_header();
      string name[8] = '{
          "CTRL",
          "DET_THR",
          "PLATEAU_LEN",
          "RESTART_RATIO",
          "AGC_SETTLE",
          "SIGMA2_FLOOR",
          "LLR_SCALE",
          "LOOP_GAIN"
      };
      if (hdr_sym("ID_VALUE") != reg_reset[0])
        oui_log::error($sformatf("OUI_RX_ID_VALUE %08h, doc %08h", hdr_sym("ID_VALUE"), reg_reset[0]
                       ));
      if (hdr_sym("VERSION_VALUE") != reg_reset[1])
        oui_log::error($sformatf(
                       "OUI_RX_VERSION_VALUE %08h, doc %08h", hdr_sym("VERSION_VALUE"), reg_reset[1]
                       ));

      // Compare the reset values with the header, which gives those of the default build.
      foreach (name[n]) begin
        int i;
        i = index(name[n]);
        if (name[n] == "CTRL" && !BW40_EN) continue;
        if (hdr_sym({name[n], "_RESET"}) != reg_reset[i])
          oui_log::error(
              $sformatf(
              "OUI_RX_%0s_RESET %08h, doc %08h", name[n], hdr_sym({name[n], "_RESET"}), reg_reset[i]
              ));
      end
    endfunction

    // find a register by name
    function int index(string name);
      foreach (reg_name[i]) if (reg_name[i] == name) return i;
      oui_log::error($sformatf("register %0s not in the table", name));
      return 0;
    endfunction

    // check a register read
    task expect_read(oui_env env, int i, bit [31:0] value, string what);
      oui_apb_op op;
      apb_access(env, 0, reg_offset[i], 0, 0, op);
      if (op.slverr || op.rdata != value)
        oui_log::error($sformatf(
                       "%0s: %0s (%03h) reads %08h slverr %0d, expected %08h",
                       what,
                       reg_name[i],
                       reg_offset[i],
                       op.rdata,
                       op.slverr,
                       value
                       ));
    endtask

    // write without pslverr
    task write(oui_env env, int i, bit [31:0] data, bit [3:0] strb);
      oui_apb_op op;
      apb_access(env, 1, reg_offset[i], data, strb, op);
      if (op.slverr)
        oui_log::error($sformatf("write to %0s (%03h) answered pslverr", reg_name[i], reg_offset[i]
                       ));
    endtask

    // check one RW register
    task check_rw(oui_env env, int i);
      bit [31:0] pattern[4] = '{32'hffff_ffff, 32'ha5a5_a5a5, 32'h5a5a_5a5a, 32'h0000_0000};
      bit [31:0] expect_word;
      bit [31:0] low_enable;

      // Keep the search off while CTRL takes its patterns.
      low_enable = (reg_name[i] == "CTRL") ? ~hdr_sym("CTRL_ENABLE_MASK") : '1;
      foreach (pattern[p]) begin
        write(env, i, pattern[p] & low_enable, 4'hf);
        expect_read(env, i, pattern[p] & low_enable & reg_mask[i], "pattern");
      end

      // set one byte at a time
      expect_word = '0;
      for (int b = 0; b < 4; b++) begin
        write(env, i, 32'hffff_ffff & low_enable, 4'(1 << b));
        expect_word[8*b+:8] = 8'hff;
        expect_read(env, i, expect_word & low_enable & reg_mask[i], $sformatf("pstrb %0h", 1 << b));
      end

      // write with no byte strobe
      write(env, i, 32'h0, 4'h0);
      expect_read(env, i, low_enable & reg_mask[i], "pstrb 0");

      // clear and restore byte 0
      write(env, i, 32'h0, 4'h1);
      expect_read(env, i, 32'hffff_ff00 & low_enable & reg_mask[i], "pstrb 1 clear");
      write(env, i, reg_reset[i], 4'hf);
      expect_read(env, i, reg_reset[i], "restored");
    endtask

    virtual task body(oui_env env);
      oui_apb_op op;
      bit [11:0] unmapped[8] = '{
          12'h00c,
          12'h030,
          12'h03c,
          12'h058,
          12'h068,
          12'h090,
          12'h100,
          12'hffc
      };
      int ctrl;
      int irq_status;
      int irq_enable;
      bit [31:0] done_mask;
      bit [31:0] smp_err_mask;

      // build and check the table
      build_table();
      check_header();
      ctrl = index("CTRL");
      irq_status = index("IRQ_STATUS");
      irq_enable = index("IRQ_ENABLE");
      done_mask = hdr_sym("IRQ_DONE_MASK");
      smp_err_mask = hdr_sym("IRQ_SMP_ERR_MASK");

      // read every reset value
      oui_log::info("reading every register against its reset value");
      foreach (reg_name[i]) expect_read(env, i, reg_reset[i], "reset value");

      // ignore address bits 1:0
      for (int b = 1; b < 4; b++) begin
        apb_access(env, 0, reg_offset[0] | 12'(b), 0, 0, op);
        if (op.slverr || op.rdata != reg_reset[0])
          oui_log::error(
              $sformatf(
              "ID at offset %03h reads %08h slverr %0d", reg_offset[0] | 12'(b), op.rdata, op.slverr
              ));
      end

      // write the RW patterns
      oui_log::info("writing patterns to the RW registers");
      write(env, ctrl, reg_reset[ctrl] & ~hdr_sym("CTRL_ENABLE_MASK"), 4'hf);
      foreach (reg_name[i]) if (reg_access[i] == ACC_RW && i != ctrl) check_rw(env, i);
      check_rw(env, ctrl);

      // write the other registers
      oui_log::info("writing the RO, WO and W1C registers");
      foreach (reg_name[i]) begin
        if (reg_access[i] == ACC_RW) continue;
        write(env, i, ~reg_reset[i], 4'hf);
        expect_read(env, i, reg_reset[i], "after a write");
      end

      // access unmapped addresses
      oui_log::info("accessing unmapped addresses");
      foreach (unmapped[u]) begin
        apb_access(env, 0, unmapped[u], 0, 0, op);
        if (!op.slverr || op.rdata != 0)
          oui_log::error($sformatf(
                         "read of unmapped %03h: data %08h slverr %0d, expected zero with pslverr",
                         unmapped[u],
                         op.rdata,
                         op.slverr
                         ));
        apb_access(env, 1, unmapped[u], 32'hffff_ffff, 4'hf, op);
        if (!op.slverr)
          oui_log::error($sformatf("write to unmapped %03h completed without pslverr", unmapped[u]
                         ));
      end
      foreach (reg_name[i]) expect_read(env, i, reg_reset[i], "after unmapped writes");

      // race W1C and event
      check_w1c_collision(env, irq_status, smp_err_mask);

      // wait for the DONE interrupt
      oui_log::info("waiting for the packet to complete");
      do begin
        apb_access(env, 0, reg_offset[irq_status], 0, 0, op);
        if (!op.rdata[0]) env.wait_cycles(100);
      end while (!(op.rdata & done_mask) && !env.wd.fired);
      env.wait_cycles(4);
      check_irq(env, 0, "IRQ_ENABLE zero");

      // enable, mask and clear
      write(env, irq_enable, done_mask, 4'hf);
      check_irq(env, 1, "DONE enabled");
      apb_access(env, 0, reg_offset[irq_status], 0, 0, op);
      write(env, irq_enable, hdr_sym("IRQ_ALL_MASK") & ~op.rdata, 4'hf);
      check_irq(env, 0, "every clear bit enabled");
      write(env, irq_enable, done_mask, 4'hf);
      write(env, irq_status, ~(done_mask | smp_err_mask), 4'hf);
      expect_read(env, irq_status, done_mask | smp_err_mask, "W1C of the other bits");
      check_irq(env, 1, "W1C of the other bits");
      write(env, irq_status, done_mask, 4'h2);
      expect_read(env, irq_status, done_mask | smp_err_mask, "W1C with pstrb off the bit");
      write(env, irq_status, done_mask, 4'h1);
      expect_read(env, irq_status, smp_err_mask, "W1C of DONE");
      check_irq(env, 0, "DONE cleared");

      // check LAST_PKT and LAST_HDR
      apb_access(env, 0, reg_offset[index("LAST_PKT")], 0, 0, op);
      if (!(op.rdata & hdr_sym(
              "LAST_PKT_VALID_MASK"
          )) || (op.rdata & hdr_sym(
              "LAST_PKT_CAUSE_MASK"
          )) != 0)
        oui_log::error($sformatf("LAST_PKT %08h, expected VALID with cause completed", op.rdata));
      apb_access(env, 0, reg_offset[index("LAST_HDR")], 0, 0, op);
      if (!(op.rdata & hdr_sym(
              "LAST_HDR_VALID_MASK"
          )) || (op.rdata & hdr_sym(
              "LAST_HDR_NSS_MASK"
          )) >> hdr_sym(
              "LAST_HDR_NSS_SHIFT"
          ) != 1 || (op.rdata & hdr_sym(
              "LAST_HDR_MOD_MASK"
          )) >> hdr_sym(
              "LAST_HDR_MOD_SHIFT"
          ) != MOD_QPSK || (op.rdata & hdr_sym(
              "LAST_HDR_LEN_MASK"
          )) >> hdr_sym(
              "LAST_HDR_LEN_SHIFT"
          ) != 2)
        oui_log::error($sformatf("LAST_HDR %08h, expected VALID, nss 1, QPSK, length 2", op.rdata));
      write(env, irq_enable, 0, 4'hf);
    endtask

    // check o_irq after two cycles
    task check_irq(oui_env env, bit expected, string what);
      env.wait_cycles(2);
      if (env.sys.irq !== expected)
        oui_log::error($sformatf("%0s: o_irq is %0b, expected %0b", what, env.sys.irq, expected));
      else oui_log::info($sformatf("%0s: o_irq %0b as expected", what, expected));
    endtask

    // Scan a W1C of SMP_ERR over the cycles around an early strobe. The bit may be set up to
    // two cycles after the strobe, so the check only asks that the outcome changes once, from
    // set while the write is no later than the set cycle to clear after it.
    task check_w1c_collision(oui_env env, int irq_status, bit [31:0] smp_err_mask);
      int offset[$];
      bit kept[$];
      bit found;
      string text;

      oui_log::info("scanning a W1C of SMP_ERR around an early strobe");
      for (int k = 0; k < 8; k++) begin
        oui_apb_op write_op;
        oui_apb_op read_op;
        int early;

        // bring a strobe in early
        early = env.drv.n_early;
        while (env.sys.cycle != env.drv.last_strobe && !env.wd.fired) env.wait_cycles(1);
        env.drv.strobe_at(env.sys.cycle + 4);
        env.wait_cycles(k);
        write_op = env.apb.write(reg_offset[irq_status], smp_err_mask);
        while ((!write_op.done || env.drv.n_early == early) && !env.wd.fired) env.wait_cycles(1);
        offset.push_back(int'(write_op.done_cycle - env.drv.last_strobe));
        env.wait_cycles(4);
        apb_access(env, 0, reg_offset[irq_status], 0, 0, read_op);
        kept.push_back((read_op.rdata & smp_err_mask) != 0);
        text = {text, $sformatf(" %0d:%0d", offset[$], kept[$])};

        // clear for the next trial
        write(env, irq_status, smp_err_mask, 4'hf);
      end
      oui_log::info($sformatf("W1C cycle after the strobe : bit kept,%0s", text));

      // find the set cycle
      found = 0;
      for (int set = 0; set <= 2; set++) begin
        bit match;
        match = 1;
        foreach (offset[t]) if (kept[t] != (offset[t] <= set)) match = 0;
        if (match) begin
          found = 1;
          oui_log::info($sformatf(
                        "SMP_ERR is set %0d cycles after the strobe and a W1C in that cycle leaves it set",
                        set
                        ));
        end
      end
      if (!found)
        oui_log::error(
            $sformatf(
            "W1C of SMP_ERR around an early strobe (write cycle - strobe cycle : kept)%0s", text));

      // Leave SMP_ERR set, because the final check expects it after early strobes.
      begin
        int early;
        early = env.drv.n_early;
        while (env.sys.cycle != env.drv.last_strobe && !env.wd.fired) env.wait_cycles(1);
        env.drv.strobe_at(env.sys.cycle + 4);
        while (env.drv.n_early == early && !env.wd.fired) env.wait_cycles(1);
        env.wait_cycles(4);
      end
    endtask
  endclass

  // reset at several points
  class oui_test_reset_points extends oui_test;
    string point[4] = '{"preamble", "header wait", "data", "elastic buffer full"};

    function new();
      super.new("reset_points");
    endfunction

    virtual function void configure(oui_env env);
      env.cfg.allow_drop = 1;
      env.cfg.expect_complete = 4;
      foreach (point[i]) begin
        oui_pkt_item pkt;
        pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, (i == 3) ? 24 : 6);
        pkt.gap = (i == 0) ? 600 : 1500;
        env.add_packet(pkt);
        pkt = make_pkt(BW_MAX, 0, 1, MOD_QAM16, 3);
        pkt.gap = 1500;
        env.add_packet(pkt);
      end
    endfunction

    // wait for the reset point
    task wait_point(oui_env env, int i, int blocks);
      bit [31:0] status;
      bit [31:0] wait_mask;
      int drops;
      case (i)
        0: begin
          // Reset in the long training field, too late for the short one to be found again.
          while (!env.probe.tim_valid && !env.wd.fired) env.wait_cycles(1);
          env.wait_cycles(100);
        end
        1: begin
          // reset awaiting the header
          wait_mask = hdr_sym("STATUS_HDR_WAIT_MASK");
          do begin
            env.read_reg(12'(hdr_sym("STATUS_OFFSET")), status);
          end while (!(status & wait_mask) && !env.wd.fired);
        end
        2: begin
          // reset in the data
          while (env.sb.n_blocks < blocks + 4 && !env.wd.fired) env.wait_cycles(1);
          env.wait_cycles(100);
        end
        default: begin
          // Hold TREADY low from the first data block until three blocks wait for the port. The
          // buffer holds two blocks of the widest packet, and a reset after a tone buffer drop
          // would leave the drop count of the testbench against a cleared DROP_CNT.
          while (env.sb.n_blocks < blocks + 3 && !env.wd.fired) env.wait_cycles(1);
          drops = env.n_tb_drop;
          env.mon.hold = 1;
          while (env.sb.pending_blocks() < 3 && env.n_tb_drop == drops && !env.wd.fired)
          env.wait_cycles(1);
          env.wait_cycles(100);
          if (env.n_tb_drop != drops) oui_log::error("a symbol was dropped before the reset");
        end
      endcase
    endtask

    virtual task body(oui_env env);
      bit [31:0] ctrl_reset;
      ctrl_reset = BW40_EN ? 32'h7 : 32'h5;
      foreach (point[i]) begin
        int blocks;
        int decoded;
        int completed;
        blocks = env.sb.n_blocks;
        wait_point(env, i, blocks);
        oui_log::info($sformatf("asserting reset in the %0s of packet %0d", point[i], 2 * i));

        // Release TREADY with the reset, so that the first cycle after it has TREADY high.
        env.mon.hold = 0;
        env.reset_pulse(12 + 4 * i, 1);

        // check the first cycle
        while ((env.touch_read == null || !env.touch_read.done) && !env.wd.fired)
        env.wait_cycles(1);
        if (env.touch_read.aborted || env.touch_read.slverr || env.touch_read.rdata != ctrl_reset)
          oui_log::error($sformatf(
                         "%0s: APB read of CTRL in the first cycle after reset: %08h, expected %08h",
                         point[i],
                         env.touch_read.rdata,
                         ctrl_reset
                         ));
        if (env.timeline.cycle_of(0) != env.reset_end_cycle + 1)
          oui_log::error($sformatf(
                         "%0s: sample in the first cycle after reset was not taken", point[i]));
        if (env.touch_read.done_cycle != env.reset_end_cycle + 1)
          oui_log::error($sformatf(
                         "%0s: APB read after reset completed at cycle %0d, expected %0d",
                         point[i],
                         env.touch_read.done_cycle,
                         env.reset_end_cycle + 1
                         ));

        // wait for the clean packet
        decoded   = env.hdr.n_decoded;
        completed = env.model.n_pkt_end[PKT_OK];
        while (env.hdr.n_decoded == decoded && !env.wd.fired) env.wait_cycles(1);
        oui_log::info($sformatf("packet %0d after the reset has its header", 2 * i + 1));
        while (env.model.n_pkt_end[PKT_OK] == completed && !env.wd.fired) env.wait_cycles(100);
        oui_log::info($sformatf("packet %0d after the reset completed", 2 * i + 1));
      end
    endtask
  endclass

  `include "oui_tests_cover.svh"
  `include "oui_tests_accuracy.svh"
  `include "oui_tests_race.svh"
  `include "oui_tests_review.svh"
  `include "oui_tests_hunt.svh"
  `include "oui_tests_release.svh"
  `include "oui_tests_restart.svh"

  // create a test by name
  function automatic oui_test create(string name);
    oui_test_smoke smoke;
    oui_test_one_stream one_stream;
    oui_test_mrc mrc;
    oui_test_mimo mimo;
    oui_test_sic sic;
    oui_test_latency latency;
    oui_test_bp_buffer bp_buffer;
    oui_test_bp_heavy bp_heavy;
    oui_test_hdr_deadline hdr_deadline;
    oui_test_hdr_late hdr_late;
    oui_test_same_cols same_cols;
    oui_test_restart restart;
    oui_test_sfo_slip sfo_slip;
    oui_test_clip_agc clip_agc;
    oui_test_llr_range llr_range;
    oui_test_hdr_strobe hdr_strobe;
    oui_test_snr_step snr_step;
    oui_test_cfo_edge cfo_edge;
    oui_test_back_to_back back_to_back;
    oui_test_qr_deadline qr_deadline;
    oui_test_bp_stall_next bp_stall_next;
    oui_test_cfg_search cfg_search;
    oui_test_reset_mid reset_mid;
    oui_test_random random_test;
    oui_test_regs regs;
    oui_test_reset_points reset_points;
    oui_test_cover_cfo cover_cfo;
    oui_test_cover_snr cover_snr;
    oui_test_cover_hdr cover_hdr;
    oui_test_cover_false_alarm cover_false_alarm;
    oui_test_cover_reset cover_reset;
    oui_test_accuracy accuracy;
    oui_test_bank_window bank_window;
    oui_test_race_count_read race_count_read;
    oui_test_race_status_read race_status_read;
    oui_test_race_clear race_clear;
    oui_test_race_clear_sat race_clear_sat;
    oui_test_hunt_b2b hunt_b2b;
    oui_test_hunt_restart hunt_restart;
    oui_test_hunt_stall hunt_stall;
    oui_test_hunt_reset hunt_reset;
    oui_test_hunt_hdr_window hunt_hdr_window;
    oui_test_hunt_strobe hunt_strobe;
    oui_test_hunt_apb hunt_apb;
    oui_test_release_cfg_det release_cfg_det;
    oui_test_release_aborts release_aborts;
    oui_test_release_restart_abort release_restart_abort;
    oui_test_release_ovf_restart release_ovf_restart;
    oui_test_release_stall_edge release_stall_edge;
    oui_test_release_reset1 release_reset1;
    oui_test_release_enable release_enable;
    oui_test_release_len release_len;
    oui_test_release_stream_end release_stream_end;
    oui_test_release_drop_clear release_drop_clear;
    oui_test_restart_trim restart_trim;
    oui_test_weak_col0 weak_col0;
    oui_test_restart_mtf_data0 restart_mtf_data0;
    oui_test_restart_pair_mtf restart_pair_mtf;
    oui_test_restart_pair_data restart_pair_data;
    oui_test_restart_pair_settle restart_pair_settle;
    oui_test_weak_col0_sweep weak_col0_sweep;
    case (name)
      "smoke": begin
        smoke = new;
        return smoke;
      end
      "one_stream": begin
        one_stream = new;
        return one_stream;
      end
      "mrc": begin
        mrc = new;
        return mrc;
      end
      "mimo": begin
        mimo = new;
        return mimo;
      end
      "sic": begin
        sic = new;
        return sic;
      end
      "latency": begin
        latency = new;
        return latency;
      end
      "bp_buffer": begin
        bp_buffer = new;
        return bp_buffer;
      end
      "bp_heavy": begin
        bp_heavy = new;
        return bp_heavy;
      end
      "hdr_deadline": begin
        hdr_deadline = new;
        return hdr_deadline;
      end
      "hdr_strobe": begin
        hdr_strobe = new;
        return hdr_strobe;
      end
      "llr_range": begin
        llr_range = new;
        return llr_range;
      end
      "clip_agc": begin
        clip_agc = new;
        return clip_agc;
      end
      "sfo_slip": begin
        sfo_slip = new;
        return sfo_slip;
      end
      "restart": begin
        restart = new;
        return restart;
      end
      "same_cols": begin
        same_cols = new;
        return same_cols;
      end
      "hdr_late": begin
        hdr_late = new;
        return hdr_late;
      end
      "snr_step": begin
        snr_step = new;
        return snr_step;
      end
      "cfo_edge": begin
        cfo_edge = new;
        return cfo_edge;
      end
      "bp_stall_next": begin
        bp_stall_next = new;
        return bp_stall_next;
      end
      "qr_deadline": begin
        qr_deadline = new;
        return qr_deadline;
      end
      "back_to_back": begin
        back_to_back = new;
        return back_to_back;
      end
      "cfg_search": begin
        cfg_search = new;
        return cfg_search;
      end
      "reset_mid": begin
        reset_mid = new;
        return reset_mid;
      end
      "random": begin
        random_test = new;
        return random_test;
      end
      "regs": begin
        regs = new;
        return regs;
      end
      "reset_points": begin
        reset_points = new;
        return reset_points;
      end
      "cover_cfo": begin
        cover_cfo = new;
        return cover_cfo;
      end
      "cover_snr": begin
        cover_snr = new;
        return cover_snr;
      end
      "cover_hdr": begin
        cover_hdr = new;
        return cover_hdr;
      end
      "cover_false_alarm": begin
        cover_false_alarm = new;
        return cover_false_alarm;
      end
      "cover_reset": begin
        cover_reset = new;
        return cover_reset;
      end
      "accuracy": begin
        accuracy = new;
        return accuracy;
      end
      "bank_window": begin
        bank_window = new;
        return bank_window;
      end
      "race_count_read": begin
        race_count_read = new;
        return race_count_read;
      end
      "race_status_read": begin
        race_status_read = new;
        return race_status_read;
      end
      "race_clear": begin
        race_clear = new;
        return race_clear;
      end
      "race_clear_sat": begin
        race_clear_sat = new;
        return race_clear_sat;
      end
      "hunt_b2b": begin
        hunt_b2b = new;
        return hunt_b2b;
      end
      "hunt_restart": begin
        hunt_restart = new;
        return hunt_restart;
      end
      "hunt_stall": begin
        hunt_stall = new;
        return hunt_stall;
      end
      "hunt_reset": begin
        hunt_reset = new;
        return hunt_reset;
      end
      "hunt_hdr_window": begin
        hunt_hdr_window = new;
        return hunt_hdr_window;
      end
      "hunt_strobe": begin
        hunt_strobe = new;
        return hunt_strobe;
      end
      "hunt_apb": begin
        hunt_apb = new;
        return hunt_apb;
      end
      "release_cfg_det": begin
        release_cfg_det = new;
        return release_cfg_det;
      end
      "release_aborts": begin
        release_aborts = new;
        return release_aborts;
      end
      "release_restart_abort": begin
        release_restart_abort = new;
        return release_restart_abort;
      end
      "release_ovf_restart": begin
        release_ovf_restart = new;
        return release_ovf_restart;
      end
      "release_stall_edge": begin
        release_stall_edge = new;
        return release_stall_edge;
      end
      "release_reset1": begin
        release_reset1 = new;
        return release_reset1;
      end
      "release_enable": begin
        release_enable = new;
        return release_enable;
      end
      "release_drop_clear": begin
        release_drop_clear = new;
        return release_drop_clear;
      end
      "release_stream_end": begin
        release_stream_end = new;
        return release_stream_end;
      end
      "release_len": begin
        release_len = new;
        return release_len;
      end
      "restart_trim": begin
        restart_trim = new;
        return restart_trim;
      end
      "weak_col0": begin
        weak_col0 = new;
        return weak_col0;
      end
      "restart_mtf_data0": begin
        restart_mtf_data0 = new;
        return restart_mtf_data0;
      end
      "restart_pair_mtf": begin
        restart_pair_mtf = new;
        return restart_pair_mtf;
      end
      "restart_pair_data": begin
        restart_pair_data = new;
        return restart_pair_data;
      end
      "restart_pair_settle": begin
        restart_pair_settle = new;
        return restart_pair_settle;
      end
      "weak_col0_sweep": begin
        weak_col0_sweep = new;
        return weak_col0_sweep;
      end
      default: return null;
    endcase
  endfunction

endpackage
