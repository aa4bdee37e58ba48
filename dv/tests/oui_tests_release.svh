// Release fault hunt

// check port layout and end causes
class oui_release_test extends oui_hunt_test;
  // data tones in ascending order
  int tones_40[$];
  int tones_20[$];

  // block being received
  bit open = 0;
  int blk_key;
  int blk_tone[$];
  int blk_stream[$];

  // blocks per packet
  int pkt_tag[$];
  int pkt_data_blocks[$];
  int pkt_nss[$];
  int last_data[int];
  int n_port_beats = 0;
  int n_port_blocks = 0;
  int n_layout_errors = 0;

  // undecided interrupt bits
  bit irq_unsure[3];
  int irq_base[3];
  int n_irq_checked = 0;

  function new(string name);
    super.new(name);
    for (int k = -58; k <= 58; k++)
      if (!(k inside {-1, 0, 1, -53, -25, -11, 11, 25, 53}) && (k <= -2 || k >= 2))
        tones_40.push_back(k);
    for (int k = -28; k <= 28; k++) if (!(k inside {0, -21, -7, 7, 21})) tones_20.push_back(k);
  endfunction

  function void layout_error(oui_env env, string what);
    n_layout_errors++;
    if (n_layout_errors <= 5) oui_log::error($sformatf("seed %0d: %0s", env.cfg.seed, what));
  endfunction

  // check a block layout
  function void close_block(oui_env env);
    int nss;
    int n;
    int tag;
    int hdr;
    int sym;
    int want[$];
    string name;
    n = blk_tone.size();
    tag = key_tag(blk_key);
    hdr = key_hdr(blk_key);
    sym = key_sym(blk_key);
    name = key_name(blk_key);
    n_port_blocks++;

    // count streams per tone
    nss = 0;
    while (nss < n && blk_tone[nss] == blk_tone[0]) nss++;
    if (nss < 1 || nss > MAX_STREAMS || (hdr && nss != 1))
      layout_error(env, $sformatf("%0s: %0d beats on the first tone", name, nss));
    else begin
      int max_abs;
      max_abs = 0;
      foreach (blk_tone[i])
      if (blk_tone[i] > max_abs || -blk_tone[i] > max_abs)
        max_abs = (blk_tone[i] < 0) ? -blk_tone[i] : blk_tone[i];
      if (max_abs > 28) want = tones_40;
      else want = tones_20;
      if (n != want.size() * nss)
        layout_error(
            env, $sformatf(
            "%0s: TLAST on beat %0d, expected %0d tones of %0d streams", name, n, want.size(), nss
            ));
      else
        foreach (blk_tone[i])
        if (blk_tone[i] != want[i/nss] || blk_stream[i] != i % nss) begin
          layout_error(env, $sformatf(
                       "%0s beat %0d: tone %0d stream %0d, expected tone %0d stream %0d",
                       name,
                       i,
                       blk_tone[i],
                       blk_stream[i],
                       want[i/nss],
                       i % nss
                       ));
          break;
        end
    end

    // check the block order
    if (hdr && sym == 0) begin
      pkt_tag.push_back(tag);
      pkt_data_blocks.push_back(0);
      pkt_nss.push_back(0);
      last_data[tag] = -1;
    end else if (!last_data.exists(tag) || pkt_tag.size() == 0 || pkt_tag[$] != tag) begin
      if (!(env.cfg.allow_drop && hdr && sym == 1))
        layout_error(env, $sformatf("%0s: no header symbol 0 of this tag before it", name));
    end else if (!hdr) begin
      if (sym <= last_data[tag])
        layout_error(env, $sformatf(
                     "%0s after data symbol %0d: repeated or out of order", name, last_data[tag]));
      else if (sym != last_data[tag] + 1 && !env.cfg.allow_drop)
        layout_error(env, $sformatf(
                     "%0s after data symbol %0d: a block is missing", name, last_data[tag]));
      if (pkt_nss[$] != 0 && pkt_nss[$] != nss)
        layout_error(env, $sformatf(
                     "%0s: %0d streams, the packet's blocks had %0d", name, nss, pkt_nss[$]));
      last_data[tag] = sym;
      pkt_nss[$] = nss;
      pkt_data_blocks[$]++;
    end
    open = 0;
  endfunction

  // watch every port transfer
  task watch_port(oui_env env);
    forever begin
      @(posedge env.sys.clk);
      if (!env.sys.rst_n) begin
        open = 0;
        last_data.delete();
        continue;
      end
      if (!(env.llr_vif.tvalid && env.llr_vif.tready)) continue;
      n_port_beats++;
      if (!open) begin
        open = 1;
        blk_key = beat_key(env.llr_vif.tuser);
        blk_tone.delete();
        blk_stream.delete();
      end
      if (beat_key(env.llr_vif.tuser) != blk_key)
        layout_error(env, $sformatf(
                     "%0s became %0s within a block",
                     key_name(
                         blk_key
                     ),
                     key_name(
                         beat_key(env.llr_vif.tuser)
                     )
                     ));
      blk_tone.push_back(user_tone(env.llr_vif.tuser));
      blk_stream.push_back(user_stream(env.llr_vif.tuser));
      if (env.llr_vif.tlast) close_block(env);
      else if (blk_tone.size() > 108 * MAX_STREAMS) begin
        layout_error(env, $sformatf(
                     "%0s: no TLAST after %0d beats", key_name(blk_key), blk_tone.size()));
        open = 0;
      end
    end
  endtask

  function int class_of(int cause);
    if (cause == PKT_OK) return 0;
    if (cause == PKT_FALSE_ALARM) return 2;
    return 1;
  endfunction

  function int ends_of_class(oui_env env, int bit_index);
    int n;
    n = 0;
    for (int c = 0; c < 6; c++) if (class_of(c) == bit_index) n += env.model.n_pkt_end[c];
    return n;
  endfunction

  // check the end interrupts
  task watch_irq(oui_env env);
    int seen[6];
    longint reset_mark;
    reset_mark = env.reset_end_cycle;
    void'(env.apb.write(oui_regs::IRQ_ENABLE, 32'h7f));
    seen = env.model.n_pkt_end;
    forever begin
      int cause;
      int b;
      int prior;
      oui_apb_op op;
      env.wait_cycles(1);

      // re-enable after a reset
      if (reset_mark != env.reset_end_cycle && env.sys.rst_n) begin
        reset_mark = env.reset_end_cycle;
        void'(env.apb.write(oui_regs::IRQ_ENABLE, 32'h7f));
        irq_base = '{0, 0, 0};
        foreach (irq_base[i]) irq_base[i] = ends_of_class(env, i);
        irq_unsure = '{0, 0, 0};
      end
      cause = -1;
      foreach (seen[c]) if (env.model.n_pkt_end[c] != seen[c]) cause = c;
      if (cause < 0) continue;
      seen = env.model.n_pkt_end;
      b = class_of(cause);
      env.wait_cycles(60);
      if (reset_mark != env.reset_end_cycle || !env.sys.rst_n) continue;
      op = env.apb.read(oui_regs::IRQ_STATUS);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      if (op.aborted || reset_mark != env.reset_end_cycle) continue;
      n_irq_checked++;
      if (!op.rdata[b])
        oui_log::error($sformatf(
                       "seed %0d: IRQ_STATUS %02h after an end of cause %0d, bit %0d clear",
                       env.cfg.seed,
                       op.rdata[6:0],
                       cause,
                       b
                       ));
      if (env.sys.irq !== 1'b1)
        oui_log::error($sformatf(
                       "seed %0d: o_irq %0b with IRQ_STATUS %02h and every bit enabled",
                       env.cfg.seed,
                       env.sys.irq,
                       op.rdata[6:0]
                       ));

      // Clear the bit. It must read clear unless another end of its class came.
      prior = ends_of_class(env, b);
      op = env.apb.write(oui_regs::IRQ_STATUS, 32'(1) << b);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      if (op.aborted) continue;
      irq_base[b] = ends_of_class(env, b);
      irq_unsure[b] = 0;
      op = env.apb.read(oui_regs::IRQ_STATUS);
      while (!op.done && !env.wd.fired) env.wait_cycles(1);
      if (op.aborted || reset_mark != env.reset_end_cycle) continue;
      if (ends_of_class(env, b) != prior) irq_unsure[b] = 1;
      else if (op.rdata[b])
        oui_log::error(
            $sformatf(
            "seed %0d: IRQ_STATUS %02h after a W1C of bit %0d", env.cfg.seed, op.rdata[6:0], b));
      // Wait 40 cycles, because an end seen by the model and not yet by the DUT can still set
      // the bit.
      env.wait_cycles(40);
      if (ends_of_class(env, b) != irq_base[b]) irq_unsure[b] = 1;
    end
  endtask

  task start_release(oui_env env);
    start_watch(env);
    fork
      watch_port(env);
      watch_irq(env);
    join_none
  endtask

  virtual task body(oui_env env);
    start_release(env);
  endtask

  // check the release totals
  task check_release(oui_env env);
    bit [31:0] irq;
    bit [31:0] status;
    oui_apb_op op;
    if (open)
      layout_error(env, $sformatf("%0s has no TLAST at the end of the run", key_name(blk_key)));
    if (n_port_beats != env.mon.n_beats)
      oui_log::error($sformatf(
                     "port watch took %0d beats, the monitor %0d", n_port_beats, env.mon.n_beats));
    env.read_reg(oui_regs::IRQ_STATUS, irq);
    env.read_reg(oui_regs::STATUS, status);
    for (int b = 0; b < 3; b++) begin
      bit want;
      want = ends_of_class(env, b) > irq_base[b];
      if (irq_unsure[b]) continue;
      if (irq[b] != want)
        oui_log::error($sformatf(
                       "IRQ_STATUS %02h at the end: bit %0d, %0d ends since its last clear",
                       irq[6:0],
                       b,
                       ends_of_class(
                           env, b
                       ) - irq_base[b]
                       ));
    end
    if (status[3:0] != 4'b0000)
      oui_log::error($sformatf("STATUS %01h after the drain, expected idle", status[3:0]));
    op = env.apb.write(oui_regs::IRQ_ENABLE, 32'h0);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    env.wait_cycles(3);
    if (env.sys.irq !== 1'b0) oui_log::error("o_irq high with IRQ_ENABLE cleared");
    op = env.apb.write(oui_regs::IRQ_ENABLE, 32'h7f);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    env.wait_cycles(3);
    if (env.sys.irq !== (irq[6:0] != 0))
      oui_log::error($sformatf("o_irq %0b with IRQ_STATUS %02h fully enabled", env.sys.irq, irq[6:0]
                     ));
    oui_log::info($sformatf(
                  "port: %0d beats in %0d blocks, %0d packets with header symbol 0, %0d IRQ checks, %0d ends in LAST_PKT",
                  n_port_beats,
                  n_port_blocks,
                  pkt_tag.size(),
                  n_irq_checked,
                  ends_checked
                  ));
  endtask

  virtual task check(oui_env env);
    check_release(env);
  endtask
endclass

// write a copied field near detection
// The packet takes the new value when the access cycle is before o_det_valid.
class oui_test_release_cfg_det extends oui_release_test;
  int lag = -1;
  oui_regs::field_e field;
  int new_value;
  int old_value;
  longint det_cycle = -1;
  longint access_cycle = -1;
  int desc_value = -1;

  function new();
    super.new("release_cfg_det");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    // Use a low SNR to keep the LLRs of a small scale inside the six-bit range.
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 2);
    pkt.snr_x100 = 1500;
    pkt.gap = 1500;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM64, 2);
    pkt.snr_x100 = 1500;
    pkt.gap = 800;
    env.add_packet(pkt);
  endfunction

  // measure the pickup lag
  task calibrate(oui_env env);
    oui_apb_op op;
    longint queued;
    env.wait_cycles(4);
    queued = env.sys.cycle;
    op = env.apb.read(oui_regs::ID);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    lag = int'(op.done_cycle - 1 - queued);
    if (lag < 1 || lag > 2) oui_log::error($sformatf("APB pickup lag %0d outside 1 to 2", lag));
  endtask

  // take the context of LTF 0
  task watch_desc(oui_env env);
    while (desc_value < 0 && !env.wd.fired) begin
      env.wait_cycles(1);
      if (env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_LTF &&
          env.probe.desc.ctx.tag == 0)
        desc_value = (field == oui_regs::F_BW40) ? int'(env.probe.desc.ctx.bw40) :
            int'(env.probe.desc.ctx.llr_scale);
    end
  endtask

  virtual task body(oui_env env);
    int at;
    oui_apb_op op;
    start_release(env);
    at = env.cfg.arg_int("at", -1);
    field = (env.cfg.arg_int("field", 0) == 1) ? oui_regs::F_BW40 : oui_regs::F_LLR_SCALE;
    old_value = env.regs.value[field];
    new_value = (field == oui_regs::F_BW40) ? 1 - old_value : env.cfg.arg_int("scale", 1);
    fork
      watch_desc(env);
    join_none
    calibrate(env);

    // wait for the model detection
    while (env.chk[REC_DET].ref_q.size() == 0 && !env.wd.fired) env.wait_cycles(1);
    det_cycle = env.chk[REC_DET].expected_cycle(env.chk[REC_DET].ref_q[0]);
    access_cycle = det_cycle + at;
    oui_log::info($sformatf(
                  "detection due at cycle %0d, write of %0d with access cycle %0d",
                  det_cycle,
                  new_value,
                  access_cycle
                  ));
    if (env.sys.cycle > access_cycle - 1 - lag) begin
      oui_log::error($sformatf(
                     "access cycle %0d cannot be placed from cycle %0d", access_cycle, env.sys.cycle
                     ));
      return;
    end
    while (env.sys.cycle < access_cycle - 1 - lag && !env.wd.fired) env.wait_cycles(1);
    op = new;
    op.write = 1;
    op.addr = env.regs.addr[field];
    op.data = env.regs.word_with(field, new_value);
    env.apb.op_q.push_back(op);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    if (op.done_cycle != access_cycle)
      oui_log::error(
          $sformatf("write had its access cycle in %0d, planned %0d", op.done_cycle, access_cycle));
  endtask

  // check the copied context
  virtual task check(oui_env env);
    int want;
    want = (access_cycle < det_cycle) ? new_value : old_value;
    if (desc_value != want)
      oui_log::error($sformatf(
                     "seed %0d: packet 0 carries %0d, the write's access cycle is %0d from o_det_valid, so expected %0d",
                     env.cfg.seed,
                     desc_value,
                     access_cycle - det_cycle,
                     want
                     ));
    else
      oui_log::info($sformatf(
                    "packet 0 carries %0d with the write at %0d from o_det_valid",
                    desc_value,
                    access_cycle - det_cycle
                    ));
    if (field == oui_regs::F_LLR_SCALE && env.sb.n_llr_mid == 0)
      oui_log::error("no LLR inside the six-bit range was compared");

    // A context bandwidth other than the packet's loses the header, so only packet 1 completes.
    if (field == oui_regs::F_BW40 && want != int'(env.pkts[0].bw40)) env.cfg.expect_complete = 1;
    if (env.model.n_pkt_end[PKT_OK] < 1) oui_log::error("no packet completed");
    check_release(env);
  endtask
endclass

// chain the packet end causes
// Letters of +chain: A accepted, I header invalid, U unsupported, Z length zero, T header
// timeout.
class oui_test_release_aborts extends oui_release_test;
  string chain;

  function new();
    super.new("release_aborts");
  endfunction

  virtual function void configure(oui_env env);
    int over;
    if (!$value$plusargs("chain=%s", chain)) chain = "IUZTA";
    over = env.cfg.arg_int("over", 0);
    env.cfg.check_latency = 0;
    env.cfg.expect_complete = -2;
    env.cfg.drain_cycles = 20000;
    for (int i = 0; i < chain.len(); i++) begin
      oui_pkt_item pkt;
      int nss;
      nss = env.cfg.arg_int("nss", 0);
      if (nss == 0) nss = 1 + i % MAX_STREAMS;
      pkt = make_pkt(BW_MAX, i % 2 == 0, nss, i % 4, env.cfg.arg_int("len", 1));
      pkt.gap = (i == 0) ? 600 : env.cfg.arg_int("gap", 16);
      if (i > 0 && over > 0) pkt.overlap = over;
      pkt.hdr_delay = (chain[i] == "I") ? 1 : 8;
      pkt.hdr_bad   = chain[i] == "I";
      if (chain[i] == "T") pkt.hdr_timing = HDR_NEVER;
      env.add_packet(pkt);
      if (chain[i] == "U") oui_dpi_scn_hdr_plan(i, HDR_PLAN_UNSUPPORTED);
      if (chain[i] == "Z") oui_dpi_scn_hdr_plan(i, HDR_PLAN_ZERO_LEN);
    end
  endfunction

  // patch U and Z returns
  task patch_returns(oui_env env);
    int done;
    done = 0;
    forever begin
      env.wait_cycles(1);
      if (env.hdr.n_decoded == done) continue;
      done = env.hdr.n_decoded;
      foreach (env.hdr.ret_q[r]) begin
        int pkt;
        if (env.hdr.ret_q[r].stray || !env.hdr.tag_pkt.exists(env.hdr.ret_q[r].tag)) continue;
        pkt = env.hdr.tag_pkt[env.hdr.ret_q[r].tag];
        if (pkt < 0 || pkt >= chain.len()) continue;
        if (chain[pkt] == "U") env.hdr.ret_q[r].nss = MAX_STREAMS + 1;
        if (chain[pkt] == "Z") env.hdr.ret_q[r].len = 0;
      end
    end
  endtask

  virtual task body(oui_env env);
    start_release(env);
    fork
      patch_returns(env);
    join_none
  endtask

  virtual task check(oui_env env);
    int want[6];
    int got [6];
    want = '{0, 0, 0, 0, 0, 0};
    for (int i = 0; i < chain.len(); i++)
      case (chain[i])
        "A": want[PKT_OK]++;
        "I", "Z": want[PKT_HDR_INVALID]++;
        "U": want[PKT_UNSUPPORTED]++;
        default: want[PKT_HDR_TIMEOUT]++;
      endcase
    got = env.model.n_pkt_end;
    if (env.cfg.arg_int("over", 0) == 0 && got != want)
      oui_log::error($sformatf(
                     "model ends %0d completed, %0d invalid, %0d unsupported, %0d timeouts, %0d pre-empted, %0d false alarms; chain %0s",
                     got[PKT_OK],
                     got[PKT_HDR_INVALID],
                     got[PKT_UNSUPPORTED],
                     got[PKT_HDR_TIMEOUT],
                     got[PKT_PREEMPTED],
                     got[PKT_FALSE_ALARM],
                     chain
                     ));
    else
      oui_log::info($sformatf(
                    "model ends %0d completed, %0d invalid, %0d unsupported, %0d timeouts, %0d pre-empted, %0d false alarms; chain %0s",
                    got[PKT_OK],
                    got[PKT_HDR_INVALID],
                    got[PKT_UNSUPPORTED],
                    got[PKT_HDR_TIMEOUT],
                    got[PKT_PREEMPTED],
                    got[PKT_FALSE_ALARM],
                    chain
                    ));
    if (chain[chain.len()-1] == "A" && got[PKT_OK] == 0)
      oui_log::error("the last packet of the chain did not complete");
    if (env.chk[REC_DESC].n_match == 0) oui_log::error("no descriptor was compared");
    check_release(env);
  endtask
endclass

// return a header on pre-emption
// The overlap and seed are those of hunt_restart_hdr_*.
class oui_test_release_restart_abort extends oui_test_hunt_restart;
  oui_release_test layout;
  longint planned = -1;
  longint restart_cycle = -1;

  function new();
    super.new();
    name   = "release_restart_abort";
    layout = new("release_restart_abort");
  endfunction

  task place_abort(oui_env env, int ret_set);
    oui_hdr_agent::ret_s ret;
    int off;
    off = env.cfg.arg_int("ret_off", 0);
    while (env.timeline.count() < ret_set && !env.wd.fired) env.wait_cycles(1);
    ret.tag = 0;
    ret.ok = env.cfg.arg_int("ret_ok", 0);
    ret.nss = env.cfg.arg_int("ret_nss", env.pkts[0].nss);
    ret.modu = env.pkts[0].modu;
    ret.len = env.pkts[0].len;
    ret.stray = off >= 1;
    ret.at_deadline = 0;
    ret.on_strobe = 0;
    ret.offset = 0;
    planned = env.timeline.cycle_of(ret_set - 1) + SMP_PERIOD;
    ret.at = planned + off;
    env.hdr.ret_q.push_back(ret);
    oui_log::info($sformatf(
                  "header of tag 0 (ok %0d nss %0d) returned at cycle %0d, %0d after the strobe of set %0d",
                  ret.ok,
                  ret.nss,
                  ret.at,
                  off,
                  ret_set
                  ));
  endtask

  task watch_restart(oui_env env);
    while (restart_cycle < 0 && !env.wd.fired) begin
      env.wait_cycles(1);
      // Count a net read at the negedge in the cycle that the next edge ends.
      if (env.probe.restart_valid) restart_cycle = env.sys.cycle + 1;
    end
  endtask

  virtual task body(oui_env env);
    layout.start_release(env);
    fork
      place_abort(env, env.cfg.arg_int("ret_set", 1324));
      watch_restart(env);
    join_none
  endtask

  virtual task check(oui_env env);
    int ends;
    ends = 0;
    foreach (env.model.n_pkt_end[c]) ends += env.model.n_pkt_end[c];
    oui_log::info($sformatf(
                  "model ends: %0d completed, %0d pre-empted, %0d invalid, %0d unsupported; restart seen at cycle %0d, strobe of the set at %0d",
                  env.model.n_pkt_end[PKT_OK],
                  env.model.n_pkt_end[PKT_PREEMPTED],
                  env.model.n_pkt_end[PKT_HDR_INVALID],
                  env.model.n_pkt_end[PKT_UNSUPPORTED],
                  restart_cycle,
                  planned
                  ));
    // Expect the restart with o_in_valid of its set, one cycle (IN_LAT) after the strobe.
    if (env.cfg.arg_int("ret_off", 0) >= 1 && restart_cycle != planned + 1)
      oui_log::error(
          $sformatf("restart at cycle %0d, the test places it at %0d", restart_cycle, planned + 1));
    if (ends != env.pkts.size() || env.model.n_pkt_end[PKT_OK] != 1)
      oui_log::error($sformatf(
                     "%0d packet ends for %0d packets, %0d completed, expected one",
                     ends,
                     env.pkts.size(),
                     env.model.n_pkt_end[PKT_OK]
                     ));
    // Allow one extra restart, because a header outcome on the restart set ends the packet first
    // and the restart still runs.
    if (env.chk[REC_RESTART].n_match < env.model.n_pkt_end[PKT_PREEMPTED] ||
        env.chk[REC_RESTART].n_match > env.model.n_pkt_end[PKT_PREEMPTED] + 1)
      oui_log::error($sformatf(
                     "%0d restart events matched, %0d packets pre-empted",
                     env.chk[REC_RESTART].n_match,
                     env.model.n_pkt_end[PKT_PREEMPTED]
                     ));
    layout.check_release(env);
  endtask
endclass

// overflow, then restart
// TREADY is held low from the first data descriptor of packet 0 until after a stronger
// packet pre-empts it, and a third packet must complete.
class oui_test_release_ovf_restart extends oui_release_test;
  longint first_drop_set = -1;
  longint restart_set = -1;
  int n_drops_before = 0;

  function new();
    super.new("release_ovf_restart");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 30000;
    oui_dpi_scn_agc(1, -1500);
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, env.cfg.arg_int("len", 14));
    pkt.level_x100 = -3000;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 3);
    pkt.level_x100 = -1000;
    pkt.overlap = env.cfg.arg_int("overlap", 6000);
    pkt.hdr_may_fail = 1;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QPSK, 2);
    pkt.level_x100 = -1000;
    pkt.gap = 1500;
    env.add_packet(pkt);
  endfunction

  virtual task body(oui_env env);
    start_release(env);
    while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA) &&
           !env.wd.fired)
      env.wait_cycles(1);
    env.mon.hold = 1;
    oui_log::info("TREADY held low from packet 0's first data descriptor");
    while (!env.probe.restart_valid && env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired) begin
      env.wait_cycles(1);
      if (env.probe.tb_drop) begin
        n_drops_before++;
        if (first_drop_set < 0) first_drop_set = env.timeline.count() - 1;
        oui_log::info(
            $sformatf(
            "tone buffer drop at cycle %0d, newest set %0d", env.sys.cycle, env.timeline.count() - 1
            ));
      end
    end
    restart_set = env.timeline.count() - 1;
    oui_log::info($sformatf(
                  "restart at cycle %0d, newest set %0d, %0d drops before it",
                  env.sys.cycle,
                  restart_set,
                  n_drops_before
                  ));
    env.wait_cycles(env.cfg.arg_int("release", 1));
    env.mon.hold = 0;
    oui_log::info("TREADY released");
  endtask

  virtual task check(oui_env env);
    int window;
    window = env.cfg.arg_int("window", -1);
    if (window >= 0 && (first_drop_set < 0 || restart_set - first_drop_set > window))
      oui_log::error($sformatf(
                     "first drop at set %0d, restart at set %0d: not within %0d sets",
                     first_drop_set,
                     restart_set,
                     window
                     ));
    if (env.model.n_pkt_end[PKT_PREEMPTED] < 1 && window >= 0)
      oui_log::error("packet 0 was not pre-empted");
    if (env.model.n_pkt_end[PKT_OK] < 1) oui_log::error("no packet completed after the restart");
    if (env.chk[REC_RESTART].n_match != env.model.n_pkt_end[PKT_PREEMPTED])
      oui_log::error($sformatf(
                     "%0d restart events matched, %0d packets pre-empted",
                     env.chk[REC_RESTART].n_match,
                     env.model.n_pkt_end[PKT_PREEMPTED]
                     ));
    check_release(env);
  endtask
