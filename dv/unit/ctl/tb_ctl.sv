// Control unit testbench

module tb_ctl;

  import oui_pkg::*;

  // register offsets from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_BUILD = 12'h008;
  localparam logic [11:0] A_CTRL = 12'h010;
  localparam logic [11:0] A_DET_THR = 12'h014;
  localparam logic [11:0] A_PLATEAU_LEN = 12'h018;
  localparam logic [11:0] A_RESTART_RATIO = 12'h01C;
  localparam logic [11:0] A_AGC_SETTLE = 12'h020;
  localparam logic [11:0] A_SIGMA2_FLOOR = 12'h024;
  localparam logic [11:0] A_LLR_SCALE = 12'h028;
  localparam logic [11:0] A_LOOP_GAIN = 12'h02C;
  localparam logic [11:0] A_STATUS = 12'h040;
  localparam logic [11:0] A_LAST_PKT = 12'h044;
  localparam logic [11:0] A_LAST_HDR = 12'h048;
  localparam logic [11:0] A_IRQ_STATUS = 12'h060;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] A_DROP_CNT = 12'h070;
  localparam logic [11:0] A_DISCARD_CNT = 12'h074;
  localparam logic [11:0] A_CLIP_CNT = 12'h078;
  localparam logic [11:0] A_CNT_CLEAR = 12'h07C;

  // packet end causes and header plans
  localparam int C_COMPLETED = 0;
  localparam int C_FALSE_ALARM = 1;
  localparam int C_PREEMPTED = 2;
  localparam int C_HDR_INVALID = 3;
  localparam int C_UNSUPPORTED = 4;
  localparam int C_HDR_TIMEOUT = 5;

  // cycles from i_in_valid of the sample before the issue sample to the presented descriptor
  localparam int PRESENT_DELAY = 2;

  localparam int H_EARLY = 0;
  localparam int H_DEADLINE = 1;
  localparam int H_LATE = 2;
  localparam int H_FIRST = 3;

  // DUT ports
  logic                                clk;
  logic                                rst_n;
  cfg_t                                cfg;
  logic                                arm;
  logic                                in_valid;
  logic        [  SMP_IDX_W-1:0]       in_idx;
  logic                                smp_err;
  logic                                smp_clip;
  logic                                gain_lock;
  logic                                det_valid;
  logic                                tim_valid;
  logic                                fine_valid;
  logic                                fail_valid;
  logic                                restart_valid;
  sync_info_t                          sync_info;
  logic                                hdr_accepted;
  logic        [      NSS_W-1:0]       hdr_streams;
  logic                                desc_valid;
  logic                                desc_ready;
  sym_desc_t                           desc;
  logic                                flush_valid;
  sym_desc_t                           flush_desc;
  logic                                tb_drop;
  logic                                train_valid;
  train_done_t                         train;
  logic                                slip_valid;
  logic signed [            1:0]       slip;
  logic                                llr_valid;
  llr_beat_t                           llr;
  logic                                credit_ret;
  logic                                err_valid;
  logic        [MAX_STREAMS-1:0][31:0] err_energy;
  logic                                hdr_valid;
  logic                                hdr_ready;
  logic        [      TAG_W-1:0]       hdr_tag;
  logic                                hdr_ok;
  logic        [            2:0]       hdr_nss;
  logic        [            1:0]       hdr_mod;
  logic        [      LEN_W-1:0]       hdr_len;
  logic                                tvalid;
  logic        [ LLR_DATA_W-1:0]       tdata;
  logic        [ LLR_USER_W-1:0]       tuser;
  logic                                tlast;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic        [           11:0]       paddr;
  logic        [           31:0]       pwdata;
  logic        [            3:0]       pstrb;
  logic        [           31:0]       prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;

  oui_ctl u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_cfg          (cfg),
      .o_arm          (arm),
      .i_in_valid     (in_valid),
      .i_in_idx       (in_idx),
      .i_smp_err      (smp_err),
      .i_smp_clip     (smp_clip),
      .i_gain_lock    (gain_lock),
      .i_det_valid    (det_valid),
      .i_tim_valid    (tim_valid),
      .i_fine_valid   (fine_valid),
      .i_fail_valid   (fail_valid),
      .i_restart_valid(restart_valid),
      .i_sync_info    (sync_info),
      .o_hdr_accepted (hdr_accepted),
      .o_hdr_streams  (hdr_streams),
      .o_desc_valid   (desc_valid),
      .i_desc_ready   (desc_ready),
      .o_desc         (desc),
      .i_flush_valid  (flush_valid),
      .i_flush_desc   (flush_desc),
      .i_tb_drop      (tb_drop),
      .o_train_valid  (train_valid),
      .o_train        (train),
      .i_slip_valid   (slip_valid),
      .i_slip         (slip),
      .i_qr_done      (1'b0),
      .i_llr_valid    (llr_valid),
      .i_llr          (llr),
      .o_credit_ret   (credit_ret),
      .i_err_valid    (err_valid),
      .i_err_energy   (err_energy),
      .i_hdr_valid    (hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr_tag      (hdr_tag),
      .i_hdr_ok       (hdr_ok),
      .i_hdr_nss      (hdr_nss),
      .i_hdr_mod      (hdr_mod),
      .i_hdr_len      (hdr_len),
      .o_llr_tvalid   (tvalid),
      .i_llr_tready   (1'b1),
      .o_llr_tdata    (tdata),
      .o_llr_tuser    (tuser),
      .o_llr_tlast    (tlast),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (3'b000),
      .o_apb_prdata   (prdata),
      .o_apb_pready   (pready),
      .o_apb_pslverr  (pslverr),
      .o_irq          (irq)
  );

  // generate the clock and count cycles
  longint cyc;
  int     errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // End a hung run as a failure. A full run takes about 319,000 cycles in the default build
  // and 291,000 in the minimum build, so the limit is about four times the longer one.
  localparam longint WATCHDOG_CYCLES = 1_200_000;

  always @(posedge clk) begin
    if (cyc == WATCHDOG_CYCLES) begin
      $display("ERROR at cycle %0d: watchdog, the run did not finish", cyc);
      $display("FAIL tb_ctl: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // report a failed check
  task automatic fail(string msg);
    $display("ERROR at cycle %0d: %s", cyc, msg);
    errors++;
  endtask

  // strobe samples, with i_in_valid one cycle after the port strobe
  logic                   port_strobe;
  int                     strobe_gap;
  int                     strobe_extra;
  logic   [SMP_IDX_W-1:0] next_idx;
  longint                 strobe_cyc   [int];
  longint                 in_cyc       [int];

  always @(posedge clk) begin
    if (!rst_n) begin
      port_strobe <= 1'b0;
      in_valid    <= 1'b0;
      in_idx      <= '0;
      next_idx    <= '0;
      strobe_gap  <= 0;
    end else begin
      in_valid <= port_strobe;
      if (port_strobe) begin
        in_idx <= next_idx;
        strobe_cyc[int'(next_idx)] = cyc;
        next_idx <= next_idx + 1'b1;
      end
      if (strobe_gap == 0) begin
        port_strobe <= 1'b1;
        strobe_gap  <= 9 + $urandom_range(0, strobe_extra);
      end else begin
        port_strobe <= 1'b0;
        strobe_gap  <= strobe_gap - 1;
      end
      if (in_valid) in_cyc[int'(in_idx)] = cyc;
    end
  end

  // wait for the i_in_valid of sample n
  task automatic wait_sample(int n);
    do @(posedge clk); while (!(in_valid && (int'(in_idx) == (n & 16'hFFFF))));
  endtask

  // model the FFT queue of two windows and its flushes
  sym_desc_t fft_q           [$];
  int        fft_len_r;

  logic      fft_stall_r;
  int        stall_pct;
  logic      desc_valid_prev;
  longint    present_cyc;
  longint    ready_low_cyc;
  bit        ltf0_hold;

  assign desc_ready = rst_n && (fft_len_r < 2) && !fft_stall_r && (cyc != ready_low_cyc);

  always @(posedge clk) begin
    if (!rst_n) begin
      fft_q.delete();
      fft_len_r   <= 0;
      fft_stall_r <= 1'b0;
      flush_valid <= 1'b0;
    end else begin
      flush_valid <= 1'b0;
      if ((fft_q.size() != 0) && in_valid && (in_idx == fft_q[0].win + 16'd127)) begin
        flush_valid <= 1'b1;
        flush_desc  <= fft_q.pop_front();
      end
      if (desc_valid && desc_ready) fft_q.push_back(desc);
      fft_len_r   <= fft_q.size();
      fft_stall_r <= ($urandom_range(1, 100) <= stall_pct);
    end
  end

  // expected behaviour of the running packet
  typedef struct {
    bit active;
    bit ended;
    int tag;
    int p0;
    int nss;
    int modu;
    int len;
    bit gi_short;
    bit accepted;
    longint tim_cyc;
    longint accept_cyc;
    int pos;
    int slip_sum;
    bit slip_pending;
    int slip_value;
    int hdr_bank;
    bit train_seen;
    longint last_mtf_flush_cyc;
    int descs;
    int end_smp;
    pkt_ctx_t ctx;
  } pkt_model_t;

  pkt_model_t pm;
  int         last_started_bank;
  longint     arm_expect_cyc;
  int         tag_count;
  int         held_for_header;
  int         stalled_cycles;

  // give the expected kind, index and window offset at position k
  function automatic void expected_desc(input int k, output sym_kind_e kind, output int idx,
                                        output int w);
    int n_ltf;
    int g;
    n_ltf = (pm.nss == 1) ? 1 : (pm.nss == 2) ? 2 : 4;
    g = pm.gi_short ? 16 : 32;
    if (k < 2) begin
      kind = SYM_LTF;
      idx = k;
      w = 128 * k - 4;
    end else if (k < 4) begin
      kind = SYM_HDR;
      idx = k - 2;
      w = 256 + 160 * idx + 28;
    end else if (k < 4 + n_ltf) begin
      kind = SYM_MTF;
      idx = k - 4;
      w = 576 + 160 * idx + 28;
    end else begin
      kind = SYM_DATA;
      idx = k - 4 - n_ltf;
      w = 576 + 160 * n_ltf + idx * (g + 128) + g - 4 + pm.slip_sum;
    end
  endfunction

  // check every descriptor transfer against the window table
  always @(posedge clk) begin
    if (desc_valid && !desc_valid_prev) present_cyc = cyc;
    desc_valid_prev = rst_n && desc_valid && !desc_ready;
    if (desc_valid_prev) stalled_cycles++;
    if (rst_n && desc_valid && desc_ready) begin
      sym_kind_e kind;
      int idx;
      int w;
      int win;
      int n_ltf;
      int carried;
      longint due_cyc;

      // check the descriptor belongs to the packet
      if (!pm.active || pm.ended) fail("descriptor transferred outside a running packet");
      n_ltf = (pm.nss == 1) ? 1 : (pm.nss == 2) ? 2 : 4;
      if ((pm.pos >= 5) && !pm.accepted) fail("descriptor after MTF 0 before the header");
      if (pm.accepted && (pm.pos >= 4 + n_ltf + pm.len)) fail("descriptor past the last symbol");

      // carry a pending slip
      carried = 0;
      if ((pm.pos >= 4 + n_ltf) && pm.slip_pending) begin
        carried = pm.slip_value;
        pm.slip_sum = pm.slip_sum + pm.slip_value;
        pm.slip_pending = 1'b0;
      end
      if (int'(desc.slip) != carried) fail("slip field");

      // compare with the window table
      expected_desc(pm.pos, kind, idx, w);
      win = (pm.p0 + w) & 16'hFFFF;
      if ((desc.kind != kind) || (int'(desc.idx) != idx) || (int'(desc.win) != win))
        fail($sformatf(
             "descriptor %0d: expected kind %0d idx %0d win %0d, got %0d %0d %0d",
             pm.pos,
             kind,
             idx,
             win,
             desc.kind,
             desc.idx,
             desc.win
             ));
      if (desc.ctx != pm.ctx) fail("descriptor context differs from the registers at detection");
      if (kind == SYM_DATA) begin
        if ((int'(desc.nss_m1) != pm.nss - 1) || (int'(desc.modu) != pm.modu))
          fail("data descriptor stream count or modulation");
        if (desc.last != (idx == pm.len - 1)) fail("data descriptor last flag");
        if (int'(desc.qr_bank) != 1 - pm.hdr_bank) fail("data descriptor bank");
      end else begin
        if ((desc.nss_m1 != '0) || (desc.modu != MOD_BPSK) || desc.last || (desc.slip != 0))
          fail("training descriptor fields");
        if ((kind == SYM_MTF) && (int'(desc.qr_bank) != 1 - pm.hdr_bank))
          fail("MTF descriptor bank");
        if ((kind != SYM_MTF) && (int'(desc.qr_bank) != pm.hdr_bank))
          fail("header-pass descriptor bank");
      end

      // Expect the descriptor in the 13th cycle after the issue sample, or later when it waits
      // for the header.
      if (pm.pos > 0) begin
        if (!in_cyc.exists((win - 9 - carried) & 16'hFFFF))
          fail($sformatf(
               "descriptor %0d presented before the sample ahead of its issue sample", pm.pos));
        due_cyc = in_cyc[(win-9-carried)&16'hFFFF] + PRESENT_DELAY;
        if ((pm.pos >= 4 + 1) && (pm.accept_cyc + 3 > due_cyc)) begin
          due_cyc = pm.accept_cyc + 3;
          held_for_header++;
        end
        if (present_cyc != due_cyc)
          fail($sformatf(
               "descriptor %0d presented in cycle %0d, expected %0d (win %0d, sample %0d at %0d, accept %0d)",
               pm.pos,
               present_cyc,
               due_cyc,
               win,
               win - 9 - carried,
               in_cyc[(win-9-carried)&16'hFFFF],
               pm.accept_cyc
               ));
      end

      // check long symbol 0 in the first cycle of the header wait
      if ((pm.pos == 0) && (present_cyc != pm.tim_cyc + 1))
        fail($sformatf(
             "long symbol 0 presented in cycle %0d, expected %0d", present_cyc, pm.tim_cyc + 1));

      // check the bank and note the packet end
      if ((pm.pos == 0) && (desc.qr_bank != 1'(1 - last_started_bank)))
        fail("header pass took the bank of the previous pass");
      if (pm.pos == 0) last_started_bank = desc.qr_bank;
      if ((kind == SYM_DATA) && desc.last) pm.end_smp = (win + 131) & 16'hFFFF;
      pm.pos++;
      pm.descs++;
    end
  end

  // check the training-complete event
  always @(posedge clk) begin
    if (rst_n && flush_valid && (int'(flush_desc.ctx.tag) == pm.tag) &&
        (flush_desc.kind == SYM_MTF)) begin
      int n_ltf;
      n_ltf = (pm.nss == 1) ? 1 : (pm.nss == 2) ? 2 : 4;
      if (pm.accepted && (int'(flush_desc.idx) == n_ltf - 1)) pm.last_mtf_flush_cyc = cyc;
      if (!pm.accepted && (flush_desc.idx == '0)) pm.last_mtf_flush_cyc = cyc;
    end
    if (rst_n && train_valid) begin
      int n_ltf;
      longint due_cyc;
      n_ltf = (pm.nss == 1) ? 1 : (pm.nss == 2) ? 2 : 4;
      if (!pm.active || pm.ended || !pm.accepted)
        fail("training complete outside an accepted packet");
      if (pm.train_seen) fail("second training complete");
      due_cyc = ((pm.accept_cyc > pm.last_mtf_flush_cyc) ? pm.accept_cyc : pm.last_mtf_flush_cyc) + 2;
      if ((n_ltf > 1) && (pm.last_mtf_flush_cyc < pm.accept_cyc))
        fail("training before last MTF flush");
      if (cyc != due_cyc)
        fail($sformatf("training complete in cycle %0d, expected %0d", cyc, due_cyc));
      if ((int'(train.tag) != pm.tag) || (int'(train.nss_m1) != pm.nss - 1) ||
          (int'(train.n_ltf_log2) != $clog2(
              n_ltf
          )) || (int'(train.qr_bank) != 1 - pm.hdr_bank))
        fail("training complete fields");
      pm.train_seen = 1'b1;
      last_started_bank = 1 - pm.hdr_bank;
    end
  end

  // check o_arm and the completed end
  always @(posedge clk) begin
    if (rst_n) begin
      if (pm.active && !pm.ended && (pm.end_smp >= 0) && in_valid &&
          (int'(in_idx) == pm.end_smp)) begin
        arm_expect_cyc = cyc + 1;
        pm.ended = 1'b1;
      end
      if (arm && (cyc != arm_expect_cyc)) fail("unexpected o_arm");
      if (!arm && (cyc == arm_expect_cyc)) fail("missing o_arm");
    end
  end

  // hold gain lock from detection until o_arm, a false alarm or a pre-emption
  logic lock_drop;

  always @(posedge clk) begin
    if (!rst_n) gain_lock <= 1'b0;
    else if (det_valid) gain_lock <= 1'b1;
    else if (arm || lock_drop || fail_valid) gain_lock <= 1'b0;
  end

  // write over APB
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= strb;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // read over APB
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= addr;
    pstrb   <= 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    data = prdata;
    err  = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // read a register and compare masked bits
  task automatic expect_reg(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, string name);
    logic [31:0] data;
    logic err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("%s: pslverr", name));
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s: read %h, expected %h under mask %h", name, data, value, mask));
  endtask

  // read a register without pslverr
  task automatic apb_read_quiet(logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("pslverr on the read of %h", addr));
  endtask

  // Pulse o_restart_valid with the i_in_valid of sample n, as oui_sync does, with gain lock
  // falling in the same cycle.
  task automatic sync_restart(int n);
    do @(posedge clk); while (!(port_strobe && (int'(next_idx) == n)));
    restart_valid <= 1'b1;
    lock_drop     <= 1'b1;
    pm.ended = 1'b1;
    @(posedge clk);
    restart_valid <= 1'b0;
    lock_drop     <= 1'b0;
  endtask

  // run one packet from detection to its end
  task automatic run_packet(int nss, int modu, int len, int plan, int ok, int end_cause,
                            int slip_at = -1, int slip_value = 0, int stale_before = 0,
                            int restart_at = -1, bit restart_at_end = 1'b0);
    int n_d;
    int p0;
    int deadline_smp;
    longint deadline_cyc;
    longint hdr_cyc;
    logic [31:0] data;
    logic err;

    // expect a stream count above the build's limit to be unsupported
    if ((end_cause == C_COMPLETED) && (nss > MAX_STREAMS)) end_cause = C_UNSUPPORTED;

    // plan the packet
    n_d = int'(next_idx) + 40;
    p0 = n_d + 150;
    pm = '{default: 0};
    pm.active = 1'b0;
    pm.end_smp = -1;
    pm.nss = nss;
    pm.modu = modu;
    pm.len = len;
    pm.tag = tag_count % 16;
    pm.last_mtf_flush_cyc = 0;
    pm.accept_cyc = 0;
    tag_count++;

    // signal the detection
    wait_sample(n_d);
    det_valid <= 1'b1;
    sync_info.power <= 32'(n_d);
    pm.gi_short <= cfg.gi_short;
    pm.ctx.tag <= TAG_W'(pm.tag);
    pm.ctx.bw40 <= cfg.bw40;
    pm.ctx.gi_short <= cfg.gi_short;
    pm.ctx.smooth <= cfg.smooth;
    pm.ctx.sigma2_floor <= cfg.sigma2_floor;
    pm.ctx.llr_scale <= cfg.llr_scale;
    pm.active <= 1'b1;
    @(posedge clk);
    det_valid <= 1'b0;

    // end in a false alarm before timing
    if (end_cause == C_FALSE_ALARM) begin
      wait_sample(n_d + 100);
      fail_valid <= 1'b1;
      @(posedge clk);
      fail_valid <= 1'b0;
      pm.ended = 1'b1;
      repeat (20) @(posedge clk);
      expect_reg(A_LAST_PKT, 32'h17F, {23'd0, 1'b1, 1'b0, 3'(C_FALSE_ALARM), 4'(pm.tag)},
                 "LAST_PKT after a false alarm");
      return;
    end

    // signal fine timing
    wait_sample(p0 + 8);
    pm.p0 = p0;
    pm.hdr_bank = 1 - last_started_bank;
    tim_valid <= 1'b1;
    sync_info.p0 <= SMP_IDX_W'(p0);
    @(posedge clk);
    tim_valid <= 1'b0;
    pm.tim_cyc = cyc;
    if (ltf0_hold) ready_low_cyc = cyc + 1;

    // Pre-empt by a restart that oui_sync decides on sample restart_at, or by a loss of gain
    // lock after the header symbols.
    if (end_cause == C_PREEMPTED) begin
      if (restart_at >= 0) sync_restart((p0 + restart_at) & 16'hFFFF);
      else begin
        wait_sample(p0 + 500);
        lock_drop <= 1'b1;
        pm.ended = 1'b1;
        @(posedge clk);
        lock_drop <= 1'b0;
      end
      wait_sample(p0 + 900);
      // Count MTF 0 for a pre-emption decided on sample 596, because it is issued on that sample.
      if (pm.descs != ((restart_at >= 596) ? 5 : 4))
        fail($sformatf("%0d descriptors before the pre-emption", pm.descs));
      expect_reg(A_LAST_PKT, 32'h17F, {23'd0, 1'b1, 1'b0, 3'(C_PREEMPTED), 4'(pm.tag)},
                 "LAST_PKT after a pre-emption");
      return;
    end

    // send a stale return while the header is awaited
    if (stale_before != 0) begin
      wait_sample(p0 + 600);
      hdr_valid <= 1'b1;
      hdr_tag   <= TAG_W'(pm.tag + 1);
      hdr_ok    <= 1'b1;
      hdr_nss   <= 3'(nss);
      hdr_mod   <= 2'(modu);
      hdr_len   <= LEN_W'(len);
      @(posedge clk);
      hdr_valid <= 1'b0;
    end

    // return the header
    deadline_smp = p0 + 735;
    if (plan == H_FIRST) begin
      hdr_cyc = pm.tim_cyc + 1;
    end else if (plan == H_EARLY) begin
      wait_sample(p0 + 650);
      hdr_cyc = cyc + 1;
    end else begin
      wait_sample(deadline_smp);
      deadline_cyc = strobe_cyc[deadline_smp&16'hFFFF] + 160;
      hdr_cyc = deadline_cyc + ((plan == H_LATE) ? 1 : 0);
      while (cyc < hdr_cyc - 1) @(posedge clk);
    end
    hdr_valid <= 1'b1;
    hdr_tag   <= TAG_W'(pm.tag);
    hdr_ok    <= 1'(ok);
    hdr_nss   <= 3'(nss);
    hdr_mod   <= 2'(modu);
    hdr_len   <= LEN_W'(len);
    @(posedge clk);
    hdr_valid <= 1'b0;

    // expect the header outcome
    if (cyc != hdr_cyc) fail("header driven in the wrong cycle");

    // Let the checks of this edge see long symbol 0, which is transferred with the header.
    if (plan == H_FIRST) @(negedge clk);
    if (end_cause == C_COMPLETED) begin
      pm.accepted   = 1'b1;
      pm.accept_cyc = hdr_cyc;
    end else if (end_cause == C_HDR_TIMEOUT) begin
      arm_expect_cyc = deadline_cyc + 1;
      pm.ended = 1'b1;
    end else begin
      arm_expect_cyc = hdr_cyc + 1;
      pm.ended = 1'b1;
    end

    // request a slip between two data windows
    if ((end_cause == C_COMPLETED) && (slip_at >= 0)) begin
      int n_ltf;
      n_ltf = (nss == 1) ? 1 : (nss == 2) ? 2 : 4;
      wait_sample(p0 + 576 + 160 * n_ltf + slip_at * (pm.gi_short ? 144 : 160) + 60);
      slip_valid <= 1'b1;
      slip       <= 2'(slip_value);
      @(posedge clk);
      slip_valid <= 1'b0;
      pm.slip_pending = 1'b1;
      pm.slip_value   = slip_value;
    end

    // restart on the last data sample, which wins over the completed end
    if ((end_cause == C_COMPLETED) && restart_at_end) begin
      while (pm.end_smp < 0) @(posedge clk);
      sync_restart(pm.end_smp);
      end_cause = C_PREEMPTED;
      repeat (30) @(posedge clk);
      if (!pm.train_seen) fail("no training complete before the restart");
      expect_reg(A_LAST_PKT, 32'h17F, {23'd0, 1'b1, 1'b0, 3'(end_cause), 4'(pm.tag)},
                 "LAST_PKT after a restart on the last sample");
      return;
    end

    // check the end of the packet
    if (end_cause == C_COMPLETED) begin
      while (!pm.ended) @(posedge clk);
      if (!pm.train_seen) fail("no training complete in a completed packet");
    end
    repeat (30) @(posedge clk);
    if (end_cause != C_COMPLETED) begin
      int descs;
      descs = (plan != H_FIRST) ? 5 : ltf0_hold ? 0 : 1;
      if (pm.descs != descs)
        fail($sformatf("%0d descriptors in an aborted packet, expected %0d", pm.descs, descs));
      if (pm.train_seen) fail("training complete in an aborted packet");
    end
    expect_reg(A_LAST_PKT, 32'h17F, {23'd0, 1'b1, 1'b0, 3'(end_cause), 4'(pm.tag)}, "LAST_PKT");
    if (end_cause == C_COMPLETED)
      expect_reg(A_LAST_HDR, 32'h8F0F_FF37, {
                 1'b1, 3'd0, 4'(pm.tag), 4'd0, 12'(len), 2'd0, 2'(modu), 1'b0, 3'(nss)},
                 "LAST_HDR");
    expect_reg(12'h04C, '1, 32'(n_d), "SYNC_POWER");
    $display("packet tag %0d nss %0d len %0d plan %0d cause %0d: %0d descriptors", pm.tag, nss,
             len, plan, end_cause, pm.descs);
  endtask

  // check the registers after reset and their access rules
  task automatic register_checks();
    logic [31:0] data;
    logic err;

    // read the reset values
    expect_reg(A_ID, '1, 32'h4F55_5258, "ID");
    expect_reg(A_VERSION, '1, 32'h0001_0000, "VERSION");
    expect_reg(A_BUILD, '1, {6'd0, 10'(LLR_BUF_DEPTH), 11'd0, 1'(BW40_EN), 1'b0, 3'(MAX_STREAMS)},
               "BUILD");
    expect_reg(A_CTRL, '1, {28'd0, 1'b0, 1'b1, 1'(BW40_EN), 1'b1}, "CTRL reset");
    expect_reg(A_DET_THR, '1, 32'h1800, "DET_THR reset");
    expect_reg(A_PLATEAU_LEN, '1, 32'd32, "PLATEAU_LEN reset");
    expect_reg(A_RESTART_RATIO, '1, 32'd3, "RESTART_RATIO reset");
    expect_reg(A_AGC_SETTLE, '1, 32'd64, "AGC_SETTLE reset");
    expect_reg(A_SIGMA2_FLOOR, '1, 32'd16, "SIGMA2_FLOOR reset");
    expect_reg(A_LLR_SCALE, '1, 32'd32, "LLR_SCALE reset");
    expect_reg(A_LOOP_GAIN, '1, 32'h99, "LOOP_GAIN reset");
    expect_reg(A_LAST_PKT, '1, 32'd0, "LAST_PKT reset");
    expect_reg(A_IRQ_STATUS, '1, 32'd0, "IRQ_STATUS reset");

    // read unmapped addresses
    apb_read(12'h030, data, err);
    if (!err || (data != 0)) fail("read of 0x030 gave no pslverr");
    apb_read(12'hFFC, data, err);
    if (!err) fail("read of 0xFFC gave no pslverr");

    // write with byte strobes
    apb_write(A_DET_THR, 32'hAAAA_1234, 4'b0010);
    expect_reg(A_DET_THR, '1, 32'h0000_1200, "DET_THR after a byte write");
    apb_write(A_DET_THR, 32'h0000_1800, 4'b0000);
    expect_reg(A_DET_THR, '1, 32'h0000_1200, "DET_THR after an empty strobe");
    apb_write(A_DET_THR, 32'h0000_1800);
    expect_reg(A_DET_THR, '1, 32'h0000_1800, "DET_THR restored");
    if (cfg.det_thr != 16'h1800) fail("o_cfg.det_thr does not follow the register");

    // write and read back every configuration register, then restore it
    begin
      logic [11:0] rw_addr [8];
      logic [31:0] rw_mask [8];
      logic [31:0] rw_reset[8];
      rw_addr = '{
          A_CTRL,
          A_DET_THR,
          A_PLATEAU_LEN,
          A_RESTART_RATIO,
          A_AGC_SETTLE,
          A_SIGMA2_FLOOR,
          A_LLR_SCALE,
          A_LOOP_GAIN
      };
      rw_mask = '{32'hF, 32'hFFFF, 32'hFF, 32'hF, 32'hFFFF, 32'hFFFF, 32'hFF, 32'hFF};
      rw_reset = '{
          {28'd0, 1'b0, 1'b1, 1'(BW40_EN), 1'b1},
          32'h1800,
          32'd32,
          32'd3,
          32'd64,
          32'd16,
          32'd32,
          32'h99
      };
      for (int r = 0; r < 8; r++) begin
        apb_write(rw_addr[r], 32'hA5C3_5A3C);
        expect_reg(rw_addr[r], '1, 32'hA5C3_5A3C & rw_mask[r], "readback of 0xA5C35A3C");
        apb_write(rw_addr[r], 32'h5A3C_A5C3);
        expect_reg(rw_addr[r], '1, 32'h5A3C_A5C3 & rw_mask[r], "readback of 0x5A3CA5C3");
        apb_write(rw_addr[r], rw_reset[r]);
      end
      if (cfg !=
          '{
              enable: 1'b1,
              bw40: 1'(BW40_EN),
              gi_short: 1'b1,
              smooth: 1'b0,
              det_thr: 16'h1800,
              plateau_len: 8'd32,
              sigma2_floor: 16'd16,
              llr_scale: 8'd32,
              restart_ratio: 4'd3,
              agc_settle: 16'd64,
              loop_gain: 8'h99
          }
          )
        fail("o_cfg differs from the restored registers");
    end

    // check a read-only register keeps its value
    apb_write(A_ID, 32'h0);
    expect_reg(A_ID, '1, 32'h4F55_5258, "ID after a write");

    // set and clear the sticky error and its interrupt
    apb_write(A_IRQ_ENABLE, 32'h20);
    @(posedge clk);
    smp_err <= 1'b1;
    @(posedge clk);
    smp_err <= 1'b0;
    repeat (3) @(posedge clk);
    if (!irq) fail("o_irq low with SMP_ERR set and enabled");
    expect_reg(A_IRQ_STATUS, '1, 32'h20, "IRQ_STATUS after a strobe error");
    apb_write(A_IRQ_STATUS, 32'h20);
    repeat (2) @(posedge clk);
    if (irq) fail("o_irq high after the clear");
    expect_reg(A_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after the clear");

    // capture an error energy
    @(posedge clk);
    err_valid <= 1'b1;
    err_energy <= '0;
    err_energy[0] <= 32'hDEAD_BEEF;
    @(posedge clk);
    err_valid <= 1'b0;
    @(posedge clk);
    expect_reg(12'h080, '1, 32'hDEAD_BEEF, "ERR_ENERGY0");
    expect_reg(12'h08C, '1, 32'h0, "ERR_ENERGY3");

    // count clipped samples and clear the counter
    repeat (5) begin
      smp_clip <= 1'b1;
      @(posedge clk);
      smp_clip <= 1'b0;
      @(posedge clk);
    end
    expect_reg(A_CLIP_CNT, '1, 32'd5, "CLIP_CNT");
    apb_write(A_CNT_CLEAR, 32'h4);
    expect_reg(A_CLIP_CNT, '1, 32'd0, "CLIP_CNT after the clear");
    apb_write(A_IRQ_ENABLE, 32'h0);
  endtask

  // clear an interrupt bit in the cycle of its event
  task automatic collision_check();
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= A_IRQ_STATUS;
    pwdata  <= 32'h20;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    smp_err <= 1'b1;
    @(posedge clk);
    smp_err <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    expect_reg(A_IRQ_STATUS, 32'h20, 32'h20, "SMP_ERR set in the cycle of its clear");
    apb_write(A_IRQ_STATUS, 32'h7F);
  endtask

  // pulse a clipped-sample or error-energy event for one cycle
  typedef enum int {
    EV_CLIP,
    EV_ERR
  } race_event_e;

  task automatic pulse_event(race_event_e kind);
    if (kind == EV_CLIP) smp_clip <= 1'b1;
    else err_valid <= 1'b1;
    @(posedge clk);
    smp_clip  <= 1'b0;
    err_valid <= 1'b0;
  endtask

  // Start a read of addr in this cycle, its setup cycle, with the event in the cycle offset
  // cycles later. A negative offset puts the event before the setup cycle.
  task automatic read_against_event(logic [11:0] addr, int offset, race_event_e kind,
                                    output logic [31:0] data);
    if (offset < 0) begin
      pulse_event(kind);
      repeat (-offset - 1) @(posedge clk);
      apb_read_quiet(addr, data);
    end else begin
      fork
        apb_read_quiet(addr, data);
        begin
          repeat (offset) @(posedge clk);
          pulse_event(kind);
        end
      join
    end
  endtask

  // Write CNT_CLEAR with a clip pulse in the cycle offset cycles after its access cycle.
  task automatic clear_against_clip(int offset);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= A_CNT_CLEAR;
    pwdata  <= 32'h4;
    pstrb   <= 4'h1;
    smp_clip <= (offset == -1);
    @(posedge clk);
    smp_clip <= (offset == 0);
    penable  <= 1'b1;
    @(posedge clk);
    smp_clip <= (offset == 1);
    psel     <= 1'b0;
    penable  <= 1'b0;
    @(posedge clk);
    smp_clip <= 1'b0;
    @(posedge clk);
  endtask

  // race reads and clears against counter and status changes
  task automatic race_checks();
    logic [31:0] data;

    // read the counter against an increment from two cycles before the setup cycle to the
    // access cycle
    apb_write(A_CNT_CLEAR, 32'h7);
    for (int offset = -2; offset <= 1; offset++) begin
      logic [31:0] old_value;
      apb_read_quiet(A_CLIP_CNT, old_value);
      read_against_event(A_CLIP_CNT, offset, EV_CLIP, data);
      if (data != ((offset < 0) ? old_value + 1 : old_value))
        fail($sformatf(
             "CLIP_CNT read with its increment at offset %0d: %0d from %0d", offset, data, old_value
             ));
      expect_reg(A_CLIP_CNT, '1, old_value + 1, "CLIP_CNT after the raced read");
    end
    $display("register race: counter read against its increment checked");

    // read a status capture in the cycle it updates
    for (int offset = -1; offset <= 1; offset++) begin
      logic [31:0] old_value;
      apb_read_quiet(12'h080, old_value);
      err_energy[0] <= old_value + 32'h1111;
      read_against_event(12'h080, offset, EV_ERR, data);
      if (data != ((offset < 0) ? old_value + 32'h1111 : old_value))
        fail($sformatf(
             "ERR_ENERGY0 read with its update at offset %0d: %h from %h", offset, data, old_value
             ));
      expect_reg(12'h080, '1, old_value + 32'h1111, "ERR_ENERGY0 after the raced read");
    end
    $display("register race: status read against its update checked");

    // clear the counter against an increment around the access cycle
    for (int offset = -1; offset <= 1; offset++) begin
      repeat (3) begin
        smp_clip <= 1'b1;
        @(posedge clk);
        smp_clip <= 1'b0;
      end
      @(posedge clk);
      clear_against_clip(offset);
      expect_reg(A_CLIP_CNT, '1, (offset < 0) ? 32'd0 : 32'd1, $sformatf(
                 "CLIP_CNT after a clear with the increment at offset %0d", offset));
    end
    $display("register race: counter clear against an increment checked");

    // saturate the counter, then clear it against an increment
    smp_clip <= 1'b1;
    repeat (65_540) @(posedge clk);
    smp_clip <= 1'b0;
    @(posedge clk);
    expect_reg(A_CLIP_CNT, '1, 32'hFFFF, "CLIP_CNT saturated");
    clear_against_clip(0);
    expect_reg(A_CLIP_CNT, '1, 32'd1, "saturated CLIP_CNT after a clear with an increment");
    $display("register race: clear of a saturated counter against an increment checked");
    apb_write(A_CNT_CLEAR, 32'h7);

    // enable an interrupt in the access cycle that sets its status bit
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= A_IRQ_ENABLE;
    pwdata  <= 32'h20;
    pstrb   <= 4'h1;
    @(posedge clk);
    penable <= 1'b1;
    smp_err <= 1'b1;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    smp_err <= 1'b0;
    @(posedge clk);
    if (irq) fail("o_irq high in the cycle after the access cycle");
    @(posedge clk);
    if (!irq) fail("o_irq low two cycles after the access cycle");
    apb_write(A_IRQ_ENABLE, 32'h0);
    apb_write(A_IRQ_STATUS, 32'h7F);
    $display("register race: interrupt enable against its status bit checked");
  endtask

  initial begin
    // start out of reset with the inputs low
    errors = 0;
    cyc = 0;
    desc_valid_prev = 1'b0;
    stall_pct = 0;
    tag_count = 0;
    held_for_header = 0;
    stalled_cycles = 0;
    last_started_bank = 1;
    arm_expect_cyc = -1;
    ready_low_cyc = -1;
    ltf0_hold = 1'b0;
    strobe_extra = 0;
    stall_pct = 0;
    rst_n = 1'b0;
    {det_valid, tim_valid, fine_valid, fail_valid, restart_valid, lock_drop} = '0;
    sync_info = '0;
    {smp_err, smp_clip, tb_drop, slip_valid, llr_valid, err_valid, hdr_valid} = '0;
    slip = '0;
    llr = '0;
    err_energy = '0;
    {hdr_tag, hdr_ok, hdr_nss, hdr_mod, hdr_len} = '0;
    {psel, penable, pwrite, paddr, pwdata, pstrb} = '0;
    pm = '{default: 0};
    pm.end_smp = -1;

    // release the reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!hdr_ready || !pready) fail("ready low in the first cycle out of reset");

    // check the registers
    register_checks();
    collision_check();
    race_checks();
    $display("register checks done");

    // complete packets of one, two and four streams
    run_packet(1, 3, 3, H_EARLY, 1, C_COMPLETED);
    run_packet(4, 3, 2, H_DEADLINE, 1, C_COMPLETED, 0, 1);
    run_packet(2, 2, 4, H_EARLY, 1, C_COMPLETED, 1, -1);

    // make data 0 wait for a header returned on the deadline cycle
    run_packet(1, 1, 2, H_DEADLINE, 1, C_COMPLETED);

    // write a long GI while a packet runs, which the next packet copies at detection
    fork
      run_packet(3, 0, 3, H_EARLY, 1, C_COMPLETED);
      begin
        wait_sample(int'(next_idx) + 300);
        apb_write(A_CTRL, 32'h3);
      end
    join
    run_packet(2, 3, 2, H_EARLY, 1, C_COMPLETED);

    // end packets by every header outcome
    run_packet(2, 3, 2, H_LATE, 1, C_HDR_TIMEOUT);
    expect_reg(A_DISCARD_CNT, '1, 32'd1, "DISCARD_CNT after a late return");
    run_packet(1, 3, 2, H_EARLY, 0, C_HDR_INVALID);
    run_packet(5, 3, 2, H_EARLY, 1, C_UNSUPPORTED);
    run_packet(1, 3, 0, H_EARLY, 1, C_HDR_INVALID);

    // header in the first cycle of the wait, and an invalid one with the FFT queue not ready
    run_packet(2, 3, 2, H_FIRST, 1, C_COMPLETED);
    run_packet(1, 3, 2, H_FIRST, 0, C_HDR_INVALID);
    ltf0_hold = 1'b1;
    run_packet(1, 3, 2, H_FIRST, 0, C_HDR_INVALID);
    ltf0_hold = 1'b0;
    run_packet(1, 3, 2, H_EARLY, 1, C_COMPLETED);
    run_packet(1, 3, 2, H_EARLY, 1, C_COMPLETED, -1, 0, 1);
    expect_reg(A_DISCARD_CNT, '1, 32'd2, "DISCARD_CNT after a stale tag");

    // end packets by false alarms and pre-emptions
    run_packet(1, 3, 2, H_EARLY, 1, C_FALSE_ALARM);
    run_packet(2, 3, 2, H_EARLY, 1, C_PREEMPTED);
    run_packet(2, 3, 2, H_EARLY, 1, C_PREEMPTED, -1, 0, 0, 595);
    run_packet(2, 3, 2, H_EARLY, 1, C_PREEMPTED, -1, 0, 0, 596);
    run_packet(1, 3, 2, H_EARLY, 1, C_COMPLETED, -1, 0, 0, -1, 1'b1);

    // space strobes unevenly and take a bank after an aborted packet
    strobe_extra = 4;
    stall_pct = 60;
    apb_write(A_CTRL, 32'h7);
    run_packet(4, 3, 3, H_DEADLINE, 1, C_COMPLETED, 1, 1);
    run_packet(1, 3, 2, H_DEADLINE, 1, C_COMPLETED);
    expect_reg(A_IRQ_STATUS, 32'h7, 32'h7, "IRQ_STATUS after done, abort and false alarm");

    // report the run
    $display("descriptors held back for the header: %0d, cycles of FFT backpressure: %0d",
             held_for_header, stalled_cycles);
    if (stalled_cycles == 0) fail("no descriptor met backpressure");
    if (held_for_header == 0) fail("no descriptor waited for the header");
    if (errors == 0) $display("PASS tb_ctl: %0d packets in %0d cycles", tag_count, cyc);
    else $display("FAIL tb_ctl: %0d errors in %0d cycles", errors, cyc);
    $finish;
  end

endmodule
