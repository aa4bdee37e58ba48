// Test plan coverage

typedef class oui_env;

class oui_coverage;

  // packet phase
  typedef enum int {
    PHASE_IDLE,
    PHASE_DETECTED,
    PHASE_LTF,
    PHASE_HEADER,
    PHASE_TRAINING,
    PHASE_DATA
  } phase_e;

  typedef enum int {
    HDR_EARLY,
    HDR_ON_DEADLINE,
    HDR_ONE_LATE,
    HDR_WRONG_TAG,
    HDR_NOT_AWAITED,
    HDR_INVALID,
    HDR_ZERO_LEN,
    HDR_UNSUPPORTED,
    HDR_TIMEOUT
  } hdr_case_e;

  typedef enum int {
    BP_RUN_NONE,
    BP_RUN_WITHIN,
    BP_RUN_DROP
  } bp_run_e;

  localparam int CFO_LIMIT_HZ = 625000;
  localparam int CFO_EDGE_HZ = CFO_LIMIT_HZ / 20;
  localparam int CFO_50PPM_HZ = 295000;
  localparam int CFO_STEP_HZ = CFO_50PPM_HZ / 4;
  localparam int STALL_SHORT = LLR_BUF_DEPTH / 4;
  localparam int DELAY_SPREAD_NS = 50;
  localparam int RESTART_DB_X100 = 900;

  oui_env env;

  // packet, port and reset state
  phase_e phase = PHASE_IDLE;
  bit awaiting = 0;
  int det_count = 0;
  bit applied_rst_n = 0;
  bit gain_prev = 0;
  longint win_first = -1;
  longint newest_set = -1;
  bit in_block = 0;
  int block_stall = 0;
  longint run_stall = 0;
  bit overflow_seen = 0;

  // header fields for next edge
  int unsigned hdr_xfer_prev = 0;
  int hdr_tag;
  bit hdr_ok;

  // counts of the last tick
  int outcome_prev[4];
  int timeout_prev = 0;
  int pkt_end_prev[6];

  // count modes per packet
  covergroup cg_mode with function sample (int bw40, int gi_short, int nss_m1, int modu);
    option.per_instance = 0;
    cp_bw: coverpoint bw40 {
      bins bw40[] = {[0 : BW40_EN]}; illegal_bins bw40_off = {BW40_EN ? 2 : 1};
    }
    cp_gi: coverpoint gi_short {bins gi_long = {0}; bins gi_short = {1};}
    cp_nss: coverpoint nss_m1 {
      bins nss_m1[] = {[0 : MAX_STREAMS - 1]}; illegal_bins over = {[MAX_STREAMS : 7]};
    }
    cp_mod: coverpoint modu {bins bpsk = {0}; bins qpsk = {1}; bins qam16 = {2}; bins qam64 = {3};}
    x_mode: cross cp_bw, cp_gi, cp_nss, cp_mod;
  endgroup

  // count planned channels
  covergroup cg_channel with function sample (
      int cfo_hz, int sfo_ppm_x100, int snr_x100, int chan, int spread_ns
  );
    option.per_instance = 0;
    cp_cfo: coverpoint cfo_hz {
      bins neg_past_limit = {[-CFO_LIMIT_HZ - CFO_EDGE_HZ : -CFO_LIMIT_HZ]};
      bins neg_near_limit = {[-CFO_LIMIT_HZ + 1 : -CFO_LIMIT_HZ + CFO_EDGE_HZ]};
      bins neg_past_50ppm = {[-CFO_LIMIT_HZ + CFO_EDGE_HZ + 1 : -CFO_50PPM_HZ - 1]};
      bins neg_4 = {[-CFO_50PPM_HZ : -3 * CFO_STEP_HZ - 1]};
      bins neg_3 = {[-3 * CFO_STEP_HZ : -2 * CFO_STEP_HZ - 1]};
      bins neg_2 = {[-2 * CFO_STEP_HZ : -CFO_STEP_HZ - 1]};
      bins neg_1 = {[-CFO_STEP_HZ : -1]};
      bins zero = {0};
      bins pos_1 = {[1 : CFO_STEP_HZ]};
      bins pos_2 = {[CFO_STEP_HZ + 1 : 2 * CFO_STEP_HZ]};
      bins pos_3 = {[2 * CFO_STEP_HZ + 1 : 3 * CFO_STEP_HZ]};
      bins pos_4 = {[3 * CFO_STEP_HZ + 1 : CFO_50PPM_HZ]};
      bins pos_past_50ppm = {[CFO_50PPM_HZ + 1 : CFO_LIMIT_HZ - CFO_EDGE_HZ - 1]};
      bins pos_near_limit = {[CFO_LIMIT_HZ - CFO_EDGE_HZ : CFO_LIMIT_HZ - 1]};
      bins pos_past_limit = {[CFO_LIMIT_HZ : CFO_LIMIT_HZ + CFO_EDGE_HZ]};
    }
    cp_sfo: coverpoint sfo_ppm_x100 {
      bins neg_50ppm = {[-5000 : -2501]};
      bins neg_25ppm = {[-2500 : -1]};
      bins zero = {0};
      bins pos_25ppm = {[1 : 2500]};
      bins pos_50ppm = {[2501 : 5000]};
    }
    cp_snr: coverpoint snr_x100 {
      bins db3_6 = {[300 : 599]};
      bins db6_10 = {[600 : 999]};
      bins db10_15 = {[1000 : 1499]};
      bins db15_20 = {[1500 : 1999]};
      bins db20_25 = {[2000 : 2499]};
      bins db25_30 = {[2500 : 2999]};
      bins db30_35 = {[3000 : 3499]};
      bins db35_40 = {[3500 : 4000]};
    }
    cp_chan: coverpoint chan {
      bins identity = {oui_pkt_item::CHAN_IDENTITY};
      bins flat_rayleigh = {oui_pkt_item::CHAN_FLAT_RAYLEIGH};
      bins multipath = {oui_pkt_item::CHAN_MULTIPATH};
      bins same_cols = {oui_pkt_item::CHAN_SAME_COLS};
      bins unitary = {oui_pkt_item::CHAN_UNITARY};
    }
    cp_spread: coverpoint spread_ns {bins none = {0}; bins ns50 = {DELAY_SPREAD_NS};}
  endgroup

  // count window slips
  covergroup cg_slip with function sample (int slip);
    option.per_instance = 0;
    cp_slip: coverpoint slip {bins earlier = {-1}; bins later = {1};}
  endgroup

  // count LLR stalls
  covergroup cg_block with function sample (int stall, bit header);
    option.per_instance = 0;
    cp_stall: coverpoint stall {
      bins none = {0};
      bins short_stall = {[1 : STALL_SHORT]};
      bins long_stall = {[STALL_SHORT + 1 : 32'h7fff_ffff]};
    }
    cp_kind: coverpoint header {bins data = {0}; bins header = {1};}
  endgroup

  covergroup cg_backpressure with function sample (int run);
    option.per_instance = 0;
    cp_run: coverpoint run {
      bins none = {BP_RUN_NONE};
      bins within_buffer = {BP_RUN_WITHIN};
      bins drop_and_flag = {BP_RUN_DROP};
    }
  endgroup

  covergroup cg_drop with function sample (bit dropped);
    option.per_instance = 0;
    cp_drop: coverpoint dropped {bins dropped = {1};}
  endgroup

  // count header returns and deadlines
  covergroup cg_header with function sample (int kind);
    option.per_instance = 0;
    cp_case: coverpoint kind {
      bins early = {HDR_EARLY};
      bins on_deadline = {HDR_ON_DEADLINE};
      bins one_late = {HDR_ONE_LATE};
      bins wrong_tag = {HDR_WRONG_TAG};
      bins not_awaited = {HDR_NOT_AWAITED};
      bins invalid = {HDR_INVALID};
      bins zero_len = {HDR_ZERO_LEN};
      bins unsupported = {HDR_UNSUPPORTED};
      bins timeout = {HDR_TIMEOUT};
    }
  endgroup

  // count packet ends by cause
  covergroup cg_end with function sample (int cause);
    option.per_instance = 0;
    cp_cause: coverpoint cause {
      bins completed = {PKT_OK};
      bins false_alarm = {PKT_FALSE_ALARM};
      bins preempted = {PKT_PREEMPTED};
      bins hdr_invalid = {PKT_HDR_INVALID};
      bins unsupported = {PKT_UNSUPPORTED};
      bins hdr_timeout = {PKT_HDR_TIMEOUT};
    }
  endgroup

  // count restarts and resets
  covergroup cg_restart with function sample (int at);
    option.per_instance = 0;
    cp_phase: coverpoint at {
      bins preamble = {PHASE_DETECTED, PHASE_LTF};
      bins header = {PHASE_HEADER};
      bins training = {PHASE_TRAINING};
      bins data = {PHASE_DATA};
    }
  endgroup

  covergroup cg_overlap with function sample (int field, int margin_x100);
    option.per_instance = 0;
    cp_field: coverpoint field {
      bins preamble = {oui_pkt_item::FIELD_PREAMBLE};
      bins header = {oui_pkt_item::FIELD_HEADER};
      bins training = {oui_pkt_item::FIELD_TRAINING};
      bins data = {oui_pkt_item::FIELD_DATA};
      bins last = {oui_pkt_item::FIELD_LAST};
    }
    cp_margin: coverpoint margin_x100 {
      bins below_ratio = {[$ : RESTART_DB_X100 - 1]};
      bins above_ratio = {[RESTART_DB_X100 : $]};
    }
  endgroup

  covergroup cg_reset with function sample (int at, bit window, bit block);
    option.per_instance = 0;
    cp_phase: coverpoint at {
      bins idle = {PHASE_IDLE};
      bins detected = {PHASE_DETECTED};
      bins ltf = {PHASE_LTF};
      bins header = {PHASE_HEADER};
      bins training = {PHASE_TRAINING};
      bins data = {PHASE_DATA};
    }
    cp_window: coverpoint window {bins open = {1};}
    cp_block: coverpoint block {bins partial = {1};}
  endgroup

  // count register accesses
  covergroup cg_apb with function sample (int addr, bit write, bit slverr, bit [3:0] strb);
    option.per_instance = 0;
    cp_read: coverpoint addr iff (!write && !slverr) {
      bins id = {'h000};
      bins version = {'h004};
      bins build = {'h008};
      bins ctrl = {'h010};
      bins det_thr = {'h014};
      bins plateau_len = {'h018};
      bins restart_ratio = {'h01c};
      bins agc_settle = {'h020};
      bins sigma2_floor = {'h024};
      bins llr_scale = {'h028};
      bins loop_gain = {'h02c};
      bins status = {'h040};
      bins last_pkt = {'h044};
      bins last_hdr = {'h048};
      bins sync_power = {'h04c};
      bins coarse_freq = {'h050};
      bins fine_freq = {'h054};
      bins irq_status = {'h060};
      bins irq_enable = {'h064};
      bins drop_cnt = {'h070};
      bins discard_cnt = {'h074};
      bins clip_cnt = {'h078};
      bins cnt_clear = {'h07c};
      bins err_energy0 = {'h080};
      bins err_energy1 = {'h084};
      bins err_energy2 = {'h088};
      bins err_energy3 = {'h08c};
    }
    cp_write: coverpoint addr iff (write && !slverr) {
      bins ctrl = {'h010};
      bins det_thr = {'h014};
      bins plateau_len = {'h018};
      bins restart_ratio = {'h01c};
      bins agc_settle = {'h020};
      bins sigma2_floor = {'h024};
      bins llr_scale = {'h028};
      bins loop_gain = {'h02c};
      bins irq_status = {'h060};
      bins irq_enable = {'h064};
      bins cnt_clear = {'h07c};
      bins read_only = {'h000, 'h004, 'h008, 'h040, 'h044, 'h048, 'h04c, 'h050, 'h054, 'h070,
                        'h074, 'h078, 'h080, 'h084, 'h088, 'h08c};
    }
    cp_unmapped: coverpoint write iff (slverr) {bins read = {0}; bins write = {1};}
    cp_strb: coverpoint strb iff (write) {
      bins none = {0}; bins one_byte = {1, 2, 4, 8}; bins all_bytes = {15};
    }
  endgroup

  // count interrupt bits read
  covergroup cg_irq with function sample (bit [6:0] status);
    option.per_instance = 0;
    cp_done: coverpoint status[0] {bins set = {1};}
    cp_abort: coverpoint status[1] {bins set = {1};}
    cp_false_alarm: coverpoint status[2] {bins set = {1};}
    cp_overflow: coverpoint status[3] {bins set = {1};}
    cp_hdr_discard: coverpoint status[4] {bins set = {1};}
    cp_smp_err: coverpoint status[5] {bins set = {1};}
  endgroup

  function new(oui_env env);
    this.env = env;
    cg_mode = new;
    cg_channel = new;
    cg_slip = new;
    cg_block = new;
    cg_backpressure = new;
    cg_drop = new;
    cg_header = new;
    cg_end = new;
    cg_restart = new;
    cg_overlap = new;
    cg_reset = new;
    cg_apb = new;
    cg_irq = new;
  endfunction

  // classify header transfers and deadlines
  function void take_header(longint now);
    int outcome[4];
    bit xfer;
    outcome = env.hdr.n_outcome;
    xfer = env.hdr_vif.xfer_count != hdr_xfer_prev;
    hdr_xfer_prev = env.hdr_vif.xfer_count;

    // classify a transfer
    if (xfer) begin
      hdr_case_e kind;
      bit late;
      late = env.hdr.deadline.exists(hdr_tag) && now == env.hdr.deadline[hdr_tag] + 1;
      if (outcome[0] != outcome_prev[0]) begin
        kind = (env.hdr.deadline.exists(hdr_tag) && now == env.hdr.deadline[hdr_tag]) ?
            HDR_ON_DEADLINE : HDR_EARLY;
        awaiting = 0;
        if (phase inside {PHASE_LTF, PHASE_HEADER}) phase = PHASE_TRAINING;
      end else if (outcome[1] != outcome_prev[1]) begin
        kind = hdr_ok ? HDR_ZERO_LEN : HDR_INVALID;
        awaiting = 0;
      end else if (outcome[2] != outcome_prev[2]) begin
        kind = HDR_UNSUPPORTED;
        awaiting = 0;
      end else if (late) begin
        kind = HDR_ONE_LATE;
      end else if (awaiting && hdr_tag != (det_count - 1) % 16) begin
        kind = HDR_WRONG_TAG;
      end else begin
        kind = HDR_NOT_AWAITED;
      end
      cg_header.sample(kind);
    end
    outcome_prev = outcome;

    // count a timeout
    if (env.hdr.n_timeout != timeout_prev) begin
      cg_header.sample(HDR_TIMEOUT);
      awaiting = 0;
    end
    timeout_prev = env.hdr.n_timeout;

    // keep the fields
    hdr_tag = int'(env.hdr_vif.tag);
    hdr_ok = env.hdr_vif.ok;
  endfunction

  // follow the probe events
  function void take_probe();
    virtual oui_probe_if probe;
    probe = env.probe;

    // follow sync events
    if (probe.restart_valid) begin
      cg_restart.sample(phase);
      oui_log::info($sformatf("cover: restart in phase %0s", phase.name()));
    end
    if (probe.det_valid) begin
      det_count++;
      phase = PHASE_DETECTED;
    end
    if (probe.tim_valid) begin
      phase = PHASE_LTF;
      awaiting = 1;
    end

    // follow descriptors
    if (probe.desc_valid && probe.desc_ready) begin
      win_first = env.timeline.full_index(int'(probe.desc.win));
      if (probe.desc.kind == SYM_HDR && probe.desc.idx == 0 && phase == PHASE_LTF)
        phase = PHASE_HEADER;
      if (probe.desc.kind == SYM_DATA) phase = PHASE_DATA;
      if (probe.desc.kind == SYM_DATA && probe.desc.idx == 0)
        cg_mode.sample(int'(probe.desc.ctx.bw40), int'(probe.desc.ctx.gi_short),
                       int'(probe.desc.nss_m1), int'(probe.desc.modu));
    end

    // count slips and drops
    if (probe.slip_valid) cg_slip.sample(int'(probe.slip));
    if (probe.tb_drop) cg_drop.sample(1'b1);

    // end the packet on unlock
    if (gain_prev && !probe.gain_lock) begin
      phase = PHASE_IDLE;
      awaiting = 0;
    end
    gain_prev = probe.gain_lock;
  endfunction

  // count packet ends
  function void take_pkt_end();
    for (int cause = 0; cause < 6; cause++) begin
      for (int n = pkt_end_prev[cause]; n < env.model.n_pkt_end[cause]; n++) cg_end.sample(cause);
      pkt_end_prev[cause] = env.model.n_pkt_end[cause];
    end
  endfunction

  // count LLR stalls per block
  function void take_llr();
    if (!env.llr_vif.tvalid) return;
    if (!env.llr_vif.tready) begin
      block_stall++;
      run_stall++;
      return;
    end
    in_block = !env.llr_vif.tlast;
    if (env.llr_vif.tlast) begin
      cg_block.sample(block_stall, env.llr_vif.tuser[LLR_USER_W-TAG_W-1]);
      block_stall = 0;
    end
  endfunction

  // count the completing APB access
  function void take_apb();
    bit [11:0] addr;
    if (!env.apb_vif.psel || !env.apb_vif.penable || env.apb_vif.pready !== 1'b1) return;
    addr = {env.apb_vif.paddr[11:2], 2'b00};
    cg_apb.sample(int'(addr), env.apb_vif.pwrite, env.apb_vif.pslverr, env.apb_vif.pstrb);
    if (!env.apb_vif.pwrite && addr == oui_regs::IRQ_STATUS && !env.apb_vif.pslverr) begin
      cg_irq.sample(env.apb_vif.prdata[6:0]);
      if (env.apb_vif.prdata[oui_regs::IRQ_OVERFLOW]) overflow_seen = 1;
    end
  endfunction

  // forget the packet
  function void reset_state();
    phase = PHASE_IDLE;
    awaiting = 0;
    det_count = 0;
    win_first = -1;
    newest_set = -1;
    in_block = 0;
    block_stall = 0;
  endfunction

  // sample once per tick
  function void tick(longint now);
    bit window;

    // Classify a reset by the newest set of the last tick, because the driver has already
    // cleared the timeline.
    if (applied_rst_n && !env.rst_n_now) begin
      window = win_first >= 0 && newest_set >= win_first && newest_set < win_first + FFT_N;
      cg_reset.sample(phase, window, in_block);
      oui_log::info($sformatf(
                    "cover: reset in phase %0s, window open %0d, LLR block partly sent %0d",
                    phase.name(),
                    window,
                    in_block
                    ));
      reset_state();
    end

    // follow events out of reset
    if (applied_rst_n) begin
      take_header(now);
      take_probe();
      take_pkt_end();
    end else begin
      hdr_xfer_prev = env.hdr_vif.xfer_count;
      gain_prev = 0;
    end

    // sample the ports
    if (env.rst_n_now) begin
      newest_set = env.timeline.count() - 1;
      take_llr();
      take_apb();
    end
    applied_rst_n = env.rst_n_now;
  endfunction

  // sample at the end
  function void run_end();
    foreach (env.pkts[i]) begin
      oui_pkt_item pkt;
      pkt = env.pkts[i];
      cg_channel.sample(pkt.cfo_hz, pkt.sfo_ppm_x100, pkt.snr_x100, pkt.chan,
                        pkt.chan inside {oui_pkt_item::CHAN_MULTIPATH, oui_pkt_item::CHAN_SAME_COLS} ?
                        DELAY_SPREAD_NS : 0);
      if (i > 0 && pkt.overlap > 0)
        cg_overlap.sample(pkt.overlap_field(env.pkts[i-1]),
                          pkt.level_x100 - env.pkts[i-1].level_x100);
    end

    // Leave a drop without the overflow flag to the final check, which fails it.
    if (env.n_tb_drop > 0) begin
      if (overflow_seen) cg_backpressure.sample(BP_RUN_DROP);
    end else begin
      cg_backpressure.sample(run_stall > 0 ? BP_RUN_WITHIN : BP_RUN_NONE);
    end
  endfunction

endclass