endclass

// stall at a packet boundary
// With +at 0 the stall starts at the last TLAST of packet 0, with 1 at the first header
// beat of packet 1.
class oui_test_release_stall_edge extends oui_release_test;
  function new();
    super.new("release_stall_edge");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 30000;
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, env.cfg.arg_int("len", 4));
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QPSK, 2);
    pkt.gap = env.cfg.arg_int("gap", 16);
    pkt.hdr_may_fail = 1;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 1, 2, MOD_QAM16, 2);
    pkt.gap = 1500;
    env.add_packet(pkt);
  endfunction

  function bit at_beat(oui_env env, int at);
    int key;
    if (!env.llr_vif.tvalid) return 0;
    key = beat_key(env.llr_vif.tuser);
    if (at == 0)
      return env.llr_vif.tlast && !key_hdr(
          key
      ) && key_tag(
          key
      ) == 0 && key_sym(
          key
      ) == env.pkts[0].len - 1;
    return key_hdr(key) && key_tag(key) == 1 && key_sym(key) == 0;
  endfunction

  virtual task body(oui_env env);
    int at;
    at = env.cfg.arg_int("at", 0);
    start_release(env);
    while (!at_beat(env, at) && !env.wd.fired) env.wait_cycles(1);
    env.mon.hold = 1;
    oui_log::info($sformatf(
                  "TREADY held low at cycle %0d with %0s presented",
                  env.sys.cycle,
                  key_name(
                      beat_key(env.llr_vif.tuser)
                  )
                  ));
    env.wait_cycles(env.cfg.arg_int("hold", 20000));
    env.mon.hold = 0;
    oui_log::info($sformatf("TREADY released at cycle %0d", env.sys.cycle));
  endtask

  virtual task check(oui_env env);
    if (env.model.n_pkt_end[PKT_OK] < 2)
      oui_log::error($sformatf(
                     "%0d packets completed, packets 0 and 2 must", env.model.n_pkt_end[PKT_OK]));
    if (pkt_data_blocks.size() == 0 || pkt_data_blocks[0] != env.pkts[0].len)
      oui_log::error($sformatf(
                     "packet 0 gave %0d data blocks, its length is %0d",
                     (pkt_data_blocks.size() > 0) ? pkt_data_blocks[0] : 0,
                     env.pkts[0].len
                     ));
    check_release(env);
  endtask
