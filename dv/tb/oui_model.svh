// Lockstep reference model

class oui_model;

  // Ops of one cycle apply in this order. The context copy at o_det_valid comes before the
  // writes of its own cycle, because a write takes effect at the edge that ends its access.
  typedef enum int {
    OP_RESET   = 0,
    OP_DET     = 1,
    OP_CFG     = 2,
    OP_HDR     = 3,
    OP_PUSH    = 4,
    OP_TIMEOUT = 5
  } op_e;

  // Count one cycle to o_in_valid and 20 more to o_det_valid.
  localparam int DET_VALID_CYCLES = 1 + 20;

  typedef struct {
    longint    cycle;
    op_e       op;
    int        arg[11];
    bit [95:0] smp;
  } event_s;

  oui_tb_cfg          cfg;
  oui_scoreboard      sb;
  oui_latency_monitor lat;
  oui_hdr_agent       hdr;
  oui_timeline        timeline;
  oui_checkpoint      chk         [rec_kind_e];

  event_s             event_q     [         $];

  // record kinds no check reads
  int                 unused_kinds[         $]  = '{5, 17, 18, 19, 25, 26, 27, 28};
  int                 n_pushed                  = 0;
  int                 n_beats                   = 0;
  int                 n_pkt_end   [         6];

  // first end of each planned packet, by its cause and stream set
  int                 end_cause   [       int];
  longint             end_set     [       int];
  bit                 timed_tag   [       int];

  function new(oui_tb_cfg cfg, oui_scoreboard sb, oui_latency_monitor lat, oui_hdr_agent hdr);
    this.cfg = cfg;
    this.sb  = sb;
    this.lat = lat;
    this.hdr = hdr;
  endfunction

  // queue by cycle, then op
  function void post(event_s entry);
    int at;
    at = event_q.size();
    while (at > 0 && (event_q[at-1].cycle > entry.cycle ||
                      event_q[at-1].cycle == entry.cycle && event_q[at-1].op > entry.op))
    at--;
    event_q.insert(at, entry);
  endfunction

  function void post_reset(longint cycle);
    event_s entry;
    entry.cycle = cycle;
    entry.op = OP_RESET;
    post(entry);
  endfunction

  function void post_cfg(longint cycle, int value[11]);
    event_s entry;
    entry.cycle = cycle;
    entry.op = OP_CFG;
    entry.arg = value;
    post(entry);
  endfunction

  function void post_hdr(longint cycle, int tag, int ok, int nss, int modu, int len,
                         bit with_strobe, int id = -1);
    event_s entry;
    entry.cycle = cycle;
    entry.op = OP_HDR;
    entry.arg[0] = tag;
    entry.arg[1] = ok;
    entry.arg[2] = nss;
    entry.arg[3] = modu;
    entry.arg[4] = len;
    entry.arg[5] = with_strobe;
    entry.arg[6] = id;
    post(entry);
  endfunction

  function void post_push(longint cycle, int stream_n, bit [95:0] smp);
    event_s entry;
    entry.cycle = cycle;
    entry.op = OP_PUSH;
    entry.arg[0] = stream_n;
    entry.smp = smp;
    post(entry);
  endfunction

  function void post_timeout(longint cycle);
    event_s entry;
    entry.cycle = cycle;
    entry.op = OP_TIMEOUT;
    post(entry);
  endfunction

  // copy the context at detection
  function void post_det(int det_smp);
    event_s entry;
    longint strobe;
    strobe = timeline.cycle_of(timeline.full_index(det_smp));
    if (strobe < 0) begin
      oui_log::error($sformatf("model: detection on set %0d has no strobe cycle", det_smp));
      return;
    end
    entry.cycle = strobe + DET_VALID_CYCLES;
    entry.op = OP_DET;
    entry.arg[0] = det_smp;
    post(entry);
  endfunction

  // apply due events
  function void tick(longint now);
    while (event_q.size() > 0 && event_q[0].cycle <= now) begin
      event_s entry;
      entry = event_q.pop_front();
      apply(entry);
      collect();
    end
  endfunction

  function void apply(event_s entry);
    case (entry.op)
      OP_RESET: begin
        oui_dpi_rx_reset(MAX_STREAMS, int'(BW40_EN));
        foreach (unused_kinds[i]) oui_dpi_rx_keep(unused_kinds[i], 0);
        sb.flush();
        lat.flush();
        hdr.flush();
        timed_tag.delete();
        foreach (chk[kind]) chk[kind].flush();
        oui_log::debug($sformatf("model: reset at cycle %0d", entry.cycle));
      end
      OP_DET: begin
        int copied;
        copied = oui_dpi_rx_det_edge(entry.arg[0]);
        if (copied < 0)
          oui_log::error($sformatf(
                         "model: o_det_valid of set %0d at cycle %0d finds another detection",
                         entry.arg[0],
                         entry.cycle
                         ));
        else
          oui_log::debug($sformatf(
                         "model: context of set %0d %0s at cycle %0d",
                         entry.arg[0],
                         copied > 0 ? "copied" : "not awaited",
                         entry.cycle
                         ));
      end
      OP_CFG: begin
        oui_dpi_rx_cfg(entry.arg[0], entry.arg[1], entry.arg[2], entry.arg[3], entry.arg[4],
                       entry.arg[5], entry.arg[6], entry.arg[7], entry.arg[8], entry.arg[9],
                       entry.arg[10]);
      end
      OP_HDR: begin
        int outcome;
        // Apply a transfer in a strobe cycle after that set's search and before its descriptors.
        if (entry.arg[5] != 0)
          outcome = oui_dpi_rx_hdr_strobe(entry.arg[0], entry.arg[1], entry.arg[2], entry.arg[3],
                                          entry.arg[4]);
        else
          outcome = oui_dpi_rx_hdr(entry.arg[0], entry.arg[1], entry.arg[2], entry.arg[3],
                                   entry.arg[4]);
        hdr.record_outcome(outcome, entry.arg[6]);
        oui_log::info($sformatf("model: header tag %0d outcome %0d", entry.arg[0], outcome));
      end
      OP_PUSH: begin
        oui_dpi_rx_push(entry.arg[0], entry.smp);
        n_pushed++;
      end
      default: begin
        oui_dpi_rx_hdr_timeout();
      end
    endcase
  endfunction

  function oui_rec pop_rec(rec_kind_e kind);
    oui_rec rec;
    int smp;
    int n;
    if (oui_dpi_rx_rec(int'(kind), smp, n) == 0) return null;
    rec = new;
    rec.smp = smp;
    for (int j = 0; j < n; j++) rec.v.push_back(oui_dpi_rx_rec_val(j));
    return rec;
  endfunction

  // Take an end only for a tag timed since its last end, because a false alarm reuses a tag
  // whose planned packet is long gone.
  function void note_end(oui_rec rec);
    int pkt;
    if (!timed_tag.exists(rec.v[0])) return;
    timed_tag.delete(rec.v[0]);
    pkt = hdr.packet_of_tag(rec.v[0]);
    if (pkt < 0 || end_cause.exists(pkt)) return;
    end_cause[pkt] = rec.v[1];
    end_set[pkt] = timeline.stream_of(timeline.full_index(rec.smp));
  endfunction

  function void collect();
    bit [35:0] data;
    bit [25:0] user;
    bit last;
    oui_rec rec;

    // queue the expected beats
    while (oui_dpi_rx_beat(
        data, user, last
    ) != 0) begin
      llr_beat_s beat;
      beat.data  = data;
      beat.user  = user;
      beat.last  = last;
      beat.cycle = -1;
      n_beats++;
      sb.put_expected(beat);
    end

    // pass the issued symbols
    for (rec = pop_rec(REC_SYM); rec != null; rec = pop_rec(REC_SYM)) begin
      if (rec.v.size() < 4) begin
        oui_log::error("model: SYM record with fewer than four values");
        continue;
      end
      lat.add_symbol(rec.v[0], rec.v[1], rec.v[2], rec.v[3]);
      hdr.add_symbol(rec.v[0], rec.v[1], rec.v[2], rec.v[3]);
    end

    // count packet ends
    for (rec = pop_rec(REC_PKT); rec != null; rec = pop_rec(REC_PKT)) begin
      if (rec.v.size() < 2) begin
        oui_log::error("model: PKT record with fewer than two values");
        continue;
      end
      hdr.packet_end(rec.v[0]);
      if (rec.v[1] >= 0 && rec.v[1] < 6) n_pkt_end[rec.v[1]]++;
      note_end(rec);
      oui_log::info($sformatf(
                    "model: packet tag %0d ends at set %0d, cause %0d", rec.v[0], rec.smp, rec.v[1]
                    ));
    end

    // pass records to the checkpoints
    foreach (chk[kind])
    for (rec = pop_rec(kind); rec != null; rec = pop_rec(kind)) begin
      if (kind inside {REC_DET, REC_TIM, REC_FAIL} && rec.v.size() >= 6)
        oui_log::info($sformatf(
                      "model: %0s at set %0d (p0 %0d, value %0d)",
                      kind == REC_DET ? "detection" : kind == REC_TIM ? "fine timing" :
                                  "false alarm",
                      rec.smp,
                      rec.v[0],
                      rec.v[5]
                      ));
      if (kind == REC_DET && rec.v.size() >= 6) post_det(rec.v[5]);
      if (kind == REC_DESC && rec.v.size() >= 9) begin
        hdr.add_desc(rec.v[0], rec.v[6], rec.v[7], rec.v[8]);
        if (rec.v[6] == int'(SYM_LTF) && rec.v[7] == 0) timed_tag[rec.v[0]] = 1;
      end
      chk[kind].put_ref(rec);
    end
  endfunction

endclass
