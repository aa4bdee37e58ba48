// Restart and trim tests

// Convert an rms amplitude in ADC LSB to the level in dBFS x 100, with 0 dBFS at 2048 LSB.
function automatic int level_of(real lsb);
  return int'(2000.0 * $log10(lsb / 2048.0));
endfunction

function automatic int sext24(bit [31:0] value);
  return int'($signed(value[23:0]));
endfunction

// first packet sample after the first 64 samples of data symbol 0
function automatic int data0_late(int nss);
  return 640 + MTF_LEN * ((nss <= 1) ? 1 : (nss == 2) ? 2 : 4);
endfunction

// shared restart checks
class oui_restart_test extends oui_release_test;
  longint restart_set[$];

  function new(string name);
    super.new(name);
  endfunction

  // record each restart with its sample
  task watch_restarts(oui_env env);
    forever begin
      @(posedge env.sys.clk);
      if (!env.sys.rst_n || !env.probe.restart_valid) continue;
      restart_set.push_back(env.timeline.stream_of(env.timeline.count() - 1));
      oui_log::info($sformatf("restart at stream set %0d", restart_set[$]));
    end
  endtask

  virtual task body(oui_env env);
    start_release(env);
    fork
      watch_restarts(env);
    join_none
  endtask

  // compare the model's packet ends with the plan
  function void expect_ends(oui_env env, int completed, int preempted);
    int want[6];
    bit differ;
    string text;
    want = '{completed, 0, preempted, 0, 0, 0};
    text = "";
    differ = 0;
    foreach (want[c]) begin
      text = {text, $sformatf(" %0d", env.model.n_pkt_end[c])};
      if (env.model.n_pkt_end[c] != want[c]) differ = 1;
    end
    if (differ)
      oui_log::error($sformatf(
                     "seed %0d: packet ends by cause 0 to 5:%0s, expected %0d completed and %0d pre-empted",
                     env.cfg.seed,
                     text,
                     completed,
                     preempted
                     ));
    else oui_log::info($sformatf("packet ends by cause 0 to 5:%0s as planned", text));
  endfunction

  // Expect the restart within 252 samples of the new STF, the latest that still leaves the new
  // packet its detection.
  function void expect_restart_on(oui_env env, oui_pkt_item pkt);
    longint stf;
    stf = pkt.p0 - 3 * LTF_LEN;
    if (restart_set.size() != 1)
      oui_log::error($sformatf(
                     "seed %0d: %0d restarts on the DUT, expected 1", env.cfg.seed, restart_set.size()
                     ));
    else if (restart_set[0] < stf || restart_set[0] > stf + 252)
      oui_log::error($sformatf(
                     "seed %0d: restart at set %0d, the stronger STF starts at set %0d",
                     env.cfg.seed,
                     restart_set[0],
                     stf
                     ));
    else
      oui_log::info($sformatf(
                    "restart %0d sets after the stronger STF", restart_set[0] - stf));
  endfunction

  // Expect one restart from set first to set last, within 252 samples of the stronger STF.
  function void expect_restart_in(oui_env env, oui_pkt_item pkt, longint first, longint last);
    longint stf;
    longint at;
    int     n;
    stf = pkt.p0 - 3 * LTF_LEN;
    n = 0;
    foreach (restart_set[i])
    if (restart_set[i] >= first && restart_set[i] <= last) begin
      n++;
      at = restart_set[i];
    end
    if (n != 1)
      oui_log::error($sformatf(
                     "seed %0d: %0d restarts on the DUT from set %0d to %0d, expected 1",
                     env.cfg.seed,
                     n,
                     first,
                     last
                     ));
    else if (at < stf || at > stf + 252)
      oui_log::error($sformatf(
                     "seed %0d: restart at set %0d, the stronger STF of packet %0d starts at set %0d",
                     env.cfg.seed,
                     at,
                     pkt.index,
                     stf
                     ));
    else
      oui_log::info($sformatf(
                    "packet %0d: restart %0d sets after its STF", pkt.index, at - stf));
  endfunction

  // check one packet's data blocks on the port
  function void expect_blocks(oui_env env, int index, oui_pkt_item pkt);
    if (index >= pkt_data_blocks.size())
      oui_log::error($sformatf(
                     "seed %0d: %0d packets on the port, packet %0d missing",
                     env.cfg.seed,
                     pkt_data_blocks.size(),
                     pkt.index
                     ));
    else if (pkt_data_blocks[index] != pkt.len || pkt_nss[index] != pkt.nss)
      oui_log::error($sformatf(
                     "seed %0d: packet %0d gave %0d data blocks of %0d streams, sent %0d of %0d",
                     env.cfg.seed,
                     pkt.index,
                     pkt_data_blocks[index],
                     pkt_nss[index],
                     pkt.len,
                     pkt.nss
                     ));
  endfunction