endclass

// reset for one cycle after an event
// Points of +point: 0 a header transfer, 1 a restart, 2 a tone buffer drop, 3 the access
// cycle of an APB write, 4 a passed header deadline.
class oui_test_release_reset1 extends oui_release_test;
  function new();
    super.new("release_reset1");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    int point;
    point = env.cfg.arg_int("point", 0);
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 20000;
    if (point == 1) oui_dpi_scn_agc(1, -1500);
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, (point == 2) ? MOD_QAM64 : MOD_QAM16,
                   (point == 2) ? 12 : 3);
    if (point == 1) pkt.level_x100 = -3000;
    if (point == 4) pkt.hdr_timing = HDR_NEVER;
    env.add_packet(pkt);
    if (point == 1) begin
      pkt = make_pkt(BW_MAX, 1, 1, MOD_QAM16, 3);
      pkt.level_x100 = -1000;
      pkt.overlap = 1600;
      pkt.hdr_may_fail = 1;
      env.add_packet(pkt);
    end
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QAM64, 2);
    pkt.gap = 1500;
    if (point == 1) pkt.level_x100 = -1000;
    env.add_packet(pkt);
  endfunction

  virtual task body(oui_env env);
    int point;
    int completed;
    bit [31:0] ctrl_reset;
    start_release(env);
    point = env.cfg.arg_int("point", 0);
    ctrl_reset = BW40_EN ? 32'h7 : 32'h5;
    case (point)
      0: while (!(env.hdr_vif.valid && env.hdr_vif.ready) && !env.wd.fired) env.wait_cycles(1);
      1: while (!env.probe.restart_valid && !env.wd.fired) env.wait_cycles(1);
      2: begin
        while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA) &&
               !env.wd.fired)
        env.wait_cycles(1);
        env.mon.hold = 1;
        while (!env.probe.tb_drop && !env.wd.fired) env.wait_cycles(1);
      end
      3: begin
        oui_apb_op op;
        wait_headers(env, 1);
        op = env.apb.write(oui_regs::CTRL, ctrl_reset ^ 32'h4);
        while (!(env.apb_vif.psel && env.apb_vif.penable) && !env.wd.fired) env.wait_cycles(1);
      end
      default: begin
        while (!env.hdr.deadline.exists(0) && !env.wd.fired) env.wait_cycles(1);
        while (env.sys.cycle < env.hdr.deadline[0] - 1 && !env.wd.fired) env.wait_cycles(1);
      end
    endcase
    env.wait_cycles(env.cfg.arg_int("offset", 0));
    oui_log::info($sformatf(
                  "reset of one cycle at cycle %0d, point %0d offset %0d",
                  env.sys.cycle,
                  point,
                  env.cfg.arg_int(
                      "offset", 0
                  )
                  ));
    env.mon.hold = 0;
    completed = env.model.n_pkt_end[PKT_OK];
    env.reset_pulse(1, 1);
    mark_reset(env);

    // count drops as DROP_CNT does
    env.n_tb_drop = 0;
    env.sb.n_dropped = 0;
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
    while (env.model.n_pkt_end[PKT_OK] == completed && !env.wd.fired) env.wait_cycles(100);
    oui_log::info("a packet completed after the reset");
  endtask
endclass

// clear ENABLE during traffic
// With +mode 0 it is low in the data of packet 0 until the end, 1 in the STF of packet 1
// for +off_for cycles, and 2 from the data of packet 0 past the STF of packet 1. Mode 3
// sets RESTART_RATIO to 15 before a stronger packet instead.
class oui_test_release_enable extends oui_release_test;
  longint off_from = -1;
  longint off_to = -1;
  int n_det_off = 0;

  function new();
    super.new("release_enable");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    int mode;
    mode = env.cfg.arg_int("mode", 0);
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.drain_cycles = 20000;
    if (mode == 3) oui_dpi_scn_agc(1, -1500);
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM16, 6);
    if (mode == 3) pkt.level_x100 = -3000;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
    pkt.hdr_may_fail = 1;
    if (mode == 3) begin
      pkt.level_x100 = -1000;
      pkt.overlap = 1700;
    end else pkt.gap = 200;
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QAM16, 2);
    pkt.gap = 1500;
    if (mode == 3) pkt.level_x100 = -1000;
    env.add_packet(pkt);
  endfunction

  task write_now(oui_env env, oui_regs::field_e f, int value);
    oui_apb_op op;
    op = env.apb.write(env.regs.addr[f], env.regs.word_with(f, value));
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    oui_log::info($sformatf(
                  "register %03h written with %08h at cycle %0d", op.addr, op.data, op.done_cycle));
  endtask

  // Check no sample searched with ENABLE low is detected. A detection shows on o_det_valid
  // 21 cycles after its strobe.
  task watch_det(oui_env env);
    forever begin
      env.wait_cycles(1);
      if (env.probe.det_valid && off_from >= 0 && env.sys.cycle > off_from + 23 &&
          (off_to < 0 || env.sys.cycle <= off_to + 21)) begin
        n_det_off++;
        oui_log::error($sformatf(
                       "seed %0d: detection at cycle %0d with ENABLE low from cycle %0d",
                       env.cfg.seed,
                       env.sys.cycle,
                       off_from
                       ));
      end
    end
  endtask

  function bit data_desc(oui_env env, int tag);
    return env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA &&
        env.probe.desc.ctx.tag == tag;
  endfunction

  virtual task body(oui_env env);
    int mode;
    start_release(env);
    fork
      watch_det(env);
    join_none
    mode = env.cfg.arg_int("mode", 0);
    case (mode)
      0, 2: begin
        while (!data_desc(env, 0) && !env.wd.fired) env.wait_cycles(1);
        write_now(env, oui_regs::F_ENABLE, 0);
        off_from = env.sys.cycle;
        if (mode == 0) begin
          while (env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired) env.wait_cycles(1);
          env.wait_cycles(20);
        end else env.wait_set(env.pkts[1].p0 + 200);
        write_now(env, oui_regs::F_ENABLE, 1);
        off_to = env.sys.cycle;
      end
      1: begin
        env.wait_set(env.pkts[1].p0 - 384 + env.cfg.arg_int("off_at", 40));
        write_now(env, oui_regs::F_ENABLE, 0);
        off_from = env.sys.cycle;
        env.wait_cycles(env.cfg.arg_int("off_for", 400));
        write_now(env, oui_regs::F_ENABLE, 1);
        off_to = env.sys.cycle;
      end
      default: begin
        while (!data_desc(env, 0) && !env.wd.fired) env.wait_cycles(1);
        write_now(env, oui_regs::F_RESTART_RATIO, 15);
        while (env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired) env.wait_cycles(1);
        write_now(env, oui_regs::F_RESTART_RATIO, 3);
      end
    endcase
  endtask

  virtual task check(oui_env env);
    int mode;
    mode = env.cfg.arg_int("mode", 0);
    oui_log::info($sformatf(
                  "model ends: %0d completed, %0d pre-empted, %0d timeouts, %0d false alarms",
                  env.model.n_pkt_end[PKT_OK],
                  env.model.n_pkt_end[PKT_PREEMPTED],
                  env.model.n_pkt_end[PKT_HDR_TIMEOUT],
                  env.model.n_pkt_end[PKT_FALSE_ALARM]
                  ));
    // Expect packet 0 to complete in mode 0, because a running packet is not a search.
    if (mode == 0 && env.model.n_pkt_end[PKT_OK] != 3)
      oui_log::error($sformatf("%0d packets completed, expected 3", env.model.n_pkt_end[PKT_OK]));
    if (mode == 2 && env.model.n_pkt_end[PKT_OK] != 2)
      oui_log::error($sformatf(
                     "%0d packets completed, expected packets 0 and 2", env.model.n_pkt_end[PKT_OK]
                     ));
    if (mode == 3 && (env.model.n_pkt_end[PKT_PREEMPTED] != 0 || env.chk[REC_RESTART].n_match != 0))
      oui_log::error(
          $sformatf(
          "%0d packets pre-empted with the restart off", env.model.n_pkt_end[PKT_PREEMPTED]));
    if (env.model.n_pkt_end[PKT_OK] < 1 || n_det_off != 0)
      oui_log::error("the last packet must complete, and nothing may be detected with ENABLE low");
    check_release(env);
  endtask
