// Constrained-random packets

class oui_test_random extends oui_test;

  // header return plans
  typedef enum int {
    RET_EARLY,
    RET_NEAR,
    RET_DEADLINE,
    RET_LATE,
    RET_STROBE,
    RET_PAST,
    RET_BAD,
    RET_NEVER
  } ret_plan_e;

  // Cap the stronger packet of an overlap at -6 dBFS to avoid clipping most of it, and lower
  // the weaker one to keep the drawn margin.
  localparam int STRONG_LEVEL_MAX_X100 = -600;

  // Require a packet at 15 dB or more to decode its header, the level the test keeps packet 0
  // at so that every run decodes a header.
  localparam int HDR_SNR_MIN_X100 = 1500;

  // run settings
  int n_pkt;
  int max_len;
  int overlap_pct;
  bit smooth;
  int llr_scale;

  // packet end watch
  bit stop_watch = 0;
  int n_end_checked = 0;

  // return plan of each packet
  ret_plan_e pkt_plan[$];

  function new();
    super.new("random");
  endfunction

  function string plan_name(ret_plan_e plan);
    case (plan)
      RET_EARLY:    return "early";
      RET_NEAR:     return "near the budget";
      RET_DEADLINE: return "on the deadline";
      RET_LATE:     return "one cycle late";
      RET_STROBE:   return "on a strobe";
      RET_PAST:     return "past the deadline";
      RET_BAD:      return "check failed";
      default:      return "never";
    endcase
  endfunction

  // draw a return plan
  function ret_plan_e draw_plan(oui_env env);
    int pick;
    pick = $urandom_range(99);
    if (pick < 55) return RET_EARLY;
    if (pick < 65) return RET_NEAR;

    // Under heavy stalls, return past the deadline instead of on it or one cycle late, because
    // the header LLRs can arrive after the deadline cycle, too late to place a return there.
    if (pick < 77 && env.cfg.bp == BP_HEAVY) return RET_PAST;
    if (pick < 72) return RET_DEADLINE;
    if (pick < 77) return RET_LATE;
    if (pick < 84) return RET_STROBE;
    if (pick < 91) return RET_PAST;
    if (pick < 96) return RET_BAD;
    return RET_NEVER;
  endfunction

  // apply a return plan
  function void apply_plan(oui_pkt_item pkt, ret_plan_e plan);
    pkt.hdr_timing = HDR_AFTER;
    pkt.hdr_bad = 0;
    case (plan)
      RET_EARLY:    pkt.hdr_delay = $urandom_range(600, 1);
      RET_NEAR:     pkt.hdr_delay = $urandom_range(1050, 600);
      RET_DEADLINE: pkt.hdr_timing = HDR_DEADLINE;
      RET_LATE:     pkt.hdr_timing = HDR_LATE;
      RET_STROBE: begin
        pkt.hdr_timing = HDR_STROBE;
        pkt.hdr_delay  = $urandom_range(400, 1);
      end
      RET_PAST:     pkt.hdr_delay = $urandom_range(4000, 1300);
      RET_BAD: begin
        pkt.hdr_bad   = 1;
        pkt.hdr_delay = $urandom_range(600, 1);
      end
      default:      pkt.hdr_timing = HDR_NEVER;
    endcase
  endfunction

  function string field_name(int field);
    case (field)
      oui_pkt_item::FIELD_PREAMBLE: return "preamble";
      oui_pkt_item::FIELD_HEADER:   return "header";
      oui_pkt_item::FIELD_TRAINING: return "MIMO training";
      oui_pkt_item::FIELD_DATA:     return "data";
      default:                      return "last samples";
    endcase
  endfunction

  // overlap the packet before
  function void draw_overlap(oui_pkt_item prev, oui_pkt_item pkt);
    int field;
    int first;
    int last;
    int pick;
    int margin;

    // Start an overlap in the preamble at set 40 or later, and one in the last samples up to 8
    // sets past the end of the packet before.
    field = $urandom_range(oui_pkt_item::FIELD_LAST);
    first = (field == oui_pkt_item::FIELD_PREAMBLE) ? 40 : prev.field_start(field);
    if (field == oui_pkt_item::FIELD_LAST) begin
      first = prev.field_start(oui_pkt_item::FIELD_LAST) - oui_pkt_item::LAST_SETS;
      last  = prev.field_start(oui_pkt_item::FIELD_LAST) + 8;
    end else if (field == oui_pkt_item::FIELD_DATA) begin
      last = prev.field_start(oui_pkt_item::FIELD_LAST) - oui_pkt_item::LAST_SETS - 1;
    end else begin
      last = prev.field_start(field + 1) - 1;
    end
    pkt.overlap = $urandom_range(last, first);

    // draw the restart margin
    pick = $urandom_range(99);
    if (pick < 30) margin = $urandom_range(700, 300);
    else if (pick < 60) margin = $urandom_range(1100, 700);
    else margin = $urandom_range(2000, 1100);

    // set the levels
    pkt.level_x100 = prev.level_x100 + margin;
    if (pkt.level_x100 > STRONG_LEVEL_MAX_X100) begin
      pkt.level_x100  = STRONG_LEVEL_MAX_X100;
      prev.level_x100 = STRONG_LEVEL_MAX_X100 - margin;
    end
  endfunction

  // draw the run settings
  function void draw_run(oui_env env);
    int pick;

    // draw backpressure and strobe spacing
    pick = $urandom_range(99);
    if (pick < 20) env.cfg.bp = BP_NONE;
    else if (pick < 40) env.cfg.bp = BP_LIGHT;
    else if (pick < 85) env.cfg.bp = BP_BUFFER;
    else env.cfg.bp = BP_HEAVY;
    env.cfg.strobe_extra_max = ($urandom_range(1) == 0) ? 0 : $urandom_range(9, 1);

    // Load the plusargs after the draw, so that a profile or spacing given on the command line
    // wins and the checks below follow it.
    env.cfg.load_plusargs();

    // draw the packet context
    smooth = $urandom_range(1);
    llr_scale = ($urandom_range(1) == 0) ? 32 : $urandom_range(96, 8);

    // allow drops under heavy stalls
    env.cfg.allow_drop = (env.cfg.bp == BP_HEAVY);
    env.cfg.drain_cycles = (env.cfg.bp == BP_HEAVY) ? 30000 : 4000;

    // check latency when unstalled
    env.cfg.check_latency = (env.cfg.bp == BP_NONE && env.cfg.strobe_extra_max == 0);

    // Leave the count of completions off, because check() follows each packet that must
    // complete and the model decides the others.
    env.cfg.expect_complete = -2;
  endfunction

  virtual function void configure(oui_env env);
    oui_pkt_item pkts [$];
    ret_plan_e   plans[$];

    // read the run size
    n_pkt = env.cfg.arg_int("npkt", 8);
    max_len = env.cfg.arg_int("max_len", 120);
    overlap_pct = env.cfg.arg_int("overlap_pct", 25);
    draw_run(env);
    oui_log::info($sformatf(
                  "random run: %0d packets up to %0d symbols, backpressure %0s, strobe extra up to %0d, smooth %0d, LLR scale %0d, latency %0s, overlaps %0d%%",
                  n_pkt,
                  max_len,
                  env.cfg.bp_name(),
                  env.cfg.strobe_extra_max,
                  smooth,
                  llr_scale,
                  env.cfg.check_latency ? "checked" : "not checked",
                  overlap_pct
                  ));

    // Keep the order of the draws, because the seeds in the test list depend on it.
    for (int i = 0; i < n_pkt; i++) begin
      oui_pkt_item pkt;
      ret_plan_e   plan;
      pkt = new;
      pkt.max_len = max_len;
      if (pkt.randomize() == 0) begin
        oui_log::error($sformatf("packet %0d: randomize failed", i));
        continue;
      end
      plan = draw_plan(env);

      // Keep packet 0 decodable, so that every run compares LLRs.
      if (i == 0) begin
        if (pkt.snr_x100 < 1500) pkt.snr_x100 = $urandom_range(4000, 1500);
        plan = RET_EARLY;
      end

      // test unsupported stream counts
      if (i > 0 && MAX_STREAMS < 4 && $urandom_range(99) < 5)
        pkt.nss = $urandom_range(4, MAX_STREAMS + 1);

      apply_plan(pkt, plan);

      // allow lost headers
      pkt.hdr_may_fail = 1;
      pkts.push_back(pkt);
      plans.push_back(plan);
    end
    pkt_plan = plans;

    // Draw the overlaps last, because a run without them must keep its older scenario. Packet 0
    // stays clear, and a packet that overlaps is never overlapped in turn.
    for (int i = 2; i < pkts.size() && overlap_pct > 0; i++) begin
      if (pkts[i-1].overlap > 0 || $urandom_range(99) >= overlap_pct) continue;
      draw_overlap(pkts[i-1], pkts[i]);
    end

    // add the packets
    foreach (pkts[i]) begin
      oui_pkt_item pkt;
      ret_plan_e   plan;
      string       spread;
      string       return_text;
      string       field_text;
      pkt  = pkts[i];
      plan = plans[i];

      // set the multipath delay spread
      if (pkt.chan inside {oui_pkt_item::CHAN_MULTIPATH, oui_pkt_item::CHAN_SAME_COLS})
        oui_dpi_scn_delay_spread(pkt.delay_ns);
      env.add_packet(pkt);

      // log the packet
      spread = "none";
      if (pkt.chan inside {oui_pkt_item::CHAN_MULTIPATH, oui_pkt_item::CHAN_SAME_COLS})
        spread = $sformatf("%0d ns", pkt.delay_ns);
      return_text = "";
      if (pkt.hdr_timing inside {HDR_AFTER, HDR_STROBE})
        return_text = $sformatf(" (%0d cycles)", pkt.hdr_delay);
      return_text = {plan_name(plan), return_text};
      oui_log::info($sformatf(
                    "random pkt %0d: chan seed %08h data seed %08h delay spread %0s, header return %0s",
                    i,
                    pkt.chan_seed,
                    pkt.data_seed,
                    spread,
                    return_text
                    ));
      if (pkt.overlap > 0) begin
        field_text = field_name(pkt.overlap_field(pkts[i-1]));
        oui_log::info($sformatf(
                      "random pkt %0d: starts %0d sets after the STF of packet %0d, in its %0s, %0.2f dB stronger",
                      i,
                      pkt.overlap,
                      i - 1,
                      field_text,
                      real'(pkt.level_x100 - pkts[i-1].level_x100) / 100.0
                      ));
      end
    end
  endfunction

  virtual task body(oui_env env);
    // Wait for the first bandwidth write to complete, because the CTRL word is built from the
    // shadow, which takes a write only when it completes, and an earlier write would undo it.
    env.wait_cycles(1);
    while (env.apb.busy() && !env.wd.fired) env.wait_cycles(1);

    // write the packet context
    env.write_field(oui_regs::F_SMOOTH, smooth);
    env.write_field(oui_regs::F_LLR_SCALE, llr_scale);
    watch_ends(env);
  endtask

  // check LAST_PKT after each end
  task watch_ends(oui_env env);
    int seen[6];
    bit [31:0] data;
    seen = env.model.n_pkt_end;
    while (!stop_watch && !env.wd.fired) begin
      int cause;

      // find a new packet end
      env.wait_cycles(1);
      cause = -1;
      foreach (seen[c]) if (env.model.n_pkt_end[c] != seen[c]) cause = c;
      if (cause < 0) continue;
      seen = env.model.n_pkt_end;

      // Read 80 cycles on, because a false alarm reaches the DUT status 30 cycles after its sample
      // and the next end is hundreds of cycles away.
      env.wait_cycles(80);
      env.read_reg(oui_regs::LAST_PKT, data);
      n_end_checked++;
      if (!data[8] || int'(data[6:4]) != cause)
        oui_log::error($sformatf(
                       "seed %0d: LAST_PKT %08h after a packet end with cause %0d in the model",
                       env.cfg.seed,
                       data,
                       cause
                       ));
    end
  endtask

  function string chan_name(int chan);
    case (chan)
      oui_pkt_item::CHAN_IDENTITY:      return "identity";
      oui_pkt_item::CHAN_FLAT_RAYLEIGH: return "flat Rayleigh";
      oui_pkt_item::CHAN_MULTIPATH:     return "multipath";
      oui_pkt_item::CHAN_SAME_COLS:     return "identical columns";
      default:                          return "unitary";
    endcase
  endfunction

  // name the field of a packet that holds a stream set
  function string field_at(oui_pkt_item pkt, longint set);
    longint offset;
    int n_ltf;
    n_ltf = (pkt.nss > 2) ? 4 : pkt.nss;
    offset = set - pkt.p0;
    if (offset < HDR_START) return "preamble";
    if (offset < MTF_START) return "header";
    if (offset < MTF_START + MTF_LEN * n_ltf) return "MIMO training";
    if (offset < pkt.field_start(oui_pkt_item::FIELD_LAST) - LTF_LEN * 3) return "data";
    return "tail";
  endfunction

  // A packet must complete when no other packet overlaps it, the build takes its streams, its
  // SNR reaches the header limit and its header return is planned before the deadline.
  function bit must_complete(oui_env env, int i);
    longint first;
    longint last;
    longint other_first;
    longint other_last;
    oui_pkt_item pkt;
    pkt = env.pkts[i];
    if (pkt.p0 < 0 || pkt.nss > MAX_STREAMS || pkt.snr_x100 < HDR_SNR_MIN_X100) return 0;
    if (!(pkt_plan[i] inside {RET_EARLY, RET_NEAR, RET_DEADLINE, RET_STROBE})) return 0;
    env.pkt_span(i, first, last);
    foreach (env.pkts[j]) begin
      if (j == i || env.pkts[j].p0 < 0) continue;
      env.pkt_span(j, other_first, other_last);
      if (other_first <= last && other_last >= first) return 0;
    end
    return 1;
  endfunction

  // check every packet that must complete
  function void check_completion(oui_env env);
    int required;
    int completed;
    int excused;
    required = 0;
    completed = 0;
    excused = 0;
    foreach (env.pkts[i]) begin
      oui_pkt_item pkt;
      string what;
      pkt = env.pkts[i];
      if (!must_complete(env, i)) continue;
      required++;
      if (env.model.end_cause.exists(i) && env.model.end_cause[i] == PKT_OK) begin
        completed++;
        continue;
      end

      // Excuse a packet whose return the stalls pushed past the deadline, because the plan
      // counts from the last header LLR, and one whose header symbol 0 the tone buffer dropped.
      if ((env.cfg.bp != BP_NONE && env.hdr.late_return.exists(i)) ||
          env.hdr.hdr_dropped.exists(i)) begin
        excused++;
        oui_log::info($sformatf(
                      "random run: packet %0d is excused, its header %0s under backpressure",
                      i,
                      env.hdr.hdr_dropped.exists(i) ? "lost symbol 0" : "return came late"
                      ));
        continue;
      end

      // report the loss
      what = "it was never timed";
      if (env.model.end_cause.exists(i))
        what = $sformatf(
            "it ended with cause %0d in its %0s",
            env.model.end_cause[i],
            field_at(pkt, env.model.end_set[i])
        );
      oui_log::error($sformatf(
                     "random run: packet %0d (%0s, %0d streams, %0.2f dB, return %0s) did not complete: %0s",
                     i,
                     chan_name(pkt.chan),
                     pkt.nss,
                     real'(pkt.snr_x100) / 100.0,
                     plan_name(pkt_plan[i]),
                     what
                     ));
    end
    oui_log::info($sformatf(
                  "random run: %0d packets must complete (no overlap, supported streams, %0.0f dB or more, return planned on time), %0d completed, %0d excused",
                  required,
                  real'(HDR_SNR_MIN_X100) / 100.0,
                  completed,
                  excused
                  ));
  endfunction

  virtual task check(oui_env env);
    bit [31:0] irq;
    int aborts;
    bit [3:0] expect_irq;

    // stop the end watcher
    stop_watch = 1;

    // log the model ends
    aborts = env.model.n_pkt_end[PKT_PREEMPTED] + env.model.n_pkt_end[PKT_HDR_INVALID] +
        env.model.n_pkt_end[PKT_UNSUPPORTED] + env.model.n_pkt_end[PKT_HDR_TIMEOUT];
    oui_log::info($sformatf(
                  "random run: model packet ends: %0d completed, %0d false alarms, %0d pre-empted, %0d header invalid, %0d unsupported, %0d header timeouts, LAST_PKT checked after %0d",
                  env.model.n_pkt_end[PKT_OK],
                  env.model.n_pkt_end[PKT_FALSE_ALARM],
                  env.model.n_pkt_end[PKT_PREEMPTED],
                  env.model.n_pkt_end[PKT_HDR_INVALID],
                  env.model.n_pkt_end[PKT_UNSUPPORTED],
                  env.model.n_pkt_end[PKT_HDR_TIMEOUT],
                  n_end_checked
                  ));
    if (env.hdr.n_decoded == 0) oui_log::error("random run: no header was decoded");
    check_completion(env);

    // check the header count
    oui_log::info($sformatf(
                  "random run: %0d accepted headers compared with the packets sent, %0d of no planned packet",
                  env.hdr.n_checked,
                  env.hdr.n_accept_unplanned
                  ));
    if (env.hdr.n_checked + env.hdr.n_accept_unplanned != env.hdr.n_outcome[0])
      oui_log::error($sformatf(
                     "random run: %0d headers accepted in the model, %0d seen by the comparison",
                     env.hdr.n_outcome[0],
                     env.hdr.n_checked + env.hdr.n_accept_unplanned
                     ));

    // check IRQ_STATUS
    env.read_reg(oui_regs::IRQ_STATUS, irq);
    expect_irq[oui_regs::IRQ_DONE] = env.model.n_pkt_end[PKT_OK] > 0;
    expect_irq[oui_regs::IRQ_ABORT] = aborts > 0;
    expect_irq[oui_regs::IRQ_FALSE_ALARM] = env.model.n_pkt_end[PKT_FALSE_ALARM] > 0;
    expect_irq[oui_regs::IRQ_OVERFLOW] = irq[oui_regs::IRQ_OVERFLOW];
    if (irq[oui_regs::IRQ_HDR_DISCARD] != (env.hdr.n_discard > 0) || irq[3:0] != expect_irq)
      oui_log::error($sformatf(
                     "seed %0d: IRQ_STATUS %02h, expected DONE %0d ABORT %0d FALSE_ALARM %0d HDR_DISCARD %0d",
                     env.cfg.seed,
                     irq,
                     expect_irq[oui_regs::IRQ_DONE],
                     expect_irq[oui_regs::IRQ_ABORT],
                     expect_irq[oui_regs::IRQ_FALSE_ALARM],
                     env.hdr.n_discard > 0
                     ));
  endtask

endclass
