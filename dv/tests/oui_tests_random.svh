// Constrained-random packets

class oui_test_random extends oui_test;

  // header return plans, drawn per packet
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

  int n_pkt;
  int max_len;
  bit smooth;
  int llr_scale;
  bit stop_watch = 0;
  int n_end_checked = 0;

  function new();
    super.new("random");
  endfunction

  function string plan_name(ret_plan_e p);
    case (p)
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

  // header return time and check result of one packet
  function ret_plan_e draw_plan(oui_env env);
    int pick;
    pick = $urandom_range(99);
    if (pick < 55) return RET_EARLY;
    if (pick < 65) return RET_NEAR;

    // Heavy stalls can hold the header LLRs past the deadline, where the agent can no longer
    // place a return on the deadline cycle, so return late by a delay instead.
    if (pick < 77 && env.cfg.bp == BP_HEAVY) return RET_PAST;
    if (pick < 72) return RET_DEADLINE;
    if (pick < 77) return RET_LATE;
    if (pick < 84) return RET_STROBE;
    if (pick < 91) return RET_PAST;
    if (pick < 96) return RET_BAD;
    return RET_NEVER;
  endfunction

  function void apply_plan(oui_pkt_item pkt, ret_plan_e p);
    pkt.hdr_timing = HDR_AFTER;
    pkt.hdr_bad = 0;
    case (p)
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

  // strobe spacing, backpressure and packet context for the whole run
  function void draw_run(oui_env env);
    int pick;

    pick = $urandom_range(99);
    if (pick < 20) env.cfg.bp = BP_NONE;
    else if (pick < 40) env.cfg.bp = BP_LIGHT;
    else if (pick < 85) env.cfg.bp = BP_BUFFER;
    else env.cfg.bp = BP_HEAVY;
    env.cfg.strobe_extra_max = ($urandom_range(1) == 0) ? 0 : $urandom_range(9, 1);

    // a profile or spacing given on the command line wins, and the checks follow it
    env.cfg.load_plusargs();
    smooth = $urandom_range(1);
    llr_scale = ($urandom_range(1) == 0) ? 32 : $urandom_range(96, 8);

    // heavy stalls drop whole symbols and take long to drain
    env.cfg.allow_drop = (env.cfg.bp == BP_HEAVY);
    env.cfg.drain_cycles = (env.cfg.bp == BP_HEAVY) ? 30000 : 4000;

    // the latency limit holds for TREADY high at the full sample rate
    env.cfg.check_latency = (env.cfg.bp == BP_NONE && env.cfg.strobe_extra_max == 0);

    // lost detections and headers are the model's to decide
    env.cfg.expect_complete = -2;
  endfunction

  virtual function void configure(oui_env env);
    n_pkt   = env.cfg.arg_int("npkt", 8);
    max_len = env.cfg.arg_int("max_len", 120);
    draw_run(env);
    oui_log::info($sformatf(
                  "random run: %0d packets up to %0d symbols, backpressure %0s, strobe extra up to %0d, smooth %0d, LLR scale %0d, latency %0s",
                  n_pkt,
                  max_len,
                  env.cfg.bp_name(),
                  env.cfg.strobe_extra_max,
                  smooth,
                  llr_scale,
                  env.cfg.check_latency ? "checked" : "not checked"
                  ));

    for (int i = 0; i < n_pkt; i++) begin
      oui_pkt_item pkt;
      ret_plan_e p;
      string spread;
      string ret_text;
      pkt = new;
      pkt.max_len = max_len;
      if (pkt.randomize() == 0) begin
        oui_log::error($sformatf("packet %0d: randomize failed", i));
        continue;
      end
      p = draw_plan(env);

      // keep the first packet decodable, so that every run compares LLRs
      if (i == 0) begin
        if (pkt.snr_x100 < 1500) pkt.snr_x100 = $urandom_range(4000, 1500);
        p = RET_EARLY;
      end

      // a reduced build must reject more streams than it has as unsupported
      if (i > 0 && MAX_STREAMS < 4 && $urandom_range(99) < 5)
        pkt.nss = $urandom_range(4, MAX_STREAMS + 1);

      apply_plan(pkt, p);

      // A lost packet and a false header can pair the decoded headers with the wrong packets,
      // so the comparison with the transmitted header is left to the directed tests.
      pkt.hdr_may_fail = 1;

      // the delay spread applies to the multipath profiles only
      if (pkt.chan inside {oui_pkt_item::CHAN_MULTIPATH, oui_pkt_item::CHAN_SAME_COLS})
        oui_dpi_scn_delay_spread(pkt.delay_ns);
      env.add_packet(pkt);

      // print what the scenario line leaves out
      spread = "none";
      if (pkt.chan inside {oui_pkt_item::CHAN_MULTIPATH, oui_pkt_item::CHAN_SAME_COLS})
        spread = $sformatf("%0d ns", pkt.delay_ns);
      ret_text = "";
      if (pkt.hdr_timing inside {HDR_AFTER, HDR_STROBE})
        ret_text = $sformatf(" (%0d cycles)", pkt.hdr_delay);
      ret_text = {plan_name(p), ret_text};
      oui_log::info($sformatf(
                    "random pkt %0d: chan seed %08h data seed %08h delay spread %0s, header return %0s",
                    i,
                    pkt.chan_seed,
                    pkt.data_seed,
                    spread,
                    ret_text
                    ));
    end
  endfunction

  // packet context for every detection
  virtual task body(oui_env env);
    // The CTRL word is built from the shadow, which takes the first bandwidth write only when
    // it completes, so wait for that write to avoid undoing it.
    env.wait_cycles(1);
    while (env.apb.busy() && !env.wd.fired) env.wait_cycles(1);
    env.write_field(oui_regs::F_SMOOTH, smooth);
    env.write_field(oui_regs::F_LLR_SCALE, llr_scale);
    watch_ends(env);
  endtask

  // LAST_PKT after every packet end of the model
  task watch_ends(oui_env env);
    int seen[6];
    bit [31:0] data;
    seen = env.model.n_pkt_end;
    while (!stop_watch && !env.wd.fired) begin
      int cause;
      env.wait_cycles(1);
      cause = -1;
      foreach (seen[c]) if (env.model.n_pkt_end[c] != seen[c]) cause = c;
      if (cause < 0) continue;
      seen = env.model.n_pkt_end;

      // a false alarm reaches the DUT's status 30 cycles after its sample, and the next end
      // is hundreds of cycles away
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

  virtual task check(oui_env env);
    bit [31:0] irq;
    int aborts;
    bit [3:0] expect_irq;

    stop_watch = 1;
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

    // sticky end and discard events against the model and the agent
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
