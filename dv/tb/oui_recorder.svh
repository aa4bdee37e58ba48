// Gate-level replay recorder

class oui_recorder;

  static oui_recorder active = null;

  // Keep this field order, most significant first. The replay testbench compares these lines
  // with its own before it reads a cycle.
  static function string input_fields();
    return {
      "# i_rst_n i_smp_valid i_smp_data[96] i_llr_tready i_hdr_valid i_hdr_tag[4] i_hdr_ok",
      " i_hdr_nss[3] i_hdr_mod[2] i_hdr_len[12] i_apb_psel i_apb_penable i_apb_pwrite",
      " i_apb_paddr[12] i_apb_pwdata[32] i_apb_pstrb[4] i_apb_pprot[3]"
    };
  endfunction

  static function string beat_fields();
    return "# o_llr_tdata[36] o_llr_tuser[26] o_llr_tlast";
  endfunction

  virtual oui_sys_if sys;
  virtual oui_smp_if smp_vif;
  virtual oui_llr_if llr_vif;
  virtual oui_hdr_if hdr_vif;
  virtual oui_apb_if apb_vif;

  string             dir;
  int                input_fd;
  int                beat_fd;
  bit                running       = 0;
  longint            n_cycles      = 0;
  int                n_beats       = 0;
  int                n_blocks      = 0;
  int                n_lost        = 0;
  longint            release_cycle = -1;

  function new(string dir, virtual oui_sys_if sys, virtual oui_smp_if smp_vif,
               virtual oui_llr_if llr_vif, virtual oui_hdr_if hdr_vif, virtual oui_apb_if apb_vif);
    this.dir = dir;
    this.sys = sys;
    this.smp_vif = smp_vif;
    this.llr_vif = llr_vif;
    this.hdr_vif = hdr_vif;
    this.apb_vif = apb_vif;

    // open the files
    input_fd = $fopen({dir, "/inputs.hex"}, "w");
    beat_fd = $fopen({dir, "/beats.hex"}, "w");
    if (input_fd == 0 || beat_fd == 0)
      oui_log::error($sformatf("recorder: cannot write to %0s", dir));
    else begin
      $fdisplay(input_fd, "%s", input_fields());
      $fdisplay(beat_fd, "%s", beat_fields());
    end
    oui_log::info($sformatf("recorder: inputs and expected beats to %0s", dir));
  endfunction

  // create on +record=<dir>
  static function void create(virtual oui_sys_if sys, virtual oui_smp_if smp_vif,
                              virtual oui_llr_if llr_vif, virtual oui_hdr_if hdr_vif,
                              virtual oui_apb_if apb_vif);
    string dir;
    if ($value$plusargs("record=%s", dir))
      active = new(dir, sys, smp_vif, llr_vif, hdr_vif, apb_vif);
  endfunction

  // Sample the ports on the rising edge. The drivers change them on the falling edge, so
  // these are the values the DUT registers.
  task run();
    running = 1;
    while (running) begin
      @(posedge sys.clk);
      if (!running || input_fd == 0) break;
      if (release_cycle < 0 && sys.rst_n) release_cycle = n_cycles;
      $fdisplay(input_fd, "%h", {sys.rst_n, smp_vif.valid, smp_vif.data, llr_vif.tready,
                                 hdr_vif.valid, hdr_vif.tag, hdr_vif.ok, hdr_vif.nss, hdr_vif.modu,
                                 hdr_vif.len, apb_vif.psel, apb_vif.penable, apb_vif.pwrite,
                                 apb_vif.paddr, apb_vif.pwdata, apb_vif.pstrb, apb_vif.pprot});
      n_cycles++;
    end
  endtask

  // write an expected beat
  function void put_beat(llr_beat_s beat);
    if (beat_fd == 0) return;
    $fdisplay(beat_fd, "%h %h %h", beat.data, beat.user, beat.last);
    n_beats++;
    if (beat.last) n_blocks++;
  endfunction

  // Refuse a recording that lost expected beats to a reset, because a replay cannot tell them
  // apart.
  function void flush();
    if (n_beats > 0) n_lost++;
  endfunction

  // close and check the recording
  function void close(int compared, int dropped);
    int info_fd;
    running = 0;
    if (input_fd == 0 || beat_fd == 0) return;
    $fclose(input_fd);
    $fclose(beat_fd);
    input_fd = 0;
    beat_fd  = 0;

    // check every beat was compared
    if (n_lost > 0)
      oui_log::error("recorder: a reset forgot expected beats, the recording cannot be replayed");
    if (dropped > 0 || compared != n_beats)
      oui_log::error($sformatf(
                     "recorder: %0d beats recorded, %0d compared, %0d blocks dropped",
                     n_beats,
                     compared,
                     dropped
                     ));

    // write the replay counts
    info_fd = $fopen({dir, "/info.txt"}, "w");
    $fdisplay(info_fd, "cycles %0d", n_cycles);
    $fdisplay(info_fd, "beats %0d", n_beats);
    $fdisplay(info_fd, "blocks %0d", n_blocks);
    $fdisplay(info_fd, "release %0d", release_cycle);
    $fclose(info_fd);
    oui_log::info($sformatf(
                  "recorder: %0d cycles, reset released in cycle %0d, %0d beats in %0d blocks",
                  n_cycles,
                  release_cycle,
                  n_beats,
                  n_blocks
                  ));
  endfunction

endclass
