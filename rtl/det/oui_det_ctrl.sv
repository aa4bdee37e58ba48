// Detector symbol control and read sequencer

module oui_det_ctrl
  import oui_pkg::*;
  import oui_det_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // tone buffer
    input  logic                        i_tb_sym_valid,
    input  sym_desc_t                   i_tb_sym_desc,
    input  logic       [     EXP_W-1:0] i_tb_sym_expo,
    output logic                        o_tb_release,
    output logic                        o_tb_rd_en,
    output logic       [     BIN_W-1:0] o_tb_rd_bin,
    // corrections
    input  logic                        i_corr_valid,
    input  trk_corr_t                   i_corr,
    // QR store
    output logic                        o_qr_rd_en,
    output logic                        o_qr_rd_bank,
    output logic       [USED_IDX_W-1:0] o_qr_rd_tone,
    input  logic       [  QR_BANKS-1:0] i_qr_ready,
    input  qr_info_t   [  QR_BANKS-1:0] i_qr_info,
    output bank_hold_t                  o_hold,
    // credit
    input  logic                        i_credit_ret,
    // rows into the pipeline
    output logic                        o_row_valid,
    output det_meta_t                   o_row_meta,
    output det_sym_t                    o_symbol
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_LAST,
    ST_RELEASE
  } det_state_e;

  localparam int NSS_COUNT_W = NSS_W + 1;
  localparam int SIGNED_TONE_W = USED_IDX_W + 2;
  localparam int SHIFT_SUM_W = J_W + 2;
  localparam int WEIGHT_SHIFT_BIAS = 8;

  det_state_e                      state_r;

  // correction queue
  trk_corr_t                       correction_queue_r [CORR_DEPTH];
  logic        [   CORR_PTR_W-1:0] correction_read_r;
  logic        [   CORR_PTR_W-1:0] correction_write_r;
  logic        [   CORR_CNT_W-1:0] correction_count_r;
  trk_corr_t                       correction_head;
  logic                            correction_push;
  logic                            correction_drop;

  // start decision
  logic                            waiting;
  logic                            head_match;
  qr_info_t                        bank_info;
  logic                            bank_ready;
  logic                            start;
  det_sym_t                        symbol_r;
  det_sym_t                        symbol_nxt;
  logic signed [  SHIFT_SUM_W-1:0] weight_shift;

  // read sequencer
  logic        [   USED_IDX_W-1:0] used_r;
  logic        [   USED_IDX_W-1:0] used_step;
  logic        [   USED_IDX_W-1:0] used_next;
  logic        [   USED_IDX_W-1:0] used_last;
  used_mask_t                      pilot_mask;
  logic signed [SIGNED_TONE_W-1:0] signed_tone;
  logic        [  NSS_COUNT_W-1:0] nss;
  logic        [     STREAM_W-1:0] row_r;
  logic                            enter;
  logic                            last_tone;

  // credit
  logic        [     CREDIT_W-1:0] credit_r;

  // outputs
  logic                            release_r;
  logic                            read_enable_r;
  logic        [        BIN_W-1:0] read_bin_r;
  logic        [   USED_IDX_W-1:0] read_tone_r;
  bank_hold_t                      hold_r;
  logic                            row_valid_r;
  det_meta_t                       row_meta_r;

  // match the oldest correction and the QR bank against the held symbol
  assign correction_head = correction_queue_r[correction_read_r];
  assign waiting = (state_r == ST_IDLE) && i_tb_sym_valid;
  assign head_match = (correction_count_r != '0)
                   && (correction_head.tag == i_tb_sym_desc.ctx.tag)
                   && (correction_head.kind == i_tb_sym_desc.kind)
                   && (correction_head.idx == i_tb_sym_desc.idx);
  assign bank_info = i_qr_info[i_tb_sym_desc.qr_bank];
  assign bank_ready    = i_qr_ready[i_tb_sym_desc.qr_bank]
                   && (bank_info.tag == i_tb_sym_desc.ctx.tag)
                   && (bank_info.mtf == (i_tb_sym_desc.kind == SYM_DATA));
  assign start = waiting && head_match && bank_ready && (row_r == '0);

  // keep, skip and flush corrections
  assign correction_push = i_corr_valid && (state_r == ST_IDLE) && !start
                  && (correction_count_r != CORR_CNT_W'(CORR_DEPTH));
  assign correction_drop = waiting && (correction_count_r != '0) && !head_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      correction_read_r  <= '0;
      correction_write_r <= '0;
      correction_count_r <= '0;
    end else if (start) begin
      correction_read_r  <= correction_write_r;
      correction_count_r <= '0;
    end else begin
      if (correction_push) correction_write_r <= correction_write_r + CORR_PTR_W'(1);
      if (correction_drop) correction_read_r <= correction_read_r + CORR_PTR_W'(1);
      correction_count_r <= correction_count_r + CORR_CNT_W'(correction_push)
                          - CORR_CNT_W'(correction_drop);
    end
  end

  // Reset the symbol fields of the queue, because the head is compared in every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CORR_DEPTH; c++) begin
        correction_queue_r[c].tag  <= '0;
        correction_queue_r[c].kind <= SYM_LTF;
        correction_queue_r[c].idx  <= '0;
      end
    end else if (correction_push) begin
      correction_queue_r[correction_write_r] <= i_corr;
    end
  end

  // capture the symbol at its start
  always_comb begin
    weight_shift = SHIFT_SUM_W'(WEIGHT_SHIFT_BIAS) - SHIFT_SUM_W'(bank_info.snr_shift);
    if (weight_shift > SHIFT_SUM_W'(J_MAX)) weight_shift = SHIFT_SUM_W'(J_MAX);
    if (weight_shift < SHIFT_SUM_W'(J_MIN)) weight_shift = SHIFT_SUM_W'(J_MIN);

    symbol_nxt.tag          = i_tb_sym_desc.ctx.tag;
    symbol_nxt.hdr          = (i_tb_sym_desc.kind == SYM_HDR);
    symbol_nxt.idx          = i_tb_sym_desc.idx;
    symbol_nxt.modu         = (i_tb_sym_desc.kind == SYM_HDR) ? MOD_BPSK : i_tb_sym_desc.modu;
    symbol_nxt.nss_m1       = (i_tb_sym_desc.kind == SYM_HDR) ? '0 : i_tb_sym_desc.nss_m1;
    symbol_nxt.bw40         = BW40_EN && i_tb_sym_desc.ctx.bw40;
    symbol_nxt.qr_bank      = i_tb_sym_desc.qr_bank;
    symbol_nxt.llr_scale    = i_tb_sym_desc.ctx.llr_scale;
    symbol_nxt.expo_diff    = $signed({1'b0, i_tb_sym_expo}) - $signed({1'b0, bank_info.h_expo});
    symbol_nxt.weight_shift = J_W'(weight_shift);
    symbol_nxt.phase        = correction_head.phase;
    symbol_nxt.slope        = correction_head.slope;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) symbol_r <= '0;
    else if (start) symbol_r <= symbol_nxt;
  end

  // advance the state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:    if (start) state_r <= ST_READ;
        ST_READ:    if (enter && last_tone) state_r <= ST_LAST;
        ST_LAST:    state_r <= ST_RELEASE;
        ST_RELEASE: state_r <= ST_IDLE;
        default:    state_r <= ST_IDLE;
      endcase
    end
  end

  // step through the data tones in ascending order, skipping pilots
  assign pilot_mask = symbol_r.bw40 ? PILOT_MASK_40 : PILOT_MASK_20;
  assign used_last  = symbol_r.bw40 ? USED_IDX_W'(USED_40 - 1) : USED_IDX_W'(USED_20 - 1);
  assign used_step  = used_r + USED_IDX_W'(1);
  assign used_next  = used_step + USED_IDX_W'(pilot_mask[used_step]);
  assign last_tone  = (used_r == used_last);

  always_comb begin
    if (symbol_r.bw40) begin
      signed_tone = (used_r < USED_IDX_W'(USED_40 / 2))
                ? SIGNED_TONE_W'(used_r) - SIGNED_TONE_W'(USED_40 / 2 + 1)
                : SIGNED_TONE_W'(used_r) - SIGNED_TONE_W'(USED_40 / 2 - 2);
    end else begin
      signed_tone = (used_r < USED_IDX_W'(USED_20 / 2))
                ? SIGNED_TONE_W'(used_r) - SIGNED_TONE_W'(USED_20 / 2)
                : SIGNED_TONE_W'(used_r) - SIGNED_TONE_W'(USED_20 / 2 - 1);
    end
  end

  // enter a tone when the credit covers its beats
  assign nss   = NSS_COUNT_W'(symbol_r.nss_m1) + NSS_COUNT_W'(1);
  assign enter = (state_r == ST_READ) && (row_r == '0) && (credit_r >= CREDIT_W'(nss));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      row_r  <= '0;
    end else begin
      if (start) used_r <= '0;
      else if (enter) used_r <= used_next;
      if (enter) row_r <= symbol_r.nss_m1;
      else if (row_r != '0) row_r <= row_r - STREAM_W'(1);
    end
  end

  // count the free places of the elastic buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(LLR_BUF_DEPTH);
    end else begin
      credit_r <= credit_r - (enter ? CREDIT_W'(nss) : '0) + CREDIT_W'(i_credit_ret);
    end
  end

  // issue the reads and the row control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_enable_r <= 1'b0;
      row_valid_r   <= 1'b0;
      release_r     <= 1'b0;
      hold_r        <= '0;
    end else begin
      read_enable_r <= enter;
      row_valid_r   <= enter || (row_r != '0);
      release_r     <= (state_r == ST_LAST);
      hold_r.valid  <= waiting || (state_r != ST_IDLE);
      hold_r.bank   <= (state_r != ST_IDLE) ? symbol_r.qr_bank : i_tb_sym_desc.qr_bank;
      hold_r.tag    <= (state_r != ST_IDLE) ? symbol_r.tag : i_tb_sym_desc.ctx.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_bin_r  <= '0;
      read_tone_r <= '0;
      row_meta_r  <= '0;
    end else if (enter) begin
      read_bin_r       <= BIN_W'(signed_tone);
      read_tone_r      <= used_r;
      row_meta_r.row   <= symbol_r.nss_m1;
      row_meta_r.tone  <= TONE_NUM_W'(signed_tone);
      row_meta_r.lead  <= 1'b1;
      row_meta_r.first <= (used_r == '0);
      row_meta_r.last  <= last_tone && (symbol_r.nss_m1 == '0);
    end else if (row_r != '0) begin
      row_meta_r.row  <= row_r - STREAM_W'(1);
      row_meta_r.lead <= 1'b0;
      row_meta_r.last <= (state_r != ST_READ) && (row_r == STREAM_W'(1));
    end
  end

  // descriptor fields used upstream only, and the tone number beyond its bin
  logic unused_fields;
  assign unused_fields = ^{i_tb_sym_desc.win, i_tb_sym_desc.slip, i_tb_sym_desc.last,
                           i_tb_sym_desc.ctx.gi_short, i_tb_sym_desc.ctx.smooth,
                           i_tb_sym_desc.ctx.sigma2_floor, signed_tone[SIGNED_TONE_W-1:TONE_NUM_W]};

  assign o_tb_release = release_r;
  assign o_tb_rd_en = read_enable_r;
  assign o_tb_rd_bin = read_bin_r;
  assign o_qr_rd_en = read_enable_r;
  assign o_qr_rd_bank = symbol_r.qr_bank;
  assign o_qr_rd_tone = read_tone_r;
  assign o_hold = hold_r;
  assign o_row_valid = row_valid_r;
  assign o_row_meta = row_meta_r;
  assign o_symbol = symbol_r;

`ifndef SYNTHESIS
  // credit stays within the buffer
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_r) <= LLR_BUF_DEPTH);

  // a tone never enters without credit for all its beats
  a_credit_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter |-> (credit_r >= CREDIT_W'(nss)));

  // no credit comes back that was never taken
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_credit_ret |-> (int'(credit_r) < LLR_BUF_DEPTH) || enter);

  // one release per started symbol
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else if (start) open_r <= 1'b1;
    else if (release_r) open_r <= 1'b0;
  end

  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !open_r);

  a_release_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_r |-> open_r);

  // a data bank carries the stream count of its symbol
  a_qr_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (i_tb_sym_desc.kind == SYM_DATA) |-> (bank_info.nss_m1 == i_tb_sym_desc.nss_m1));

  // the held symbol is a header or data symbol
  a_tb_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tb_sym_valid |-> (i_tb_sym_desc.kind == SYM_HDR) || (i_tb_sym_desc.kind == SYM_DATA));

  // the read index never lands on a pilot
  a_no_pilot_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter |-> !pilot_mask[used_r]);
`endif

endmodule
