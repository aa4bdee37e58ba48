// LLR scoreboard

class oui_scoreboard;

  oui_tb_cfg cfg;

  llr_beat_s exp_q           [$];
  llr_beat_s act_q           [$];
  bit        in_block             = 0;
  bit        exp_block_open       = 0;

  // packet numbers by tag
  int        pkt_of_tag[int];
  int        pkt_count            = 0;

  // results
  int        n_beats              = 0;
  int        n_blocks             = 0;
  int        n_hdr_blocks         = 0;
  int        n_dropped            = 0;
  int        n_mismatch           = 0;
  int        n_unexpected         = 0;
  int        dropped_keys    [$];

  // compared LLR values by range
  int        n_llr_zero           = 0;
  int        n_llr_mid            = 0;
  int        n_llr_sat            = 0;

  function new(oui_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void put_expected(llr_beat_s beat);
    int key;
    key = beat_key(beat.user);

    // number a new packet
    if (!exp_block_open && key_hdr(key) && key_sym(key) == 0) begin
      pkt_of_tag[key_tag(key)] = pkt_count;
      pkt_count++;
    end
    exp_block_open = !beat.last;
    exp_q.push_back(beat);
    if (oui_recorder::active != null) oui_recorder::active.put_beat(beat);
    compare();
  endfunction

  function void put_actual(llr_beat_s beat);
    act_q.push_back(beat);
    compare();
  endfunction

  // forget everything in flight
  function void flush();
    if (oui_recorder::active != null) oui_recorder::active.flush();
    exp_q.delete();
    act_q.delete();
    in_block = 0;
    exp_block_open = 0;
  endfunction

  function int packet_of(int key);
    if (pkt_of_tag.exists(key_tag(key))) return pkt_of_tag[key_tag(key)];
    return -1;
  endfunction

  // find an expected block
  function int find_block(int key);
    bit start;
    start = 1;
    foreach (exp_q[i]) begin
      if (start && beat_key(exp_q[i].user) == key) return i;
      start = exp_q[i].last;
    end
    return -1;
  endfunction

  // drop skipped blocks
  function void skip_blocks(int n);
    for (int i = 0; i < n; i++) begin
      llr_beat_s beat;
      beat = exp_q.pop_front();
      if (beat.last) begin
        int key;
        key = beat_key(beat.user);
        n_dropped++;
        dropped_keys.push_back(key);
        if (!cfg.allow_drop)
          oui_log::error(
              $sformatf(
              "seed %0d packet %0d %0s: LLR block missing", cfg.seed, packet_of(key), key_name(key)
              ));
        else
          oui_log::info($sformatf("packet %0d %0s: block dropped", packet_of(key), key_name(key)));
      end
    end
  endfunction

  function void report_mismatch(llr_beat_s expected, llr_beat_s actual, string what);
    int key;
    key = beat_key(expected.user);
    n_mismatch++;
    oui_log::error($sformatf(
                   "seed %0d packet %0d %0s tone %0d stream %0d: %0s at cycle %0d\n    expected %0s\n    actual   %0s",
                   cfg.seed,
                   packet_of(
                       key
                   ),
                   key_name(
                       key
                   ),
                   user_tone(
                       expected.user
                   ),
                   user_stream(
                       expected.user
                   ),
                   what,
                   actual.cycle,
                   beat_text(
                       expected
                   ),
                   beat_text(
                       actual
                   )
                   ));
  endfunction

  function void compare();
    while (act_q.size() > 0 && exp_q.size() > 0) begin
      llr_beat_s actual;
      llr_beat_s expected;
      actual = act_q[0];

      // align a new block
      if (!in_block) begin
        int at;
        at = find_block(beat_key(actual.user));
        if (at < 0) begin
          n_unexpected++;
          report_mismatch(exp_q[0], actual, "block the model does not have");
        end else if (at > 0) begin
          skip_blocks(at);
        end
        in_block = 1;
      end

      // take one beat
      expected = exp_q.pop_front();
      void'(act_q.pop_front());
      n_beats++;

      // count the LLR ranges
      for (int k = 0; k < LLR_PER_BEAT; k++) begin
        logic signed [LLR_W-1:0] llr;
        llr = actual.data[LLR_W*k+:LLR_W];
        if (llr == 0) n_llr_zero++;
        else if (llr == 31 || llr == -31) n_llr_sat++;
        else n_llr_mid++;
      end

      // check the beat
      if (expected.data !== actual.data || expected.user !== actual.user ||
          expected.last !== actual.last)
        report_mismatch(expected, actual, "beat differs");

      // Close the block. An early TLAST skips the rest of the expected block.
      if (actual.last || expected.last) begin
        if (actual.last && !expected.last)
          while (exp_q.size() > 0 && !exp_q[0].last) void'(exp_q.pop_front());
        if (actual.last && !expected.last && exp_q.size() > 0) void'(exp_q.pop_front());
        n_blocks++;
        if (key_hdr(beat_key(expected.user))) n_hdr_blocks++;
        in_block = 0;
      end
    end
  endfunction

  // count pending blocks
  function int pending_blocks();
    int n;
    n = 0;
    foreach (exp_q[i]) if (exp_q[i].last) n++;
    return n;
  endfunction

  // check nothing is left over
  function void final_check();
    if (act_q.size() > 0)
      oui_log::error($sformatf(
                     "seed %0d: %0d DUT beats with no expected beat, first %0s",
                     cfg.seed,
                     act_q.size(),
                     beat_text(
                         act_q[0]
                     )
                     ));
    if (in_block) oui_log::error($sformatf("seed %0d: last DUT block has no TLAST", cfg.seed));
    if (exp_q.size() > 0) begin
      int first_key;
      first_key = beat_key(exp_q[0].user);
      skip_blocks(exp_q.size());
      oui_log::info($sformatf(
                    "expected blocks never seen, from packet %0d %0s",
                    packet_of(
                        first_key
                    ),
                    key_name(
                        first_key
                    )
                    ));
    end

    // report the totals
    oui_log::info($sformatf(
                  "scoreboard: %0d packets, %0d blocks (%0d header), %0d beats compared, %0d mismatches, %0d dropped",
                  pkt_count,
                  n_blocks,
                  n_hdr_blocks,
                  n_beats,
                  n_mismatch,
                  n_dropped
                  ));
    oui_log::info($sformatf(
                  "LLR values compared: %0d zero, %0d inside the range, %0d saturated",
                  n_llr_zero,
                  n_llr_mid,
                  n_llr_sat
                  ));
    if (n_beats == 0) oui_log::error("scoreboard compared no beat");
  endfunction

endclass