endclass

// count blocks of long packets
class oui_test_release_len extends oui_release_test;
  function new();
    super.new("release_len");
  endfunction

  virtual function void configure(oui_env env);
    int nss;
    int lens[3];
    nss = env.cfg.arg_int("nss", 1);
    lens = '{1, env.cfg.arg_int("len", 4095), 1};
    env.cfg.check_latency = 0;
    env.cfg.expect_complete = (nss > MAX_STREAMS) ? 0 : 3;
    foreach (lens[i]) begin
      oui_pkt_item pkt;
      pkt = new;
      pkt.set(arg_bw40(env), arg_gi_short(env), nss, (i == 1) ? MOD_QAM64 : MOD_QAM16, lens[i]);
      pkt.gap = (i == 0) ? 600 : 300;
      pkt.hdr_bad = 0;
      env.add_packet(pkt);
      if (nss > MAX_STREAMS) oui_dpi_scn_hdr_plan(i, HDR_PLAN_UNSUPPORTED);
    end
  endfunction

  virtual task check(oui_env env);
    int nss;
    nss = env.cfg.arg_int("nss", 1);
    if (nss > MAX_STREAMS) begin
      if (env.model.n_pkt_end[PKT_UNSUPPORTED] != 3)
        oui_log::error($sformatf(
                       "%0d packets of %0d streams ended as unsupported, expected 3",
                       env.model.n_pkt_end[PKT_UNSUPPORTED],
                       nss
                       ));
      foreach (pkt_data_blocks[i])
      if (pkt_data_blocks[i] != 0)
        oui_log::error($sformatf(
                       "unsupported packet %0d gave %0d data blocks", i, pkt_data_blocks[i]));
    end else begin
      if (pkt_data_blocks.size() != 3)
        oui_log::error($sformatf("%0d packets on the port, expected 3", pkt_data_blocks.size()));
      foreach (pkt_data_blocks[i])
      if (i < 3 && (pkt_data_blocks[i] != env.pkts[i].len || pkt_nss[i] != nss))
        oui_log::error($sformatf(
                       "packet %0d gave %0d data blocks of %0d streams, sent %0d of %0d",
                       i,
                       pkt_data_blocks[i],
                       pkt_nss[i],
                       env.pkts[i].len,
                       nss
                       ));
    end
    check_release(env);
  endtask
