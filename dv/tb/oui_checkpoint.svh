// Internal net checkpoint

class oui_rec;
  int     v     [$];
  longint cycle;
  int     smp;
endclass

class oui_checkpoint;

  string       name;
  rec_kind_e   kind;
  bit          enabled;
  bit          required;

  // event timing
  oui_timeline timeline;
  int          time_value       = -1;
  int          time_offset;
  int          time_cycles;
  int          n_late           = 0;
  oui_tb_cfg   cfg;

  // value labels and widths (0 skips)
  string       label       [$];
  int          width       [$];

  oui_rec      dut_q       [$];
  oui_rec      ref_q       [$];
  int          n_match          = 0;
  int          n_mismatch       = 0;
  oui_rec      last_ref;

  function new(string name, rec_kind_e kind, bit enabled, bit required, oui_tb_cfg cfg,
               string label[$], int width[$]);
    this.name = name;
    this.kind = kind;
    this.enabled = enabled;
    this.required = required;
    this.cfg = cfg;
    this.label = label;
    this.width = width;
  endfunction

  function void set_timing(oui_timeline timeline, int value, int offset, int cycles);
    this.timeline = timeline;
    time_value = value;
    time_offset = offset;
    time_cycles = cycles;
  endfunction

  // predict the event cycle
  function longint expected_cycle(oui_rec ref_rec);
    longint strobe;
    if (time_value < 0 || time_value >= ref_rec.v.size()) return -1;
    strobe =
        timeline.cycle_of(timeline.full_index((ref_rec.v[time_value] + time_offset) & 16'hffff));
    return (strobe < 0) ? -1 : strobe + time_cycles;
  endfunction

  function void put_dut(oui_rec rec);
    if (!enabled) return;
    dut_q.push_back(rec);
    compare();
  endfunction

  function void put_ref(oui_rec rec);
    if (!enabled) return;
    ref_q.push_back(rec);
    compare();
  endfunction

  function void flush();
    dut_q.delete();
    ref_q.delete();
  endfunction

  function string text(oui_rec rec);
    string result;
    result = "";
    foreach (label[i])
    if (width[i] > 0 && i < rec.v.size())
      result = {result, $sformatf(" %0s=%0d", label[i], rec.v[i])};
    return result;
  endfunction

  function void compare();
    while (dut_q.size() > 0 && ref_q.size() > 0) begin
      oui_rec dut;
      oui_rec ref_rec;
      string  diff;
      dut = dut_q.pop_front();
      ref_rec = ref_q.pop_front();
      last_ref = ref_rec;

      // compare the values
      diff = "";
      foreach (label[i]) begin
        longint mask;
        if (width[i] == 0) continue;
        mask = (longint'(1) << width[i]) - 1;
        if (i >= ref_rec.v.size()) begin
          diff = {diff, $sformatf(" %0s missing in the model record", label[i])};
          break;
        end
        if ((longint'(dut.v[i]) & mask) != (longint'(ref_rec.v[i]) & mask))
          diff = {diff, $sformatf(" %0s", label[i])};
      end

      // check the event cycle
      if (diff == "" && time_value >= 0) begin
        longint expected;
        expected = expected_cycle(ref_rec);
        if (expected != dut.cycle) begin
          n_late++;
          if (n_late <= 3)
            oui_log::error($sformatf(
                           "seed %0d checkpoint %0s record %0d: event at cycle %0d, expected %0d",
                           cfg.seed,
                           name,
                           n_match + n_mismatch,
                           dut.cycle,
                           expected
                           ));
        end
      end

      // count the record
      if (diff == "") begin
        n_match++;
      end else begin
        n_mismatch++;
        if (n_mismatch <= 3)
          oui_log::error($sformatf(
                         "seed %0d checkpoint %0s record %0d at cycle %0d differs in%0s\n    expected (model, set %0d)%0s\n    actual%0s",
                         cfg.seed,
                         name,
                         n_match + n_mismatch - 1,
                         dut.cycle,
                         diff,
                         ref_rec.smp,
                         text(
                             ref_rec
                         ),
                         text(
                             dut
                         )
                         ));
      end
    end
  endfunction

  function void final_check();
    if (!enabled) return;

    // report leftover records
    if (dut_q.size() > 0)
      oui_log::error($sformatf(
                     "checkpoint %0s: %0d DUT events with no model record, first at cycle %0d:%0s",
                     name,
                     dut_q.size(),
                     dut_q[0].cycle,
                     text(
                         dut_q[0]
                     )
                     ));
    if (ref_q.size() > 0)
      oui_log::error($sformatf(
                     "checkpoint %0s: %0d model records never seen on the net, first from set %0d:%0s",
                     name,
                     ref_q.size(),
                     ref_q[0].smp,
                     text(
                         ref_q[0]
                     )
                     ));

    // report the totals
    if (required && n_match + n_mismatch == 0)
      oui_log::error($sformatf("checkpoint %0s compared nothing", name));
    oui_log::info($sformatf(
                  "checkpoint %0s: %0d matched, %0d differ, %0d at the wrong cycle",
                  name,
                  n_match,
                  n_mismatch,
                  n_late
                  ));
  endfunction

endclass
