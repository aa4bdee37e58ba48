// Gate-level replay of a recorded test

`timescale 1ps / 1ps

module oui_gate_replay_tb;

  import oui_pkg::*;

  localparam time CLK_PERIOD = 2500ps;
  localparam int SMP_DATA_W = NUM_ANT * 2 * SMP_W;
  localparam int HDR_W = 1 + TAG_W + 1 + 3 + 2 + LEN_W;
  localparam int APB_W = 3 + 12 + 32 + 4 + 3;
  localparam int INPUT_W = 2 + SMP_DATA_W + 1 + HDR_W + APB_W;
  localparam int MAX_BEATS = 65536;
  localparam int MAX_PRINT = 10;
  localparam int CONTROLS = 7;
  localparam int TRACES = 64;

  // inputs of one cycle
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   smp_valid;
  logic  [SMP_DATA_W-1:0] smp_data;
  logic                   llr_tready;
  logic                   hdr_valid;
  logic  [     TAG_W-1:0] hdr_tag;
  logic                   hdr_ok;
  logic  [           2:0] hdr_nss;
  logic  [           1:0] hdr_mod;
  logic  [     LEN_W-1:0] hdr_len;
  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic  [          11:0] apb_paddr;
  logic  [          31:0] apb_pwdata;
  logic  [           3:0] apb_pstrb;
  logic  [           2:0] apb_pprot;

  // outputs
  logic                   gain_lock;
  logic                   llr_tvalid;
  logic  [LLR_DATA_W-1:0] llr_tdata;
  logic  [LLR_USER_W-1:0] llr_tuser;
  logic                   llr_tlast;
  logic                   hdr_ready;
  logic  [          31:0] apb_prdata;
  logic                   apb_pready;
  logic                   apb_pslverr;
  logic                   irq;
  logic  [  CONTROLS-1:0] controls;

  // expected beats
  logic  [LLR_DATA_W-1:0] exp_data              [MAX_BEATS];
  logic  [LLR_USER_W-1:0] exp_user              [MAX_BEATS];
  logic                   exp_last              [MAX_BEATS];
  int                     n_expected = 0;
  int                     n_expected_blocks = 0;

  // results
  int                     n_beats = 0;
  int                     n_blocks = 0;
  int                     n_mismatch = 0;
  int                     n_extra = 0;
  int                     n_unknown = 0;
  int                     n_unknown_read = 0;
  int                     n_reads = 0;
  bit                     watchdog_fired = 0;
  bit                     released = 0;
  string                  failures = "";

  // unknowns between the units
  bit                     traced                [TRACES];
  int                     n_traced = 0;
  longint                 first_traced = -1;
  int                     trace_index;
  bank_hold_t             tb_hold;
  bank_hold_t             det_hold;

  always #(CLK_PERIOD / 2) clk = ~clk;

  oui_rx u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_smp_valid  (smp_valid),
      .i_smp_data   (smp_data),
      .o_gain_lock  (gain_lock),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (llr_tready),
      .o_llr_tdata  (llr_tdata),
      .o_llr_tuser  (llr_tuser),
      .o_llr_tlast  (llr_tlast),
      .i_hdr_valid  (hdr_valid),
      .o_hdr_ready  (hdr_ready),
      .i_hdr_tag    (hdr_tag),
      .i_hdr_ok     (hdr_ok),
      .i_hdr_nss    (hdr_nss),
      .i_hdr_mod    (hdr_mod),
      .i_hdr_len    (hdr_len),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  assign controls = {gain_lock, llr_tvalid, llr_tlast, hdr_ready, apb_pready, apb_pslverr, irq};

  // Append one reason to the verdict line. Icarus 13 returns an empty string
  // from a conditional operator on strings, so this must stay an if.
  task automatic add_failure(input string reason);
    if (failures == "") failures = reason;
    else failures = {failures, ", ", reason};
  endtask

  // Read a file's first line and check it names the fields in the recorder's order
  task automatic check_fields(input int fd, input string path, input string fields);
    string line;
    if ($fgets(line, fd) == 0 || line != {fields, "\n"}) begin
      $display("GATE REPLAY: FAIL (%0s does not start with the line %0s)", path, fields);
      $finish;
    end
  endtask

  // Load the expected beats, which the recorder took from the C model
  task automatic load_beats(input string path);
    int fd;
    string line;
    logic [LLR_DATA_W-1:0] data;
    logic [LLR_USER_W-1:0] user;
    logic last;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("GATE REPLAY: FAIL (no file %0s)", path);
      $finish;
    end
    check_fields(fd, path, "# o_llr_tdata[36] o_llr_tuser[26] o_llr_tlast");
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h %h", data, user, last) != 3 || n_expected == MAX_BEATS) begin
        $display("GATE REPLAY: FAIL (%0s line %0d unreadable: %0s)", path, n_expected + 2, line);
        $finish;
      end
      exp_data[n_expected] = data;
      exp_user[n_expected] = user;
      exp_last[n_expected] = last;
      n_expected++;
      if (last) n_expected_blocks++;
    end
    $fclose(fd);
  endtask

  // Read one count from the recorder's summary
  function automatic longint read_count(input string path, input string name);
    int fd;
    string key;
    longint value;
    read_count = -1;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fscanf(fd, "%s %d", key, value) == 2) if (key == name) read_count = value;
    $fclose(fd);
  endfunction

  // Compare one beat taken on the port with the next expected beat
  task automatic take_beat(input longint cycle);
    if (n_beats >= n_expected) begin
      n_extra++;
      if (n_extra <= MAX_PRINT)
        $display(
            "cycle %0d: beat %0d has no expected beat: tdata %h tuser %h tlast %b",
            cycle,
            n_beats,
            llr_tdata,
            llr_tuser,
            llr_tlast
        );
    end else if (llr_tdata !== exp_data[n_beats] || llr_tuser !== exp_user[n_beats] ||
                 llr_tlast !== exp_last[n_beats]) begin
      n_mismatch++;
      if (n_mismatch <= MAX_PRINT) begin
        $display("cycle %0d: beat %0d (block %0d) differs", cycle, n_beats, n_blocks);
        $display("  expected tdata %h tuser %h tlast %b", exp_data[n_beats], exp_user[n_beats],
                 exp_last[n_beats]);
        $display("  actual   tdata %h tuser %h tlast %b", llr_tdata, llr_tuser, llr_tlast);
        $fflush();
      end
    end
    n_beats++;
    if (llr_tlast === 1'b1) n_blocks++;
  endtask

  // Check the outputs of one cycle. Called after the inputs settle and before
  // the rising edge that registers them.
  task automatic check_cycle(input longint cycle);
    if (released && $isunknown(controls)) begin
      n_unknown++;
      if (n_unknown <= MAX_PRINT) begin
        $display("cycle %0d: controls %b (gain_lock tvalid tlast hdr_ready pready pslverr irq)",
                 cycle, controls);
        $fflush();
      end
    end
    if (rst_n !== 1'b1) return;
    if (llr_tvalid === 1'b1 && llr_tready) take_beat(cycle);
    // Test each signal alone here and in the trace, because Icarus returns 1 from $isunknown
    // of a concatenation even when every bit is known.
    if (apb_psel && apb_penable && !apb_pwrite && apb_pready === 1'b1) begin
      n_reads++;
      if ($isunknown(apb_pslverr) || $isunknown(apb_prdata)) begin
        n_unknown_read++;
        if (n_unknown_read <= MAX_PRINT)
          $display("cycle %0d: APB read of %03h returns %h", cycle, apb_paddr, apb_prdata);
      end
    end
  endtask

  assign tb_hold  = u_dut.u_fft.o_tb_hold;
  assign det_hold = u_dut.u_det.o_hold;

  // Report one net between the units the first time it is unknown while its
  // strobe is high, or its strobe is unknown. A level passes 1 as its strobe.
  task automatic trace_net(input longint cycle, input string name, input logic strobe,
                           input bit unknown);
    trace_index++;
    if (traced[trace_index]) return;
    if ($isunknown(strobe)) $display("cycle %0d: trace %0s, strobe unknown", cycle, name);
    else if (strobe && unknown) $display("cycle %0d: trace %0s, unknown at a strobe", cycle, name);
    else return;
    traced[trace_index] = 1;
    n_traced++;
    if (first_traced < 0) first_traced = cycle;
    $fflush();
  endtask

  // Trace the unit outputs of one cycle. The read data of the three stores is
  // left out, because its latency after the read enable differs by store.
  task automatic trace_units(input longint cycle);
    trace_index = -1;

    // oui_sync
    trace_net(cycle, "u_sync.o_in_valid: o_in_data o_in_idx", u_dut.u_sync.o_in_valid,
              ($isunknown(u_dut.u_sync.o_in_data) || $isunknown(u_dut.u_sync.o_in_idx)));
    trace_net(cycle, "u_sync.o_smp_err o_smp_clip", 1'b1,
              ($isunknown(u_dut.u_sync.o_smp_err) || $isunknown(u_dut.u_sync.o_smp_clip)));
    trace_net(cycle, "u_sync.o_nco_clear", u_dut.u_sync.o_nco_clear, 0);
    trace_net(cycle, "u_sync.o_nco_load: o_nco_freq", u_dut.u_sync.o_nco_load,
              $isunknown(u_dut.u_sync.o_nco_freq));
    trace_net(cycle, "u_sync.o_det_valid: o_info", u_dut.u_sync.o_det_valid,
              $isunknown(u_dut.u_sync.o_info));
    trace_net(cycle, "u_sync.o_tim_valid: o_info", u_dut.u_sync.o_tim_valid,
              $isunknown(u_dut.u_sync.o_info));
    trace_net(cycle, "u_sync.o_fine_valid: o_fine_angle o_info", u_dut.u_sync.o_fine_valid,
              ($isunknown(u_dut.u_sync.o_fine_angle) || $isunknown(u_dut.u_sync.o_info)));
    trace_net(cycle, "u_sync.o_fail_valid", u_dut.u_sync.o_fail_valid, 0);
    trace_net(cycle, "u_sync.o_restart_valid", u_dut.u_sync.o_restart_valid, 0);

    // oui_cfo
    trace_net(cycle, "u_cfo.o_rot_valid: o_rot_data o_rot_idx", u_dut.u_cfo.o_rot_valid,
              ($isunknown(u_dut.u_cfo.o_rot_data) || $isunknown(u_dut.u_cfo.o_rot_idx)));

    // oui_fft
    trace_net(cycle, "u_fft.o_desc_ready", u_dut.u_fft.o_desc_ready, 0);
    trace_net(cycle, "u_fft.o_tone_valid: o_tone", u_dut.u_fft.o_tone_valid,
              $isunknown(u_dut.u_fft.o_tone));
    trace_net(cycle, "u_fft.o_flush_valid: o_flush_desc", u_dut.u_fft.o_flush_valid,
              $isunknown(u_dut.u_fft.o_flush_desc));
    trace_net(cycle, "u_fft.o_tb_sym_valid: o_tb_sym_desc o_tb_sym_expo",
              u_dut.u_fft.o_tb_sym_valid,
              ($isunknown(u_dut.u_fft.o_tb_sym_desc) || $isunknown(u_dut.u_fft.o_tb_sym_expo)));
    trace_net(cycle, "u_fft.o_tb_drop", u_dut.u_fft.o_tb_drop, 0);
    trace_net(cycle, "u_fft.o_tb_hold", tb_hold.valid, $isunknown(tb_hold));

    // oui_chest
    trace_net(cycle, "u_chest.o_pass_valid: o_pass o_pass_mtf o_pass_expo o_pass_bw40 o_pass_smooth",
              u_dut.u_chest.o_pass_valid,
              ($isunknown(u_dut.u_chest.o_pass) || $isunknown(u_dut.u_chest.o_pass_mtf) ||
               $isunknown(u_dut.u_chest.o_pass_expo) || $isunknown(u_dut.u_chest.o_pass_bw40) ||
               $isunknown(u_dut.u_chest.o_pass_smooth)));
    trace_net(cycle, "u_chest.o_ready_cnt", 1'b1, $isunknown(u_dut.u_chest.o_ready_cnt));
    trace_net(cycle, "u_chest.o_sigma2_valid: o_sigma2 o_sigma2_expo o_sigma2_floor",
              u_dut.u_chest.o_sigma2_valid,
              ($isunknown(u_dut.u_chest.o_sigma2) || $isunknown(u_dut.u_chest.o_sigma2_expo) ||
               $isunknown(u_dut.u_chest.o_sigma2_floor)));
    trace_net(cycle, "u_chest.o_pil_valid: o_pil", u_dut.u_chest.o_pil_valid,
              $isunknown(u_dut.u_chest.o_pil));

    // oui_sqrd
    trace_net(cycle, "u_sqrd.o_h_rd_en: o_h_rd_tone", u_dut.u_sqrd.o_h_rd_en,
              $isunknown(u_dut.u_sqrd.o_h_rd_tone));
    trace_net(cycle, "u_sqrd.o_qr_ready[0]: o_qr_info[0]", u_dut.u_sqrd.o_qr_ready[0],
              $isunknown(u_dut.u_sqrd.o_qr_info[0+:$bits(qr_info_t)]));
    trace_net(cycle, "u_sqrd.o_qr_ready[1]: o_qr_info[1]", u_dut.u_sqrd.o_qr_ready[1],
              $isunknown(u_dut.u_sqrd.o_qr_info[$bits(qr_info_t)+:$bits(qr_info_t)]));
    trace_net(cycle, "u_sqrd.o_qr_done", u_dut.u_sqrd.o_qr_done, 0);

    // oui_trk
    trace_net(cycle, "u_trk.o_corr_valid: o_corr", u_dut.u_trk.o_corr_valid,
              $isunknown(u_dut.u_trk.o_corr));
    trace_net(cycle, "u_trk.o_trim_valid: o_trim_freq o_trim_idx", u_dut.u_trk.o_trim_valid,
              ($isunknown(u_dut.u_trk.o_trim_freq) || $isunknown(u_dut.u_trk.o_trim_idx)));
    trace_net(cycle, "u_trk.o_slip_valid: o_slip", u_dut.u_trk.o_slip_valid,
              $isunknown(u_dut.u_trk.o_slip));

    // oui_det
    trace_net(cycle, "u_det.o_tb_release", u_dut.u_det.o_tb_release, 0);
    trace_net(cycle, "u_det.o_tb_rd_en: o_tb_rd_bin", u_dut.u_det.o_tb_rd_en,
              $isunknown(u_dut.u_det.o_tb_rd_bin));
    trace_net(cycle, "u_det.o_qr_rd_en: o_qr_rd_bank o_qr_rd_tone", u_dut.u_det.o_qr_rd_en,
              ($isunknown(u_dut.u_det.o_qr_rd_bank) || $isunknown(u_dut.u_det.o_qr_rd_tone)));
    trace_net(cycle, "u_det.o_hold", det_hold.valid, $isunknown(det_hold));
    trace_net(cycle, "u_det.o_llr_valid: o_llr", u_dut.u_det.o_llr_valid,
              $isunknown(u_dut.u_det.o_llr));
    trace_net(cycle, "u_det.o_err_valid: o_err_energy", u_dut.u_det.o_err_valid,
              $isunknown(u_dut.u_det.o_err_energy));

    // oui_ctl
    trace_net(cycle, "u_ctl.o_cfg", 1'b1, $isunknown(u_dut.u_ctl.o_cfg));
    trace_net(cycle, "u_ctl.o_arm", u_dut.u_ctl.o_arm, 0);
    trace_net(cycle, "u_ctl.o_desc_valid: o_desc", u_dut.u_ctl.o_desc_valid,
              $isunknown(u_dut.u_ctl.o_desc));
    trace_net(cycle, "u_ctl.o_train_valid: o_train", u_dut.u_ctl.o_train_valid,
              $isunknown(u_dut.u_ctl.o_train));
    trace_net(cycle, "u_ctl.o_credit_ret", u_dut.u_ctl.o_credit_ret, 0);
  endtask

  initial begin
    string dir;
    string path;
    string line;
    int fd;
    longint cycles;
    longint recorded;
    longint release_cycle;
    longint max_cycles;
    longint progress;
    longint dump_from;
    longint dump_cycles;
    string dump_file;
    logic [INPUT_W-1:0] inputs;

    // find the recording and its counts
    if (!$value$plusargs("record=%s", dir)) dir = "record";
    recorded = read_count({dir, "/info.txt"}, "cycles");
    release_cycle = read_count({dir, "/info.txt"}, "release");
    if (recorded <= 0 || release_cycle < 0) begin
      $display("GATE REPLAY: FAIL (no counts in %0s/info.txt)", dir);
      $finish;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = recorded;
    if (!$value$plusargs("progress=%d", progress)) progress = 1000;
    if (!$value$plusargs("dump_from=%d", dump_from)) dump_from = -1;
    if (!$value$plusargs("dump_cycles=%d", dump_cycles)) dump_cycles = 2000;
    if (!$value$plusargs("dump_file=%s", dump_file)) dump_file = "replay.vcd";
    load_beats({dir, "/beats.hex"});
    $display("replay %0s: %0d cycles, reset released in cycle %0d, %0d beats in %0d blocks", dir,
             recorded, release_cycle, n_expected, n_expected_blocks);
    $display("watchdog at cycle %0d, progress every %0d cycles", max_cycles, progress);
    if (dump_from >= 0)
      $display("nets of u_dut to %0s for %0d cycles from cycle %0d", dump_file, dump_cycles,
               dump_from);

    // open the inputs
    path = {dir, "/inputs.hex"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("GATE REPLAY: FAIL (no file %0s)", path);
      $finish;
    end
    check_fields(fd, path, {
                 "# i_rst_n i_smp_valid i_smp_data[96] i_llr_tready i_hdr_valid i_hdr_tag[4] i_hdr_ok",
                 " i_hdr_nss[3] i_hdr_mod[2] i_hdr_len[12] i_apb_psel i_apb_penable i_apb_pwrite",
                 " i_apb_paddr[12] i_apb_pwdata[32] i_apb_pstrb[4] i_apb_pprot[3]"
                 });

    // Drive each cycle's inputs on the falling edge, as the recording testbench
    // did, and check the outputs 1 ps later, when the zero-delay cells have settled.
    cycles = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (cycles >= max_cycles) begin
        watchdog_fired = 1;
        break;
      end
      if ($sscanf(line, "%h", inputs) != 1) begin
        $display("GATE REPLAY: FAIL (%0s line %0d unreadable: %0s)", path, cycles + 2, line);
        $finish;
      end
      if (cycles > 0) @(negedge clk);
      {rst_n, smp_valid, smp_data, llr_tready, hdr_valid, hdr_tag, hdr_ok, hdr_nss, hdr_mod,
       hdr_len, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb,
       apb_pprot} = inputs;
      #1ps;

      // Dump only the top level of u_dut, which holds the nets between the units
      if (cycles == dump_from) begin
        $dumpfile(dump_file);
        $dumpvars(1, u_dut);
      end
      if (dump_from >= 0 && cycles == dump_from + dump_cycles) $dumpoff;

      // Check from the last reset cycle on, as the reset check does
      if (cycles == release_cycle - 1) released = 1;
      check_cycle(cycles);
      if (released) trace_units(cycles);
      cycles++;

      // Flush the log with each report, because a netlist run takes an hour or more
      if (cycles % progress == 0) begin
        $display("cycle %0d of %0d: %0d beats, %0d blocks, %0d differ, %0d unknown", cycles,
                 recorded, n_beats, n_blocks, n_mismatch, n_unknown);
        $fflush();
      end
    end
    $fclose(fd);
    @(posedge clk);

    // decide
    if (watchdog_fired) add_failure($sformatf("watchdog at cycle %0d", max_cycles));
    else if (cycles != recorded)
      add_failure($sformatf("%0d input cycles read, %0d recorded", cycles, recorded));
    if (n_mismatch > 0) add_failure($sformatf("%0d beats differ", n_mismatch));
    if (n_extra > 0) add_failure($sformatf("%0d extra beats", n_extra));
    if (n_beats < n_expected) add_failure($sformatf("%0d beats missing", n_expected - n_beats));
    if (n_blocks != n_expected_blocks)
      add_failure($sformatf("%0d blocks, %0d expected", n_blocks, n_expected_blocks));
    if (n_unknown > 0)
      add_failure($sformatf("%0d cycles with an unknown control output", n_unknown));
    if (n_unknown_read > 0) add_failure($sformatf("%0d APB reads unknown", n_unknown_read));
    if (n_expected == 0) add_failure("no expected beat");

    $display("replayed %0d cycles: %0d of %0d beats, %0d of %0d blocks, %0d differ, %0d APB reads",
             cycles, n_beats, n_expected, n_blocks, n_expected_blocks, n_mismatch, n_reads);
    if (n_traced == 0) $display("trace: no unknown between the units");
    else
      $display("trace: %0d of %0d nets between the units unknown, the first in cycle %0d",
               n_traced, trace_index + 1, first_traced);
    if (failures == "") $display("GATE REPLAY: PASS");
    else $display("GATE REPLAY: FAIL (%0s)", failures);
    $finish;
  end

endmodule
