// Header return agent

typedef class oui_model;

class oui_hdr_agent;

  localparam int DEADLINE_SMP = MTF_START + MTF_LEN - 1;

  // Match a timed packet to the nearest plan within one header symbol of sample 0, because
  // timing under interference can land tens of sets early and still decode the header.
  localparam int P0_TOLERANCE = HDR_LEN;

  // packet return plan
  typedef struct {
    hdr_timing_e timing;
    int          delay;
    bit          bad;
    bit          may_fail;
    longint      p0;
  } plan_s;

  // return awaiting its outcome
  typedef struct {
    int tag;
    int pkt;
    int nss;
    int modu;
    int len;
  } posted_s;

  // return waiting to be driven
  typedef struct {
    int     tag;
    int     ok;
    int     nss;
    int     modu;
    int     len;
    bit     stray;
    bit     at_deadline;
    bit     on_strobe;
    int     offset;
    longint at;
  } ret_s;

  virtual oui_hdr_if          vif;
  virtual oui_probe_if        probe;
  oui_tb_cfg                  cfg;
  oui_model                   model;
  oui_timeline                timeline;

  // return plans by packet
  plan_s                      plan[int];

  // timed packet of each tag
  int                         tag_pkt[int];

  // defaults for unplanned tags
  hdr_timing_e                default_timing          = HDR_AFTER;
  int                         default_delay           = 40;

  // header being combined
  int                         current_tag             = -1;
  int                         current_bits            = 0;
  int                         combined          [32];
  int                         hdr_beats         [ 2];

  // per tag state
  longint                     deadline_smp[int];
  longint                     deadline[int];
  longint                     last_beat[int];
  bit                         answered[int];
  bit                         ended[int];
  ret_s                       ret_q             [ $];
  posted_s                    posted[int];
  int                         n_posted                = 0;
  longint                     gain_deadline     [ $];
  longint                     gain_release_by         = -1;

  // results
  int                         n_decoded               = 0;
  int                         n_crc_fail              = 0;
  int                         n_on_time               = 0;
  int                         n_late                  = 0;
  int                         n_discard               = 0;
  int                         n_timeout               = 0;
  int                         n_lost                  = 0;
  int                         n_unplanned             = 0;
  int                         n_checked               = 0;
  int                         n_accept_unplanned      = 0;
  int                         n_outcome         [ 4];
  longint                     min_budget              = -1;
  bit                  [31:0] decoded_info[int];

  // planned packets whose return came too late, or whose header symbol 0 was dropped
  bit                         late_return[int];
  bit                         hdr_dropped[int];

  function new(virtual oui_hdr_if vif, virtual oui_probe_if probe, oui_tb_cfg cfg,
               oui_timeline timeline);
    this.vif = vif;
    this.probe = probe;
    this.cfg = cfg;
    this.timeline = timeline;
    vif.valid = 1'b0;
  endfunction

  // forget every tag
  function void flush();
    n_discard    = 0;
    current_tag  = -1;
    current_bits = 0;
    deadline_smp.delete();
    deadline.delete();
    last_beat.delete();
    answered.delete();
    ended.delete();
    ret_q.delete();
    tag_pkt.delete();
    gain_deadline.delete();
    gain_release_by = -1;
  endfunction

  function void add_plan(int pkt, longint p0, hdr_timing_e timing, int delay, bit bad,
                         bit may_fail);
    plan[pkt] = '{timing, delay, bad, may_fail, p0};
  endfunction

  // find the nearest planned packet
  function int packet_at(longint p0);
    int     best;
    longint best_distance;
    best = -1;
    best_distance = 0;
    foreach (plan[i]) begin
      longint distance;
      distance = p0 - plan[i].p0;
      if (distance < 0) distance = -distance;
      if (plan[i].p0 < 0 || distance > P0_TOLERANCE) continue;
      if (best < 0 || distance < best_distance) begin
        best = i;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  // find the packet of a tag
  function int packet_of_tag(int tag);
    return tag_pkt.exists(tag) ? tag_pkt[tag] : -1;
  endfunction

  // match the tag at LTF 0
  function void add_desc(int tag, int kind, int idx, int win);
    longint p0;
    string  text;
    if (kind != int'(SYM_LTF) || idx != 0) return;
    p0 = timeline.stream_of(timeline.full_index(win)) + WIN_BACKOFF;
    tag_pkt[tag] = packet_at(p0);

    // log the match
    text = "no planned packet";
    if (tag_pkt[tag] >= 0)
      text = $sformatf(
          "packet %0d, %0d sets from its plan", tag_pkt[tag], p0 - plan[tag_pkt[tag]].p0
      );
    oui_log::info(
        $sformatf(
        "header agent: tag %0d timed with packet sample 0 at stream set %0d, %0s", tag, p0, text));
  endfunction

  // follow the header symbols
  function void add_symbol(int tag, int hdr, int idx, int last_win);
    if (!hdr) return;

    // clear the tag state
    if (idx == 0) begin
      deadline_smp.delete(tag);
      deadline.delete(tag);
      answered.delete(tag);
      ended.delete(tag);
      last_beat.delete(tag);
    end

    // fix the deadline sample
    if (idx == 1)
      deadline_smp[tag] = timeline.full_index(
          last_win + WIN_BACKOFF + DEADLINE_SMP - (HDR_START + 2 * HDR_LEN - 1)
      );
  endfunction

  // queue a stray return
  function void stray_return(longint at);
    ret_s ret;
    ret.tag = $urandom_range(15);
    ret.ok = 1;
    ret.nss = 1;
    ret.modu = 0;
    ret.len = 1;
    ret.stray = 1;
    ret.on_strobe = 0;
    ret.at_deadline = 0;
    ret.offset = 0;
    ret.at = at;
    ret_q.push_back(ret);
  endfunction

  function void packet_end(int tag);
    ended[tag] = 1;
  endfunction

  // combine the header LLRs
  function void put_actual(llr_beat_s beat);
    int key;
    int symbol;
    int bit_index;
    logic signed [LLR_W-1:0] llr;
    key = beat_key(beat.user);
    if (!key_hdr(key)) return;
    symbol = key_sym(key);

    // start a new header
    if (symbol == 0 && current_bits == 0 || symbol == 0 && key_tag(key) != current_tag) begin
      current_tag  = key_tag(key);
      current_bits = 0;
      hdr_beats[0] = 0;
      hdr_beats[1] = 0;
      foreach (combined[i]) combined[i] = 0;
    end

    // Skip a header whose symbol 0 the tone buffer dropped, because it cannot be decoded.
    // It gets no return and the packet times out.
    if (symbol == 1 && (key_tag(key) != current_tag || hdr_beats[0] == 0)) begin
      if (beat.last) begin
        oui_log::info($sformatf("header agent: %0s without symbol 0, not decoded", key_name(key)));
        if (packet_of_tag(key_tag(key)) >= 0) hdr_dropped[packet_of_tag(key_tag(key))] = 1;
      end
      current_tag  = -1;
      current_bits = 0;
      return;
    end

    // reject any other beat
    if (key_tag(key) != current_tag || symbol > 1) begin
      oui_log::error($sformatf("header agent: unexpected header beat %0s", key_name(key)));
      return;
    end

    // combine the repetitions after descrambling
    bit_index = current_bits;
    llr = beat.data[LLR_W-1:0];
    combined[bit_index%32] += pn_bit(bit_index) ? -int'(llr) : int'(llr);
    current_bits++;
    hdr_beats[symbol]++;

    // decode after the last beat
    if (beat.last && symbol == 1) begin
      last_beat[current_tag] = beat.cycle;
      decode(beat.cycle);
    end
  endfunction

  function bit [7:0] crc8(bit [23:0] bits);
    bit [7:0] crc;
    crc = 8'd0;
    for (int i = 0; i < 24; i++) begin
      bit feedback;
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  // decode and plan the return
  function void decode(longint now);
    bit          [31:0] info;
    ret_s               ret;
    hdr_timing_e        timing;
    int                 delay;
    bit                 may_fail;
    int                 pkt;

    // slice and check the header
    foreach (combined[i]) info[i] = combined[i] > 0;
    ret.tag  = current_tag;
    ret.ok   = (info[31:24] == crc8(info[23:0]));
    ret.nss  = int'(info[1:0]) + 1;
    ret.modu = int'(info[3:2]);
    ret.len  = int'(info[15:4]);
    n_decoded++;
    if (!ret.ok) n_crc_fail++;
    pkt = packet_of_tag(current_tag);
    if (pkt >= 0) decoded_info[pkt] = info;
    oui_log::info($sformatf(
                  "header tag %0d (packet %0d) decoded from %0d+%0d LLRs: info %08h ok %0d nss %0d mod %0d len %0d",
                  current_tag,
                  pkt,
                  hdr_beats[0],
                  hdr_beats[1],
                  info,
                  ret.ok,
                  ret.nss,
                  ret.modu,
                  ret.len
                  ));

    // Take the plan of the timed packet, so that a packet without a header moves no other plan.
    may_fail = 0;
    timing = default_timing;
    delay = default_delay;
    if (pkt >= 0 && plan.exists(pkt)) begin
      timing = plan[pkt].timing;
      delay  = plan[pkt].delay;
      if (plan[pkt].bad) ret.ok = 0;
      may_fail = plan[pkt].may_fail;
    end else begin
      n_unplanned++;
      oui_log::info($sformatf(
                    "header agent: tag %0d belongs to no planned packet, returned %0d cycles on",
                    current_tag,
                    delay
                    ));
    end
    if (!ret.ok && may_fail) n_lost++;

    // queue the return
    ret.stray = 0;
    ret.at_deadline = (timing == HDR_DEADLINE || timing == HDR_LATE);
    ret.offset = (timing == HDR_LATE) ? 1 : 0;
    ret.on_strobe = (timing == HDR_STROBE);
    ret.at = ret.at_deadline ? -1 : now + ((delay < 1) ? 1 : delay);
    if (timing != HDR_NEVER) ret_q.push_back(ret);
    current_tag  = -1;
    current_bits = 0;
  endfunction

  function void tick(longint now);
    longint next;
    next = now + 1;

    // drive random fields while idle
    vif.valid = 1'b0;
    vif.tag = 4'($urandom());
    vif.ok = 1'($urandom());
    vif.nss = 3'($urandom());
    vif.modu = 2'($urandom());
    vif.len = 12'($urandom());

    // resolve deadlines from their strobes
    foreach (deadline_smp[tag]) begin
      if (!deadline.exists(tag)) begin
        longint strobe;
        strobe = timeline.cycle_of(deadline_smp[tag]);
        if (strobe >= 0) begin
          deadline[tag] = strobe + HDR_DEADLINE_CYCLES;

          // measure the decoder budget
          if (last_beat.exists(tag) && cfg.bp == BP_NONE) begin
            longint budget;
            budget = deadline[tag] - last_beat[tag];
            if (min_budget < 0 || budget < min_budget) min_budget = budget;
          end
        end
      end
    end

    // place the deadline returns
    foreach (ret_q[i]) begin
      if (ret_q[i].at_deadline && ret_q[i].at < 0 && deadline.exists(ret_q[i].tag))
        ret_q[i].at = deadline[ret_q[i].tag] + ret_q[i].offset;
    end

    // drive the next return
    for (int i = 0; i < ret_q.size(); i++) begin
      ret_s ret;
      bit   on_time;
      bit   with_strobe;
      ret = ret_q[i];
      if (ret.at < 0) continue;

      // drop a missed return
      if (ret.at < next && !ret.on_strobe) begin
        oui_log::error($sformatf(
                       "header agent: return for tag %0d missed its cycle %0d", ret.tag, ret.at));
        ret_q.delete(i);
        i--;
        continue;
      end

      // hold strobe returns
      with_strobe = timeline.count() > 0 && timeline.cycle_of(timeline.count() - 1) == next;
      if (ret.at > next || ret.at < next && !ret.on_strobe) continue;
      if (ret.on_strobe && !with_strobe) continue;

      // drive the return
      vif.valid = 1'b1;
      vif.tag = 4'(ret.tag);
      vif.ok = 1'(ret.ok);
      vif.nss = 3'(ret.nss);
      vif.modu = 2'(ret.modu);
      vif.len = 12'(ret.len);

      // post or discard the return
      on_time = !ret.stray && (!deadline.exists(ret.tag) || next <= deadline[ret.tag]);
      if (on_time && !answered.exists(ret.tag) && !ended.exists(ret.tag)) begin
        answered[ret.tag] = 1;
        n_on_time++;
        posted[n_posted] = '{ret.tag, packet_of_tag(ret.tag), ret.nss, ret.modu, ret.len};
        model.post_hdr(next, ret.tag, ret.ok, ret.nss, ret.modu, ret.len, with_strobe, n_posted);
        n_posted++;
        if (!ret.ok) gain_deadline.push_back(next);
      end else begin
        n_late++;
        n_discard++;
        if (!ret.stray && deadline.exists(ret.tag) && next > deadline[ret.tag] &&
            packet_of_tag(ret.tag) >= 0)
          late_return[packet_of_tag(ret.tag)] = 1;
      end
      oui_log::info($sformatf(
                    "header return tag %0d at cycle %0d (strobe %0d), deadline %0d: %0s",
                    ret.tag,
                    next,
                    with_strobe,
                    deadline.exists(
                        ret.tag
                    ) ? deadline[ret.tag] : -1,
                    on_time ? "on time" : "late"
                    ));
      ret_q.delete(i);
      break;
    end

    // time out unanswered deadlines
    foreach (deadline[tag]) begin
      if (deadline[tag] == next && !answered.exists(tag) && !ended.exists(tag)) begin
        answered[tag] = 1;
        n_timeout++;
        model.post_timeout(next);
        gain_deadline.push_back(next);
        oui_log::info($sformatf(
                      "header deadline of tag %0d passes unanswered at cycle %0d", tag, next));
      end
    end

    // Allow the gain lock until one sample period after the next set, because the abort
    // releases it in sample time.
    if (gain_deadline.size() > 0 && gain_release_by < 0 && timeline.count() > 0) begin
      longint newest;
      newest = timeline.cycle_of(timeline.count() - 1);
      if (newest > gain_deadline[0]) gain_release_by = newest + SMP_PERIOD;
    end

    // check the gain lock release
    if (gain_release_by >= 0 && now >= gain_release_by) begin
      if (probe.gain_lock)
        oui_log::error($sformatf(
                       "seed %0d: o_gain_lock still high at cycle %0d after the packet ended at %0d",
                       cfg.seed,
                       now,
                       gain_deadline[0]
                       ));
      void'(gain_deadline.pop_front());
      gain_release_by = -1;
    end
  endfunction

  // check an accepted header
  function void record_outcome(int outcome, int id);
    posted_s post;
    int      sent;

    // count the outcome
    if (outcome >= 0 && outcome < 4) n_outcome[outcome]++;
    if (!posted.exists(id)) return;
    post = posted[id];
    posted.delete(id);
    if (outcome != 0) return;

    // skip an unplanned header
    if (post.pkt < 0 || oui_dpi_scn_info(post.pkt, sent) != 0) begin
      n_accept_unplanned++;
      oui_log::info(
          $sformatf(
          "header agent: accepted header of tag %0d belongs to no planned packet", post.tag));
      return;
    end

    // compare the fields
    n_checked++;
    if (post.nss != int'(sent[1:0]) + 1 || post.modu != int'(sent[3:2]) ||
        post.len != int'(sent[15:4]))
      oui_log::error($sformatf(
                     "seed %0d: header of tag %0d accepted as nss %0d mod %0d len %0d, packet %0d was sent with nss %0d mod %0d len %0d",
                     cfg.seed,
                     post.tag,
                     post.nss,
                     post.modu,
                     post.len,
                     post.pkt,
                     int'(sent[1:0]) + 1,
                     int'(sent[3:2]),
                     int'(sent[15:4])
                     ));
  endfunction

  function void report();
    oui_log::info($sformatf(
                  "header agent: %0d decoded (%0d failed CRC, %0d of no planned packet), %0d on time, %0d late, %0d timeouts, outcomes accept %0d invalid %0d unsupported %0d discard %0d, %0d accepted headers compared with the packet sent, %0d of no planned packet",
                  n_decoded,
                  n_crc_fail,
                  n_unplanned,
                  n_on_time,
                  n_late,
                  n_timeout,
                  n_outcome[0],
                  n_outcome[1],
                  n_outcome[2],
                  n_outcome[3],
                  n_checked,
                  n_accept_unplanned
                  ));
    if (min_budget >= 0) oui_log::info($sformatf("decoder budget: %0d cycles", min_budget));
  endfunction

endclass
