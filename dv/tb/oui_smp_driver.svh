// Sample driver

class oui_smp_driver;

  virtual oui_smp_if vif;
  oui_tb_cfg         cfg;
  oui_model          model;
  oui_timeline       timeline;

  int                total           = 0;
  int                next            = 0;
  longint            next_cycle      = 0;
  longint            last_accept     = -1;
  longint            last_strobe     = -1;
  bit                running         = 0;

  int                n_accepted      = 0;
  int                n_in_reset      = 0;
  int                n_early         = 0;
  int                n_clipped       = 0;

  // packet ranges
  int                busy_first [$];
  int                busy_last  [$];

  function new(virtual oui_smp_if vif, oui_tb_cfg cfg, oui_timeline timeline);
    this.vif = vif;
    this.cfg = cfg;
    this.timeline = timeline;
    vif.valid = 1'b0;
    vif.data = '0;
  endfunction

  function void start(longint now);
    total = oui_dpi_scn_len();
    next = 0;
    next_cycle = now + 1 + oui_dpi_scn_gap_cycles(0);
    running = 1;
  endfunction

  // detect a clipped set
  function bit clipped(bit [95:0] smp);
    for (int k = 0; k < 2 * NUM_ANT; k++)
    if (smp[SMP_W*k+:SMP_W] == 12'h800 || smp[SMP_W*k+:SMP_W] == 12'h7ff) return 1;
    return 0;
  endfunction

  // check a set is in a packet
  function bit busy(int n);
    foreach (busy_first[i]) if (n >= busy_first[i] && n <= busy_last[i]) return 1;
    return 0;
  endfunction

  function bit done();
    return running && next >= total;
  endfunction

  // restart the set count
  function void reset_begins();
    last_accept = -1;
    n_clipped   = 0;
    timeline.clear();
  endfunction

  // move the next strobe
  function void strobe_at(longint cycle);
    next_cycle = cycle;
  endfunction

  function void tick(longint now, bit rst_n_next);
    longint cycle;
    bit [95:0] smp;
    cycle = now + 1;

    // Drive random data between strobes, because the DUT must ignore it.
    vif.valid = 1'b0;
    vif.data = {$urandom(), $urandom(), $urandom()};
    if (!running || next >= total) return;
    if (cycle < next_cycle) return;

    // play the next set
    oui_dpi_scn_sample(next, smp);
    vif.valid = 1'b1;
    vif.data  = smp;

    // accept or count the strobe
    if (rst_n_next && (last_accept < 0 || cycle - last_accept >= SMP_PERIOD)) begin
      last_accept = cycle;
      timeline.add(cycle, next);
      model.post_push(cycle, next, smp);
      n_accepted++;
      if (clipped(smp)) n_clipped++;
    end else if (!rst_n_next) begin
      n_in_reset++;
    end else begin
      n_early++;
    end

    // schedule the next set
    last_strobe = cycle;
    next++;
    if (next < total) next_cycle = cycle + oui_dpi_scn_gap_cycles(next);

    // bring strobes in early
    if (cfg.early_every > 0 && next < total && next % cfg.early_every == 0 && !busy(next))
      next_cycle = cycle + $urandom_range(SMP_PERIOD - 1, 1);
  endfunction

endclass
