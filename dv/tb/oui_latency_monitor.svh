// Symbol latency monitor

class oui_latency_monitor;

  localparam int LIMIT = 1200;

  oui_tb_cfg   cfg;
  oui_timeline timeline;

  // last sample by block key
  longint      last_smp[int];

  int          n_measured     = 0;
  int          n_over         = 0;
  int          n_early        = 0;
  longint      max_latency    = -1;
  string       max_at         = "";

  function new(oui_tb_cfg cfg, oui_timeline timeline);
    this.cfg = cfg;
    this.timeline = timeline;
  endfunction

  // Add WIN_BACKOFF to the last window sample, because the symbol ends that many sets later.
  function void add_symbol(int tag, int hdr, int idx, int last_win);
    last_smp[make_key(tag, hdr, idx)] = timeline.full_index(last_win + WIN_BACKOFF);
  endfunction

  function void flush();
    last_smp.delete();
  endfunction

  function void put_actual(llr_beat_s beat);
    int key;
    longint strobe;
    longint latency;
    if (!beat.last) return;

    // find the symbol's last sample
    key = beat_key(beat.user);
    if (!last_smp.exists(key)) begin
      oui_log::error($sformatf(
                     "latency: block %0s ended with no symbol record from the model", key_name(key)
                     ));
      return;
    end
    strobe = timeline.cycle_of(last_smp[key]);
    last_smp.delete(key);
    if (strobe < 0) begin
      n_early++;
      n_measured++;
      return;
    end

    // measure and check the latency
    latency = beat.cycle - strobe;
    n_measured++;
    if (latency > max_latency) begin
      max_latency = latency;
      max_at = key_name(key);
    end
    if (cfg.check_latency && latency > LIMIT) begin
      n_over++;
      oui_log::error($sformatf(
                     "seed %0d %0s: last LLR %0d cycles after the last sample, limit %0d",
                     cfg.seed,
                     key_name(
                         key
                     ),
                     latency,
                     LIMIT
                     ));
    end
  endfunction

  function void report();
    if (n_measured == 0) begin
      oui_log::error("latency: no symbol measured");
      return;
    end
    oui_log::info($sformatf(
                  "latency: %0d symbols (%0d done before their last sample), maximum %0d cycles (%0s), limit %0d %0s",
                  n_measured,
                  n_early,
                  max_latency,
                  max_at,
                  LIMIT,
                  cfg.check_latency ? "checked" : "not checked under backpressure"
                  ));
  endfunction

endclass