endclass

// end the stream after a packet
// The last packet must deliver every block without a further strobe.
class oui_test_release_stream_end extends oui_release_test;
  longint last_smp = -1;

  function new();
    super.new("release_stream_end");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    env.cfg.check_latency = 0;
    pkt = make_pkt(BW_MAX, 1, 1, MOD_QPSK, 2);
    env.add_packet(pkt);
    pkt = make_pkt(
        BW_MAX,
        env.cfg.arg_int(
            "gi_short", 1
        ) != 0,
        MAX_STREAMS,
        MOD_QAM64,
        env.cfg.arg_int(
            "len", 2)
    );
    pkt.gap = 300;
    env.add_packet(pkt);
  endfunction

  virtual task body(oui_env env);
    int key;
    start_release(env);

    // find the last data sample
    while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA &&
             env.probe.desc.last && env.probe.desc.ctx.tag == 1) && !env.wd.fired)
      env.wait_cycles(1);
    key = make_key(1, 0, env.pkts[1].len - 1);

    // Wait for the model record, because the DUT presents a descriptor a sample before the
    // model issues it.
    for (int i = 0; i < 40 && !env.lat.last_smp.exists(key); i++) env.wait_cycles(1);
    if (!env.lat.last_smp.exists(key)) begin
      oui_log::error("no model record of the last data symbol");
      return;
    end
    last_smp = env.lat.last_smp[key];
    env.drv.total = int'(env.timeline.stream_of(last_smp)) + 1 + env.cfg.arg_int("after", 0);
    oui_log::info(
        $sformatf(
        "last data sample is set %0d, the stream stops after set %0d", last_smp, env.drv.total - 1
        ));
  endtask

  virtual task check(oui_env env);
    if (env.model.n_pkt_end[PKT_OK] != 2)
      oui_log::error($sformatf("%0d packets completed, expected 2", env.model.n_pkt_end[PKT_OK]));
    if (pkt_data_blocks.size() != 2 || pkt_data_blocks[1] != env.pkts[1].len)
      oui_log::error($sformatf(
                     "the last packet gave %0d data blocks, its length is %0d",
                     (pkt_data_blocks.size() == 2) ? pkt_data_blocks[1] : -1,
                     env.pkts[1].len
                     ));
    if (env.drv.n_accepted != env.drv.total)
      oui_log::error($sformatf("%0d sets accepted, %0d played", env.drv.n_accepted, env.drv.total));
    check_release(env);
  endtask
