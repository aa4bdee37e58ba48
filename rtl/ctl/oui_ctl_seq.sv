// Packet sequencer

module oui_ctl_seq
  import oui_pkg::*;
  import oui_ctl_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_bw40,
    input  logic                        i_gi_short,
    input  logic                        i_smooth,
    input  logic        [  FLOOR_W-1:0] i_sigma2_floor,
    input  logic        [  SCALE_W-1:0] i_llr_scale,
    output logic                        o_arm,
    // samples and sync events
    input  logic                        i_in_valid,
    input  logic        [SMP_IDX_W-1:0] i_in_idx,
    input  logic                        i_gain_lock,
    input  logic                        i_det_valid,
    input  logic                        i_tim_valid,
    input  logic                        i_fail_valid,
    input  logic                        i_restart_valid,
    input  logic        [SMP_IDX_W-1:0] i_p0,
    // descriptors
    output logic                        o_desc_valid,
    input  logic                        i_desc_ready,
    output sym_desc_t                   o_desc,
    input  logic                        i_flush_valid,
    input  logic        [    TAG_W-1:0] i_flush_tag,
    input  sym_kind_e                   i_flush_kind,
    output logic                        o_train_valid,
    output train_done_t                 o_train,
    input  logic                        i_slip_valid,
    input  logic signed [          1:0] i_slip,
    // header block
    output logic                        o_header_start,
    output logic        [    TAG_W-1:0] o_header_tag,
    output logic        [SMP_IDX_W-1:0] o_header_p0,
    output logic                        o_header_cancel,
    input  logic                        i_header_result_valid,
    input  hdr_result_e                 i_header_result,
    input  hdr_info_t                   i_header_info,
    output logic                        o_hdr_accepted,
    output logic        [    NSS_W-1:0] o_hdr_streams,
    // packet end and status
    output logic                        o_end_valid,
    output logic        [    TAG_W-1:0] o_end_tag,
    output end_cause_e                  o_end_cause,
    output logic                        o_busy
);

  typedef enum logic [1:0] {
    SEQ_IDLE     = 2'd0,
    SEQ_DETECTED = 2'd1,
    SEQ_RUNNING  = 2'd2
  } seq_state_e;

  localparam int ISSUE_LEAD = DESCRIPTOR_LEAD + ISSUE_ADVANCE;

  localparam logic [SMP_IDX_W-1:0] LTF_0_WINDOW = SMP_IDX_W'(LTF_WINDOW_0);
  localparam logic [SMP_IDX_W-1:0] LTF_STEP = SMP_IDX_W'(LTF_WINDOW_1 - LTF_WINDOW_0);
  localparam logic [SMP_IDX_W-1:0] HEADER_STEP = SMP_IDX_W'(HEADER_WINDOW_0 - LTF_WINDOW_1);
  localparam logic [SMP_IDX_W-1:0] TRAIN_STEP = SMP_IDX_W'(HDR_LEN);
  localparam logic [SMP_IDX_W-1:0] LTF_STEP_LEAD =
      SMP_IDX_W'(LTF_WINDOW_1 - LTF_WINDOW_0 - ISSUE_LEAD);
  localparam logic [SMP_IDX_W-1:0] HEADER_STEP_LEAD =
      SMP_IDX_W'(HEADER_WINDOW_0 - LTF_WINDOW_1 - ISSUE_LEAD);
  localparam logic [SMP_IDX_W-1:0] TRAIN_STEP_LEAD = SMP_IDX_W'(HDR_LEN - ISSUE_LEAD);
  localparam logic [SMP_IDX_W-1:0] END_OFFSET = SMP_IDX_W'(LAST_SAMPLE_OFFSET);
  localparam logic [SMP_IDX_W-1:0] DATA_STEP_SHORT = SMP_IDX_W'(FFT_N + GI_SHORT);
  localparam logic [SMP_IDX_W-1:0] DATA_STEP_LONG = SMP_IDX_W'(FFT_N + GI_LONG);
  localparam logic [SMP_IDX_W-1:0] DATA_LEAD_SHORT = SMP_IDX_W'(FFT_N + GI_SHORT - ISSUE_LEAD);
  localparam logic [SMP_IDX_W-1:0] DATA_LEAD_LONG = SMP_IDX_W'(FFT_N + GI_LONG - ISSUE_LEAD);

  // packet state
  seq_state_e                    state_r;
  logic        [      TAG_W-1:0] tag_next_r;
  pkt_ctx_t                      context_r;
  logic                          lock_seen_r;
  logic        [  SMP_IDX_W-1:0] current_index_r;

  // next descriptor
  sym_kind_e                     next_kind_r;
  logic        [  SYM_IDX_W-1:0] next_index_r;
  logic        [  SMP_IDX_W-1:0] next_window_r;
  logic        [  SMP_IDX_W-1:0] next_target_r;
  logic                          next_resolved_r;
  logic                          all_issued_r;
  logic        [  SMP_IDX_W-1:0] end_index_r;

  // presented descriptor
  logic                          descriptor_valid_r;
  sym_desc_t                     descriptor_r;

  // header, banks, slips and training
  logic                          header_accepted_r;
  logic        [      NSS_W-1:0] nss_m1_r;
  mod_e                          modu_r;
  logic        [      LEN_W-1:0] last_index_r;
  logic        [            1:0] n_ltf_log2_r;
  logic                          last_bank_r;
  logic                          header_bank_r;
  logic                          slip_held_r;
  logic signed [            1:0] slip_r;
  logic        [LTF_COUNT_W-1:0] mtf_flush_count_r;
  logic                          train_sent_r;
  logic                          train_valid_r;
  train_done_t                   train_r;

  // outputs
  logic                          arm_r;
  logic                          end_valid_r;
  logic        [      TAG_W-1:0] end_tag_r;
  end_cause_e                    end_cause_r;

  // decisions of this cycle
  logic                          active;
  logic                          running;
  logic                          lock_lost;
  logic                          header_mine;
  logic                          header_abort;
  logic                          end_hit;
  logic                          sync_end;
  logic                          ending;
  end_cause_e                    cause;
  logic                          arm_cause;
  logic                          start_run;
  logic                          transfer;
  logic        [  SMP_IDX_W-1:0] due_difference;
  logic                          due;
  logic                          present;
  sym_kind_e                     descriptor_kind;
  logic        [  SYM_IDX_W-1:0] descriptor_index;
  logic        [  SMP_IDX_W-1:0] descriptor_window;
  logic                          training_bank;
  logic                          is_data;
  logic                          is_training;
  logic        [  SMP_IDX_W-1:0] slip_extended;
  sym_desc_t                     descriptor_nxt;
  logic        [  SMP_IDX_W-1:0] data_step;
  logic        [  SMP_IDX_W-1:0] data_step_lead;
  logic        [  SMP_IDX_W-1:0] ltf_step;
  logic        [  SMP_IDX_W-1:0] ltf_step_lead;
  logic        [LTF_COUNT_W-1:0] ltf_count;
  logic                          flush_mtf;
  logic                          train_fire;
  logic        [            1:0] header_n_ltf_log2;

  assign active = (state_r != SEQ_IDLE);
  assign running = (state_r == SEQ_RUNNING);

  // pick the end cause, in priority order
  assign lock_lost = active && lock_seen_r && !i_gain_lock;
  assign header_mine = running && i_header_result_valid;
  assign header_abort = header_mine && (i_header_result != HDR_ACCEPTED);
  assign end_hit = running && all_issued_r && i_in_valid && (i_in_idx == end_index_r);
  assign sync_end = active && (i_fail_valid || i_restart_valid || lock_lost || i_det_valid);

  always_comb begin
    cause     = CAUSE_COMPLETED;
    arm_cause = 1'b0;
    if (active && i_fail_valid) begin
      cause = CAUSE_FALSE_ALARM;
    end else if (lock_lost || (active && (i_restart_valid || i_det_valid))) begin
      cause = CAUSE_PREEMPTED;
    end else if (header_abort) begin
      arm_cause = 1'b1;
      unique case (i_header_result)
        HDR_UNSUPPORTED: cause = CAUSE_UNSUPPORTED;
        HDR_TIMEOUT: cause = CAUSE_HDR_TIMEOUT;
        default: cause = CAUSE_HDR_INVALID;
      endcase
    end else if (end_hit) begin
      arm_cause = 1'b1;
      cause     = CAUSE_COMPLETED;
    end
  end

  assign ending = sync_end || header_abort || end_hit;
  assign start_run = (state_r == SEQ_DETECTED) && i_tim_valid && !ending;
  assign transfer = descriptor_valid_r && i_desc_ready;

  // Compare as a signed difference, because sample indices wrap at 2^16.
  assign due_difference = current_index_r - next_target_r;
  assign due = !due_difference[SMP_IDX_W-1];

  assign present = running && !ending && !descriptor_valid_r && !all_issued_r &&
                   next_resolved_r && due;

  // Present long symbol 0 with the fine-timing event, so that it is transferred in the first
  // cycle of the header wait and a header outcome in that cycle does not withdraw it.
  assign descriptor_kind = start_run ? SYM_LTF : next_kind_r;
  assign descriptor_index = start_run ? '0 : next_index_r;
  assign descriptor_window = start_run ? i_p0 + LTF_0_WINDOW : next_window_r;
  assign training_bank = start_run ? !last_bank_r : header_bank_r;

  // form the descriptor fields
  assign is_data = (descriptor_kind == SYM_DATA);
  assign is_training = (descriptor_kind == SYM_LTF) || (descriptor_kind == SYM_HDR);
  assign slip_extended = (is_data && slip_held_r) ? SMP_IDX_W'(slip_r) : '0;
  assign data_step = context_r.gi_short ? DATA_STEP_SHORT : DATA_STEP_LONG;
  assign data_step_lead = context_r.gi_short ? DATA_LEAD_SHORT : DATA_LEAD_LONG;
  assign ltf_step = (descriptor_r.idx == '0) ? LTF_STEP : HEADER_STEP;
  assign ltf_step_lead = (descriptor_r.idx == '0) ? LTF_STEP_LEAD : HEADER_STEP_LEAD;

  // build the descriptor to present
  always_comb begin
    descriptor_nxt.ctx     = context_r;
    descriptor_nxt.kind    = descriptor_kind;
    descriptor_nxt.idx     = descriptor_index;
    descriptor_nxt.win     = descriptor_window + slip_extended;
    descriptor_nxt.slip    = (is_data && slip_held_r) ? slip_r : 2'sd0;
    descriptor_nxt.nss_m1  = is_data ? nss_m1_r : '0;
    descriptor_nxt.modu    = is_data ? modu_r : MOD_BPSK;
    descriptor_nxt.last    = is_data && (descriptor_index == last_index_r);
    descriptor_nxt.qr_bank = is_training ? training_bank : !header_bank_r;
  end

  // size the MIMO training by stream count
  assign header_n_ltf_log2 = (i_header_info.nss == 3'd1) ? 2'd0 :
                             (i_header_info.nss == 3'd2) ? 2'd1 : 2'd2;
  assign ltf_count = LTF_COUNT_W'(1) << n_ltf_log2_r;
  assign flush_mtf = running && i_flush_valid && (i_flush_tag == context_r.tag) &&
      (i_flush_kind == SYM_MTF);
  assign train_fire = running && !ending && header_accepted_r && !train_sent_r &&
      (mtf_flush_count_r == ltf_count);

  // track the last accepted sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) current_index_r <= '0;
    else if (i_in_valid) current_index_r <= i_in_idx;
  end

  // assign the tag and copy the context at detection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SEQ_IDLE;
      tag_next_r  <= '0;
      context_r   <= '0;
      lock_seen_r <= 1'b0;
    end else begin
      if (i_det_valid) begin
        state_r                <= SEQ_DETECTED;
        tag_next_r             <= tag_next_r + 1'b1;
        context_r.tag          <= tag_next_r;
        context_r.bw40         <= i_bw40;
        context_r.gi_short     <= i_gi_short;
        context_r.smooth       <= i_smooth;
        context_r.sigma2_floor <= i_sigma2_floor;
        context_r.llr_scale    <= i_llr_scale;
        lock_seen_r            <= i_gain_lock;
      end else if (ending) begin
        state_r     <= SEQ_IDLE;
        lock_seen_r <= 1'b0;
      end else begin
        if (start_run) state_r <= SEQ_RUNNING;
        if (active && i_gain_lock) lock_seen_r <= 1'b1;
      end
    end
  end

  // step to the next descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_kind_r     <= SYM_LTF;
      next_index_r    <= '0;
      next_window_r   <= '0;
      next_target_r   <= '0;
      next_resolved_r <= 1'b0;
      all_issued_r    <= 1'b0;
      end_index_r     <= '0;
    end else if (start_run) begin
      next_resolved_r <= 1'b0;
      all_issued_r    <= 1'b0;
    end else if (transfer) begin
      unique case (descriptor_r.kind)
        SYM_LTF: begin
          next_kind_r     <= (descriptor_r.idx == '0) ? SYM_LTF : SYM_HDR;
          next_index_r    <= (descriptor_r.idx == '0) ? SYM_IDX_W'(1) : '0;
          next_window_r   <= descriptor_r.win + ltf_step;
          next_target_r   <= descriptor_r.win + ltf_step_lead;
          next_resolved_r <= 1'b1;
        end
        SYM_HDR: begin
          next_kind_r     <= (descriptor_r.idx == '0) ? SYM_HDR : SYM_MTF;
          next_index_r    <= (descriptor_r.idx == '0) ? SYM_IDX_W'(1) : '0;
          next_window_r   <= descriptor_r.win + TRAIN_STEP;
          next_target_r   <= descriptor_r.win + TRAIN_STEP_LEAD;
          next_resolved_r <= 1'b1;
        end
        SYM_MTF: begin
          // MTF symbol i+1 or data symbol 0 is known once the header is accepted
          next_index_r    <= descriptor_r.idx;
          next_window_r   <= descriptor_r.win;
          next_resolved_r <= 1'b0;
        end
        default: begin
          next_index_r    <= descriptor_r.idx + 1'b1;
          next_window_r   <= descriptor_r.win + data_step;
          next_target_r   <= descriptor_r.win + data_step_lead;
          next_resolved_r <= 1'b1;
          if (descriptor_r.last) begin
            all_issued_r <= 1'b1;
            end_index_r  <= descriptor_r.win + END_OFFSET;
          end
        end
      endcase
    end else if (running && header_accepted_r && !next_resolved_r && !descriptor_valid_r) begin
      next_resolved_r <= 1'b1;
      if (next_index_r[LTF_COUNT_W-1:0] + 1'b1 < ltf_count) begin
        next_kind_r   <= SYM_MTF;
        next_index_r  <= next_index_r + 1'b1;
        next_window_r <= next_window_r + TRAIN_STEP;
        next_target_r <= next_window_r + TRAIN_STEP_LEAD;
      end else begin
        next_kind_r   <= SYM_DATA;
        next_index_r  <= '0;
        next_window_r <= next_window_r + data_step;
        next_target_r <= next_window_r + data_step_lead;
      end
    end
  end

  // present a descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      descriptor_valid_r <= 1'b0;
      descriptor_r       <= '0;
    end else if (ending) begin
      descriptor_valid_r <= 1'b0;
    end else if (transfer) begin
      descriptor_valid_r <= 1'b0;
    end else if (start_run || present) begin
      descriptor_valid_r <= 1'b1;
      descriptor_r       <= descriptor_nxt;
    end
  end

  // header, banks, slips and training
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_accepted_r <= 1'b0;
      nss_m1_r          <= '0;
      modu_r            <= MOD_BPSK;
      last_index_r      <= '0;
      n_ltf_log2_r      <= '0;
      last_bank_r       <= 1'b1;
      header_bank_r     <= 1'b0;
      slip_held_r       <= 1'b0;
      slip_r            <= '0;
      mtf_flush_count_r <= '0;
      train_sent_r      <= 1'b0;
      train_valid_r     <= 1'b0;
      train_r           <= '0;
    end else begin
      train_valid_r <= 1'b0;

      // start the header pass, also in the cycle the packet ends
      if (transfer && (descriptor_r.kind == SYM_LTF) && (descriptor_r.idx == '0))
        last_bank_r <= header_bank_r;

      if (start_run) begin
        header_accepted_r <= 1'b0;
        header_bank_r     <= !last_bank_r;
        slip_held_r       <= 1'b0;
        mtf_flush_count_r <= '0;
        train_sent_r      <= 1'b0;
      end else if (ending) begin
        header_accepted_r <= 1'b0;
        slip_held_r       <= 1'b0;
      end else begin
        // accept the header
        if (header_mine && (i_header_result == HDR_ACCEPTED)) begin
          header_accepted_r <= 1'b1;
          nss_m1_r          <= NSS_W'(i_header_info.nss - 3'd1);
          modu_r            <= i_header_info.modu;
          last_index_r      <= i_header_info.len - 1'b1;
          n_ltf_log2_r      <= header_n_ltf_log2;
        end

        // hold a slip for the next data descriptor
        if (present && is_data) slip_held_r <= 1'b0;
        if (running && header_accepted_r && i_slip_valid) begin
          slip_held_r <= 1'b1;
          slip_r      <= i_slip;
        end

        // count MTF flushes and send training complete
        if (flush_mtf) mtf_flush_count_r <= mtf_flush_count_r + 1'b1;
        if (train_fire) begin
          train_sent_r       <= 1'b1;
          train_valid_r      <= 1'b1;
          train_r.tag        <= context_r.tag;
          train_r.n_ltf_log2 <= n_ltf_log2_r;
          train_r.nss_m1     <= nss_m1_r;
          train_r.qr_bank    <= !header_bank_r;
          last_bank_r        <= !header_bank_r;
        end
      end
    end
  end

  // re-arm and record the end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r       <= 1'b0;
      end_valid_r <= 1'b0;
      end_tag_r   <= '0;
      end_cause_r <= CAUSE_COMPLETED;
    end else begin
      arm_r       <= ending && arm_cause;
      end_valid_r <= ending;
      if (ending) begin
        end_tag_r   <= context_r.tag;
        end_cause_r <= cause;
      end
    end
  end

  assign o_arm           = arm_r;
  assign o_desc_valid    = descriptor_valid_r;
  assign o_desc          = descriptor_r;
  assign o_train_valid   = train_valid_r;
  assign o_train         = train_r;
  assign o_header_start  = start_run;
  assign o_header_tag    = context_r.tag;
  assign o_header_p0     = i_p0;
  assign o_header_cancel = sync_end || end_hit;
  assign o_hdr_accepted  = header_accepted_r;
  assign o_hdr_streams   = nss_m1_r;
  assign o_end_valid     = end_valid_r;
  assign o_end_tag       = end_tag_r;
  assign o_end_cause     = end_cause_r;
  assign o_busy          = active;

`ifndef SYNTHESIS
  // descriptors only while running
  a_descriptor_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid |-> running);

  // no descriptor once the packet has ended
  a_no_descriptor_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ending |=> !o_desc_valid);

  // descriptor held until taken
  a_descriptor_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_valid && !i_desc_ready && !ending) |=> (o_desc_valid && $stable(
      o_desc
  )));

  // one slip held at most
  a_one_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (running && i_slip_valid) |->
      !slip_held_r || (present && is_data));

  // a slip is held only while the header of the running packet is accepted
  a_slip_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slip_held_r |-> running && header_accepted_r);

  // the header state ends with the packet
  a_accepted_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_accepted |-> running);

  // the stream count holds while the header stays accepted
  a_streams_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_accepted |=> !o_hdr_accepted || $stable(
      o_hdr_streams
  ));

  // training complete once per packet
  a_train_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) train_fire |-> !train_sent_r);

  // timing only after detection
  a_tim_after_det :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tim_valid |-> (state_r == SEQ_DETECTED));

  // MTF flushes never exceed the training symbols
  a_mtf_flush_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mtf_flush_count_r <= LTF_COUNT_W'(4));
`endif

endmodule