endclass

// keep the pre-empted packet's trim out
class oui_test_restart_trim extends oui_restart_test;
  bit        fine_seen = 0;
  bit [31:0] fine_info;
  bit [31:0] coarse_reg;
  bit [31:0] fine_reg;

  function new();
    super.new("restart_trim");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item first;
    oui_pkt_item second;
    int          symbol;
    int          symbol_len;
    int          spread;
    env.cfg.expect_complete = 1;

    // send the weak packet
    first = make_pkt(arg_bw40(env), arg_gi_short(env), 1, MOD_BPSK, 8);
    first.chan = oui_pkt_item::CHAN_MULTIPATH;
    first.level_x100 = level_of(40.0);
    first.cfo_hz = $urandom_range(200000) - 100000;
    spread = $urandom_range(12);
    oui_dpi_scn_delay_spread(spread);
    env.add_packet(first);
    oui_log::info($sformatf("packet 0 delay spread %0d ns", spread));

    // start the stronger one in data symbol 2 to 5
    second = make_pkt(arg_bw40(env), arg_gi_short(env), 1, MOD_QPSK, 2);
    second.level_x100 = first.level_x100 + 1500;
    second.cfo_hz = $urandom_range(300000) - 150000;
    symbol = $urandom_range(5, 2);
    symbol_len = (first.gi_short ? GI_SHORT : GI_LONG) + FFT_N;
    second.overlap = first.field_start(oui_pkt_item::FIELD_DATA) + symbol * symbol_len +
        $urandom_range(symbol_len - 1);
    env.add_packet(second);
    oui_log::info($sformatf(
                  "packet 1 starts in data symbol %0d of packet 0, %0d sets after its STF",
                  symbol,
                  second.overlap
                  ));
  endfunction

  // log the trims around the new packet's coarse load
  task watch_trims(oui_env env);
    bit coarse_done;
    coarse_done = 0;
    forever begin
      @(posedge env.sys.clk);
      if (restart_set.size() > 0 && env.probe.nco_load && !coarse_done) begin
        coarse_done = 1;
        oui_log::info("coarse load of the new packet");
      end
      if (env.probe.trim_valid)
        oui_log::info($sformatf(
                      "trim of %0d (%0.1f Hz) %0s",
                      sext24(32'(env.probe.trim_freq)),
                      real'(sext24(32'(env.probe.trim_freq))) * 40.0e6 / real'(1 << NCO_W),
                      restart_set.size() == 0 ? "before the restart" :
                      coarse_done ? "after the new coarse load" : "after the restart"
                      ));
    end
  endtask

  virtual task body(oui_env env);
    super.body(env);
    fork
      watch_trims(env);
    join_none

    // set the loop under test
    env.write_field(oui_regs::F_AGC_SETTLE, 1);
    env.write_field(oui_regs::F_LOOP_GAIN, 'h91);
    if (env.drv.next >= env.pkts[0].p0 - 3 * LTF_LEN)
      oui_log::error("AGC_SETTLE and LOOP_GAIN written after the first STF");

    // wait for the new packet's fine event
    while (restart_set.size() == 0 && !env.drv.done() && !env.wd.fired) env.wait_cycles(1);
    while (!env.probe.fine_valid && !env.drv.done() && !env.wd.fired) env.wait_cycles(1);
    if (!env.probe.fine_valid) return;
    fine_info = 32'(env.probe.info.fine_freq);

    // read the frequencies
    env.wait_cycles(4);
    env.read_reg(12'(hdr_sym("COARSE_FREQ_OFFSET")), coarse_reg);
    env.read_reg(12'(hdr_sym("FINE_FREQ_OFFSET")), fine_reg);
    fine_seen = 1;
    oui_log::info($sformatf(
                  "after the fine event: COARSE_FREQ %0d FINE_FREQ %0d, o_info.fine_freq %0d",
                  sext24(coarse_reg),
                  sext24(fine_reg),
                  sext24(fine_info)
                  ));
  endtask

  virtual task check(oui_env env);
    oui_rec     fine_rec;
    oui_pkt_item second;
    int         bound;
    int         offset;
    real        total_hz;
    second = env.pkts[1];
    bound = env.cfg.arg_int("cfo_bound", 1000);

    // check the outcome
    expect_ends(env, 1, 1);
    expect_restart_on(env, second);
    if (pkt_data_blocks.size() != 2)
      oui_log::error($sformatf(
                     "seed %0d: %0d packets on the port, expected 2", env.cfg.seed, pkt_data_blocks.size()
                     ));
    else begin
      if (pkt_data_blocks[0] >= env.pkts[0].len)
        oui_log::error($sformatf(
                       "seed %0d: the pre-empted packet gave all %0d data blocks",
                       env.cfg.seed,
                       pkt_data_blocks[0]
                       ));
      expect_blocks(env, 1, second);
    end

    // compare the registers with the model's fine record of the new packet
    fine_rec = env.chk[REC_FINE].last_ref;
    if (!fine_seen || fine_rec == null || fine_rec.v.size() < 4) begin
      oui_log::error($sformatf("seed %0d: no fine event of the new packet", env.cfg.seed));
      check_release(env);
      return;
    end
    offset = (fine_rec.v[0] - second.p0) & 16'hffff;
    if (offset >= 32768) offset -= 65536;
    if (offset < -HDR_LEN || offset > HDR_LEN)
      oui_log::error($sformatf(
                     "seed %0d: the last model fine record has p0 %0d, the new packet %0d",
                     env.cfg.seed,
                     fine_rec.v[0],
                     second.p0 & 16'hffff
                     ));
    if (sext24(fine_reg) != sext24(fine_info))
      oui_log::error($sformatf(
                     "seed %0d: FINE_FREQ %0d, o_info.fine_freq %0d at the fine event",
                     env.cfg.seed,
                     sext24(fine_reg),
                     sext24(fine_info)
                     ));
    if (sext24(fine_reg) != sext24(fine_rec.v[3]) || sext24(coarse_reg) != sext24(fine_rec.v[2]))
      oui_log::error($sformatf(
                     "seed %0d: FINE_FREQ %0d COARSE_FREQ %0d, the model's estimate of the new packet %0d and %0d",
                     env.cfg.seed,
                     sext24(fine_reg),
                     sext24(coarse_reg),
                     sext24(fine_rec.v[3]),
                     sext24(fine_rec.v[2])
                     ));

    // check the increment against the true offset
    total_hz = real'(sext24(coarse_reg) + sext24(fine_reg)) * 40.0e6 / real'(1 << NCO_W);
    if (total_hz - second.cfo_hz > bound || second.cfo_hz - total_hz > bound)
      oui_log::error($sformatf(
                     "seed %0d: COARSE_FREQ + FINE_FREQ is %0.1f Hz, the new packet has %0d Hz, error %0.1f Hz over the %0d Hz bound",
                     env.cfg.seed,
                     total_hz,
                     second.cfo_hz,
                     total_hz - second.cfo_hz,
                     bound
                     ));
    else
      oui_log::info($sformatf(
                    "COARSE_FREQ + FINE_FREQ is %0.1f Hz, true %0d Hz, error %0.1f Hz within %0d Hz",
                    total_hz,
                    second.cfo_hz,
                    total_hz - second.cfo_hz,
                    bound
                    ));
    check_release(env);
  endtask
endclass

// send packets with a weak transmit antenna 0
class oui_test_weak_col0 extends oui_restart_test;
  function new();
    super.new("weak_col0");
  endfunction

  virtual function void configure(oui_env env);
    int n_pkt;
    int nss;
    n_pkt = env.cfg.arg_int("npkt", 2);
    nss = env.cfg.arg_int("nss", MAX_STREAMS);
    env.cfg.expect_complete = n_pkt;
    oui_dpi_scn_noise(level_of(1.0));
    for (int i = 0; i < n_pkt; i++) begin
      oui_pkt_item pkt;
      pkt = make_pkt(arg_bw40(env), arg_gi_short(env), nss, $urandom_range(3), 2);
      pkt.chan = oui_pkt_item::CHAN_FLAT_RAYLEIGH;
      pkt.level_x100 = level_of(300.0);
      pkt.snr_x100 = level_of(300.0) - level_of(1.0);
      pkt.tx_gain_x1000[0] = env.cfg.arg_int("tx0_gain", 250);
      pkt.gap = (i == 0) ? 600 : 1000;
      env.add_packet(pkt);
    end
  endfunction

  virtual task check(oui_env env);
    expect_ends(env, env.pkts.size(), 0);
    if (restart_set.size() != 0)
      oui_log::error($sformatf(
                     "seed %0d: %0d restarts on the DUT, first at set %0d",
                     env.cfg.seed,
                     restart_set.size(),
                     restart_set[0]
                     ));
    if (pkt_data_blocks.size() != env.pkts.size())
      oui_log::error($sformatf(
                     "seed %0d: %0d packets on the port, sent %0d",
                     env.cfg.seed,
                     pkt_data_blocks.size(),
                     env.pkts.size()
                     ));
    foreach (env.pkts[i]) expect_blocks(env, i, env.pkts[i]);
    check_release(env);
  endtask
endclass


// send a stronger packet in the MTF or late in data symbol 0
class oui_test_restart_mtf_data0 extends oui_restart_test;
  bit in_mtf;

  function new();
    super.new("restart_mtf_data0");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item first;
    oui_pkt_item second;
    int          at;
    in_mtf = env.cfg.arg_int("mtf", 0) != 0;
    env.cfg.expect_complete = 1;

    // send the current packet
    first = make_pkt(arg_bw40(env), arg_gi_short(env), env.cfg.arg_int("nss", MAX_STREAMS),
                     MOD_QAM16, env.cfg.arg_int("len", 12));
    first.chan = env.cfg.arg_int("chan", oui_pkt_item::CHAN_UNITARY);
    first.level_x100 = env.cfg.arg_int("level", -3000);
    first.cfo_hz = $urandom_range(200000) - 100000;
    first.tx_gain_x1000[0] = env.cfg.arg_int("tx0_gain", 1000);
    env.add_packet(first);

    // place the stronger STF
    if (in_mtf) at = MTF_START + env.cfg.arg_int("offset", 100);
    else at = data0_late(first.nss) + env.cfg.arg_int("offset", 16);
    second = make_pkt(arg_bw40(env), arg_gi_short(env), 1, MOD_QPSK, 2);
    second.level_x100 = first.level_x100 + 1500;
    second.cfo_hz = $urandom_range(200000) - 100000;
    second.overlap = 3 * LTF_LEN + at;
    env.add_packet(second);
    oui_log::info($sformatf(
                  "packet 1 starts at packet sample %0d of packet 0, in its %0s",
                  at,
                  in_mtf ? "MTF" : "data symbol 0"
                  ));
  endfunction

  virtual task check(oui_env env);
    expect_ends(env, 1, 1);
    expect_restart_on(env, env.pkts[1]);
    if (pkt_data_blocks.size() != 2)
      oui_log::error($sformatf(
                     "seed %0d: %0d packets on the port, expected 2",
                     env.cfg.seed,
                     pkt_data_blocks.size()
                     ));
    else expect_blocks(env, 1, env.pkts[1]);
    check_release(env);
  endtask
endclass

// send pairs of a packet and a stronger one that pre-empts it
virtual class oui_restart_pair_test extends oui_restart_test;
  oui_pkt_item firsts[$];
  oui_pkt_item seconds[$];

  function new(string name);
    super.new(name);
  endfunction

  pure virtual function oui_pkt_item make_first(oui_env env);

  // packet sample of the first packet at which the stronger STF starts
  pure virtual function int place_second(oui_pkt_item first);

  // power step of the stronger packet in dB x 100
  pure virtual function int step_x100();

  virtual function void configure(oui_env env);
    int n_pairs;
    n_pairs = env.cfg.arg_int("pairs", 6);
    env.cfg.expect_complete = n_pairs;
    oui_dpi_scn_noise(level_of(2.0));
    for (int k = 0; k < n_pairs; k++) begin
      oui_pkt_item first;
      oui_pkt_item second;
      int          at;

      // send the current packet from search
      first = make_first(env);
      first.level_x100 = level_of(60.0);
      first.snr_x100 = first.level_x100 - level_of(2.0);
      first.cfo_hz = $urandom_range(200000) - 100000;
      first.gap = (k == 0) ? 600 : 1000;
      env.add_packet(first);
      firsts.push_back(first);

      // start the stronger one inside it
      at = place_second(first);
      second = make_pkt(first.bw40, first.gi_short, 1, MOD_QPSK, 2);
      second.chan = first.chan == oui_pkt_item::CHAN_IDENTITY ? oui_pkt_item::CHAN_IDENTITY :
          oui_pkt_item::CHAN_UNITARY;
      second.level_x100 = first.level_x100 + step_x100();
      second.snr_x100 = second.level_x100 - level_of(2.0);
      second.cfo_hz = $urandom_range(200000) - 100000;
      second.overlap = 3 * LTF_LEN + at;
      env.add_packet(second);
      seconds.push_back(second);
      oui_log::info($sformatf(
                    "pair %0d: packet %0d starts at packet sample %0d of packet %0d (%0d streams)",
                    k,
                    second.index,
                    at,
                    first.index,
                    first.nss
                    ));
    end
  endfunction

  virtual task check(oui_env env);
    expect_ends(env, seconds.size(), firsts.size());

    // one restart per pair on the stronger STF
    foreach (seconds[k]) begin
      longint last;
      last = (k + 1 < firsts.size()) ? firsts[k+1].p0 - 3 * LTF_LEN - 1 : longint'(1) << 40;
      expect_restart_in(env, seconds[k], firsts[k].p0 - 3 * LTF_LEN, last);
    end

    // cut short the first packet of each pair and deliver the second whole
    if (pkt_data_blocks.size() != 2 * seconds.size())
      oui_log::error($sformatf(
                     "seed %0d: %0d packets on the port, expected %0d",
                     env.cfg.seed,
                     pkt_data_blocks.size(),
                     2 * seconds.size()
                     ));
    else
      foreach (seconds[k]) begin
        if (pkt_data_blocks[2*k] >= firsts[k].len)
          oui_log::error($sformatf(
                         "seed %0d: the pre-empted packet %0d gave all %0d data blocks",
                         env.cfg.seed,
                         firsts[k].index,
                         pkt_data_blocks[2*k]
                         ));
        expect_blocks(env, 2 * k + 1, seconds[k]);
        oui_log::info($sformatf(
                      "pair %0d: %0d data blocks of packet %0d, %0d of packet %0d",
                      k,
                      pkt_data_blocks[2*k],
                      firsts[k].index,
                      pkt_data_blocks[2*k+1],
                      seconds[k].index
                      ));
      end
    check_release(env);
  endtask
endclass

// pre-empt a MIMO packet in its MTF
class oui_test_restart_pair_mtf extends oui_restart_pair_test;
  function new();
    super.new("restart_pair_mtf");
  endfunction

  virtual function oui_pkt_item make_first(oui_env env);
    oui_pkt_item pkt;
    int          spread;
    pkt = make_pkt(arg_bw40(env), arg_gi_short(env), $urandom_range(MAX_STREAMS, 1),
                   $urandom_range(3), 3);
    pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
    spread = $urandom_range(12);
    oui_dpi_scn_delay_spread(spread);
    oui_log::info($sformatf("packet %0d delay spread %0d ns", env.pkts.size(), spread));
    return pkt;
  endfunction

  virtual function int place_second(oui_pkt_item first);
    int n_ltf;
    n_ltf = (first.nss <= 1) ? 1 : (first.nss == 2) ? 2 : 4;
    return MTF_START + $urandom_range(MTF_LEN * n_ltf - 1);
  endfunction

  virtual function int step_x100();
    return 1500;
  endfunction
endclass

// pre-empt a one-stream packet in its data
class oui_test_restart_pair_data extends oui_restart_pair_test;
  function new();
    super.new("restart_pair_data");
  endfunction

  virtual function oui_pkt_item make_first(oui_env env);
    oui_pkt_item pkt;
    pkt = make_pkt(arg_bw40(env), arg_gi_short(env), 1, $urandom_range(3), 6);
    pkt.chan = oui_pkt_item::CHAN_IDENTITY;
    return pkt;
  endfunction

  virtual function int place_second(oui_pkt_item first);
    return 799 + $urandom_range(400, 100);
  endfunction

  virtual function int step_x100();
    return 1050;
  endfunction
endclass

// pre-empt a one-stream packet with a long AGC settle
class oui_test_restart_pair_settle extends oui_restart_pair_test;
  bit in_mtf;
  int settle;
  int plateau;

  function new();
    super.new("restart_pair_settle");
  endfunction

  virtual function void configure(oui_env env);
    in_mtf = env.cfg.arg_int("mtf", 0) != 0;
    settle = env.cfg.arg_int("settle", 120);
    plateau = env.cfg.arg_int("plateau", 32);
    oui_log::info($sformatf(
                  "AGC_SETTLE %0d PLATEAU_LEN %0d, stronger STF in the %0s",
                  settle,
                  plateau,
                  in_mtf ? "MTF" : "data"
                  ));
    super.configure(env);
  endfunction

  virtual function oui_pkt_item make_first(oui_env env);
    oui_pkt_item pkt;
    pkt = make_pkt(arg_bw40(env), arg_gi_short(env), 1, $urandom_range(3), 6);
    pkt.chan = oui_pkt_item::CHAN_IDENTITY;
    return pkt;
  endfunction

  virtual function int place_second(oui_pkt_item first);
    int data_start;
    data_start = first.field_start(oui_pkt_item::FIELD_DATA) - 3 * LTF_LEN;
    if (in_mtf) return MTF_START + $urandom_range(data_start - MTF_START - 1);
    return data_start + $urandom_range(400, 100);
  endfunction

  virtual function int step_x100();
    return 1500;
  endfunction

  virtual task body(oui_env env);
    super.body(env);

    // set the settle and plateau under test
    env.write_field(oui_regs::F_AGC_SETTLE, settle);
    env.write_field(oui_regs::F_PLATEAU_LEN, plateau);
    if (env.drv.next >= env.pkts[0].p0 - 3 * LTF_LEN)
      oui_log::error("AGC_SETTLE and PLATEAU_LEN written after the first STF");
    else oui_log::info($sformatf("AGC_SETTLE and PLATEAU_LEN written before set %0d", env.drv.next));
  endtask
endclass

// sweep PLATEAU_LEN over packets with a weak transmit antenna 0
class oui_test_weak_col0_sweep extends oui_restart_test;
  int plateau_of[$];
  int weak_of[$];
  int taps_of[$];
  int port_pkt[$];

  function new();
    super.new("weak_col0_sweep");
  endfunction

  virtual function void configure(oui_env env);
    int n_pkt;
    int nss;
    int plateau_min;
    int plateau_max;
    int weak_min;
    int weak_max;
    int taps_max;
    n_pkt = env.cfg.arg_int("npkt", 64);
    nss = env.cfg.arg_int("nss", MAX_STREAMS);
    plateau_min = env.cfg.arg_int("plateau_min", 0);
    plateau_max = env.cfg.arg_int("plateau_max", 15);
    weak_min = env.cfg.arg_int("weak_min", 1800);
    weak_max = env.cfg.arg_int("weak_max", 1800);
    taps_max = env.cfg.arg_int("taps_max", 1);
    env.cfg.expect_complete = -2;
    oui_dpi_scn_noise(level_of(1.0));

    for (int i = 0; i < n_pkt; i++) begin
      oui_pkt_item pkt;
      int          weak_x100;
      int          taps;

      // draw the channel and the weak column
      pkt = make_pkt(arg_bw40(env), arg_gi_short(env), nss, MOD_QPSK, 2);
      weak_x100 = $urandom_range(weak_max, weak_min);
      taps = $urandom_range(taps_max, 1);
      if (taps == 1) pkt.chan = oui_pkt_item::CHAN_FLAT_RAYLEIGH;
      else begin
        // 6 and 12 ns give 2 and 3 taps at the model's 25 ns sample period
        pkt.chan = oui_pkt_item::CHAN_MULTIPATH;
        oui_dpi_scn_delay_spread(6 * (taps - 1));
      end
      pkt.level_x100 = level_of(400.0);
      pkt.snr_x100 = level_of(400.0) - level_of(1.0);
      pkt.tx_gain_x1000[0] = int'(1000.0 * 10.0 ** (-real'(weak_x100) / 2000.0));
      pkt.gap = (i == 0) ? 600 : 400;
      env.add_packet(pkt);

      // step PLATEAU_LEN by packet
      plateau_of.push_back(plateau_min + i % (plateau_max - plateau_min + 1));
      weak_of.push_back(weak_x100);
      taps_of.push_back(taps);
    end
  endfunction

  // write each packet's PLATEAU_LEN in the gap before it
  task set_plateaus(oui_env env);
    int idle;
    idle = env.cfg.arg_int("plateau_idle", 32);
    foreach (env.pkts[i]) begin
      longint stf;
      stf = env.pkts[i].p0 - 3 * LTF_LEN;
      if (i > 0) env.wait_set(int'(stf) - 200);
      env.write_field(oui_regs::F_PLATEAU_LEN, plateau_of[i]);
      if (env.drv.next >= stf)
        oui_log::error($sformatf("PLATEAU_LEN of packet %0d written after its STF", i));
      oui_log::info($sformatf(
                    "packet %0d: PLATEAU_LEN %0d, tx0 %0d.%02d dB weak, %0d taps",
                    i,
                    plateau_of[i],
                    weak_of[i] / 100,
                    weak_of[i] % 100,
                    taps_of[i]
                    ));

      // Restore the idle value after the last data sample. A short plateau lets the detector
      // fire on the packet's trailing edge and take the next STF as its long training.
      env.wait_set(int'(stf) + env.pkts[i].field_start(oui_pkt_item::FIELD_LAST) - 1);
      env.write_field(oui_regs::F_PLATEAU_LEN, idle);
    end
  endtask

  // note the planned packet of each header symbol 0 on the port
  task watch_port_packets(oui_env env);
    forever begin
      env.wait_cycles(1);
      while (port_pkt.size() < pkt_tag.size())
        port_pkt.push_back(env.hdr.packet_of_tag(pkt_tag[port_pkt.size()]));
    end
  endtask

  virtual task body(oui_env env);
    super.body(env);
    fork
      watch_port_packets(env);
    join_none
    set_plateaus(env);
  endtask

  virtual task check(oui_env env);
    int n_whole;
    int n_missed;
    bit seen[int];

    // no packet may pre-empt itself
    if (env.model.n_pkt_end[2] != 0)
      oui_log::error($sformatf(
                     "seed %0d: %0d packets pre-empted in the model", env.cfg.seed, env.model.n_pkt_end[2]));
    foreach (restart_set[r]) begin
      int owner;
      owner = -1;
      foreach (env.pkts[i])
      if (restart_set[r] >= env.pkts[i].p0 - 3 * LTF_LEN) owner = i;
      if (owner < 0) oui_log::error($sformatf("restart at set %0d before the first packet", restart_set[r]));
      else
        oui_log::error($sformatf(
                       "seed %0d: restart at set %0d, packet sample %0d of packet %0d (PLATEAU_LEN %0d, tx0 %0d.%02d dB weak, %0d taps)",
                       env.cfg.seed,
                       restart_set[r],
                       restart_set[r] - env.pkts[owner].p0,
                       owner,
                       plateau_of[owner],
                       weak_of[owner] / 100,
                       weak_of[owner] % 100,
                       taps_of[owner]
                       ));
    end

    // deliver every acquired packet whole
    n_whole = 0;
    foreach (port_pkt[k]) begin
      int i;
      i = port_pkt[k];
      if (i < 0) begin
        oui_log::error($sformatf("seed %0d: port packet %0d belongs to no planned packet", env.cfg.seed, k));
        continue;
      end
      seen[i] = 1;
      if (pkt_data_blocks[k] != env.pkts[i].len || pkt_nss[k] != env.pkts[i].nss)
        oui_log::error($sformatf(
                       "seed %0d: packet %0d (PLATEAU_LEN %0d) gave %0d data blocks of %0d streams, sent %0d of %0d",
                       env.cfg.seed,
                       i,
                       plateau_of[i],
                       pkt_data_blocks[k],
                       pkt_nss[k],
                       env.pkts[i].len,
                       env.pkts[i].nss
                       ));
      else n_whole++;
    end
    if (env.model.n_pkt_end[0] != n_whole)
      oui_log::error($sformatf(
                     "seed %0d: %0d packets completed in the model, %0d whole on the port",
                     env.cfg.seed,
                     env.model.n_pkt_end[0],
                     n_whole
                     ));

    // A packet whose STF fades out with its weak column is never timed. Allow one in ten.
    n_missed = 0;
    foreach (env.pkts[i])
    if (!seen.exists(i)) begin
      n_missed++;
      oui_log::info($sformatf(
                    "packet %0d (PLATEAU_LEN %0d, tx0 %0d.%02d dB weak) never reached the port",
                    i,
                    plateau_of[i],
                    weak_of[i] / 100,
                    weak_of[i] % 100
                    ));
    end
    if (n_missed * 10 > env.pkts.size())
      oui_log::error($sformatf(
                     "seed %0d: %0d of %0d packets never reached the port", env.cfg.seed, n_missed, env.pkts.size()));
    oui_log::info($sformatf(
                  "%0d packets, %0d whole on the port, %0d never timed, %0d restarts, %0d false alarms",
                  env.pkts.size(),
                  n_whole,
                  n_missed,
                  restart_set.size(),
                  env.model.n_pkt_end[1]
                  ));
    check_release(env);
  endtask
endclass