endclass

// clear DROP_CNT near a drop
// TREADY is held low in a four-stream packet, so a symbol drops every symbol period. The
// clear is placed on the third drop by the period of the first two.
class oui_test_release_drop_clear extends oui_release_test;
  int lag = -1;
  longint drops[$];
  longint access_cycle = -1;

  function new();
    super.new("release_drop_clear");
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkt;
    env.cfg.expect_complete = -2;
    env.cfg.check_latency = 0;
    env.cfg.allow_drop = 1;
    env.cfg.drain_cycles = 30000;
    pkt = make_pkt(BW_MAX, 1, MAX_STREAMS, MOD_QAM64, 14);
    env.add_packet(pkt);
    pkt = make_pkt(BW_MAX, 0, 1, MOD_QPSK, 2);
    pkt.gap = 1500;
    env.add_packet(pkt);
  endfunction

  task watch_drops(oui_env env);
    forever begin
      env.wait_cycles(1);
      // Count a net read at the negedge in the cycle that the next edge ends.
      if (env.probe.tb_drop) drops.push_back(env.sys.cycle + 1);
    end
  endtask

  task place(oui_env env, bit write, bit [11:0] addr, bit [31:0] data, longint s,
             output oui_apb_op op);
    while (env.sys.cycle < s - lag && !env.wd.fired) env.wait_cycles(1);
    if (env.sys.cycle != s - lag)
      oui_log::error($sformatf(
                     "APB access for setup cycle %0d queued late, at %0d", s, env.sys.cycle));
    op = new;
    op.write = write;
    op.addr = addr;
    op.data = data;
    env.apb.op_q.push_back(op);
  endtask

  task wait_op(oui_env env, oui_apb_op op, longint s);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    if (op.aborted || op.slverr) oui_log::error("APB access failed");
    if (op.done_cycle - 1 != s)
      oui_log::error($sformatf("APB setup cycle %0d, planned %0d", op.done_cycle - 1, s));
  endtask

  function string relative(longint delta);
    if (delta == 0) return "A";
    return $sformatf("A%0s%0d", (delta > 0) ? "+" : "-", (delta > 0) ? delta : -delta);
  endfunction

  function int drops_from(longint first, longint last);
    int n;
    n = 0;
    foreach (drops[i]) if (drops[i] >= first && drops[i] <= last) n++;
    return n;
  endfunction

  virtual task body(oui_env env);
    oui_apb_op op;
    oui_apb_op read_op;
    oui_apb_op late_op;
    longint queued;
    longint predicted;
    longint late_s;
    start_release(env);
    fork
      watch_drops(env);
    join_none

    // measure the pickup lag
    env.wait_cycles(4);
    queued = env.sys.cycle;
    op = env.apb.read(oui_regs::ID);
    while (!op.done && !env.wd.fired) env.wait_cycles(1);
    lag = int'(op.done_cycle - 1 - queued);

    // time the first two drops
    while (!(env.probe.desc_valid && env.probe.desc_ready && env.probe.desc.kind == SYM_DATA) &&
           !env.wd.fired)
      env.wait_cycles(1);
    env.mon.hold = 1;
    while (drops.size() < 2 && !env.wd.fired) env.wait_cycles(1);
    predicted = drops[1] + (drops[1] - drops[0]);
    access_cycle = predicted + env.cfg.arg_int("at", 0);
    oui_log::info($sformatf(
                  "drops at cycles %0d and %0d, the next due at %0d, clear in %0d",
                  drops[0],
                  drops[1],
                  predicted,
                  access_cycle
                  ));

    // clear in A, read in A + 1
    place(env, 1, oui_regs::CNT_CLEAR, 32'h1, access_cycle - 1, op);
    read_op = env.apb.read(oui_regs::DROP_CNT);
    wait_op(env, op, access_cycle - 1);
    wait_op(env, read_op, access_cycle + 1);
    env.wait_cycles(10);
    late_s = env.sys.cycle + 4;
    place(env, 0, oui_regs::DROP_CNT, 0, late_s, late_op);
    wait_op(env, late_op, late_s);

    // Expect an increment in A to count after the clear, and one in A + 1 to show from A + 2.
    if (drops.size() < 3 || drops[2] != predicted)
      oui_log::error($sformatf(
                     "third drop at cycle %0d, the test placed the clear for %0d",
                     (drops.size() > 2) ? drops[2] : -1,
                     predicted
                     ));
    if (read_op.rdata[15:0] != 16'(drops_from(access_cycle, access_cycle)))
      oui_log::error($sformatf(
                     "DROP_CNT %0d in cycle A+1 with the drop in %0s",
                     read_op.rdata[15:0],
                     relative(
                         predicted - access_cycle
                     )
                     ));
    if (late_op.rdata[15:0] != 16'(drops_from(access_cycle, late_s - 1)))
      oui_log::error($sformatf(
                     "DROP_CNT %0d later, %0d drops from cycle A to the read",
                     late_op.rdata[15:0],
                     drops_from(
                         access_cycle, late_s - 1
                     )
                     ));
    else
      oui_log::info($sformatf(
                    "DROP_CNT %0d in A+1 and %0d later with the drop in %0s",
                    read_op.rdata[15:0],
                    late_op.rdata[15:0],
                    relative(
                        predicted - access_cycle
                    )
                    ));
    while (env.model.n_pkt_end[PKT_OK] == 0 && !env.wd.fired) env.wait_cycles(1);
    env.mon.hold = 0;
  endtask

  // Leave only the drops after the clear to the final check.
  virtual task check(oui_env env);
    int cleared;
    cleared = drops_from(0, access_cycle - 1);
    oui_log::info($sformatf("%0d drops in all, %0d cleared", drops.size(), cleared));
    env.n_tb_drop -= cleared;
    env.sb.n_dropped -= cleared;
    if (env.model.n_pkt_end[PKT_OK] != 2)
      oui_log::error($sformatf("%0d packets completed, expected 2", env.model.n_pkt_end[PKT_OK]));
    check_release(env);
  endtask
endclass
