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
    output det_sym_t                    o_sym
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_LAST,
    ST_RELEASE
  } det_state_e;

  localparam int NSS_COUNT_W = NSS_W + 1;
  localparam int TONE_CALC_W = USED_IDX_W + 2;
  localparam int SHIFT_CALC_W = J_W + 2;
  localparam int WEIGHT_SHIFT_BIAS = 8;

  det_state_e                     state_r;

  // correction queue
  trk_corr_t                      corr_mem_r   [CORR_DEPTH];
  logic        [  CORR_PTR_W-1:0] corr_rd_r;
  logic        [  CORR_PTR_W-1:0] corr_wr_r;
  logic        [  CORR_CNT_W-1:0] corr_cnt_r;
  trk_corr_t                      corr_head;
  logic                           corr_push;
  logic                           corr_drop;

  // start decision
  logic                           waiting;
  logic                           head_match;
  qr_info_t                       bank_info;
  logic                           bank_ok;
  logic                           start;
  det_sym_t                       sym_r;
  det_sym_t                       sym_nxt;
  logic signed [SHIFT_CALC_W-1:0] weight_shift;

  // read sequencer
  logic        [  USED_IDX_W-1:0] used_r;
  logic        [  USED_IDX_W-1:0] used_step;
  logic        [  USED_IDX_W-1:0] used_next;
  logic        [  USED_IDX_W-1:0] used_last;
  used_mask_t                     pilot_mask;
  logic signed [ TONE_CALC_W-1:0] tone_calc;
  logic        [ NSS_COUNT_W-1:0] nss;
  logic        [    STREAM_W-1:0] row_r;
  logic                           enter;
  logic                           last_tone;

  // credit
  logic        [    CREDIT_W-1:0] credit_r;

  // outputs
  logic                           release_r;
  logic                           rd_en_r;
  logic        [       BIN_W-1:0] rd_bin_r;
  logic        [  USED_IDX_W-1:0] rd_tone_r;
  bank_hold_t                     hold_r;
  logic                           row_valid_r;
  det_meta_t                      row_meta_r;

  // match the oldest correction and the QR bank against the held symbol
  assign corr_head = corr_mem_r[corr_rd_r];
  assign waiting = (state_r == ST_IDLE) && i_tb_sym_valid;
  assign head_match = (corr_cnt_r != '0)
                   && (corr_head.tag == i_tb_sym_desc.ctx.tag)
                   && (corr_head.kind == i_tb_sym_desc.kind)
                   && (corr_head.idx == i_tb_sym_desc.idx);
  assign bank_info = i_qr_info[i_tb_sym_desc.qr_bank];
  assign bank_ok    = i_qr_ready[i_tb_sym_desc.qr_bank]
                   && (bank_info.tag == i_tb_sym_desc.ctx.tag)
                   && (bank_info.mtf == (i_tb_sym_desc.kind == SYM_DATA));
  assign start = waiting && head_match && bank_ok && (row_r == '0);

  // keep, skip and flush corrections
  assign corr_push = i_corr_valid && (state_r == ST_IDLE) && !start
                  && (corr_cnt_r != CORR_CNT_W'(CORR_DEPTH));
  assign corr_drop = waiting && (corr_cnt_r != '0) && !head_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_rd_r  <= '0;
      corr_wr_r  <= '0;
      corr_cnt_r <= '0;
    end else if (start) begin
      corr_rd_r  <= corr_wr_r;
      corr_cnt_r <= '0;
    end else begin
      if (corr_push) corr_wr_r <= corr_wr_r + CORR_PTR_W'(1);
      if (corr_drop) corr_rd_r <= corr_rd_r + CORR_PTR_W'(1);
      corr_cnt_r <= corr_cnt_r + CORR_CNT_W'(corr_push) - CORR_CNT_W'(corr_drop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (corr_push) corr_mem_r[corr_wr_r] <= i_corr;
  end

  // capture the symbol at its start
  always_comb begin
    weight_shift = SHIFT_CALC_W'(WEIGHT_SHIFT_BIAS) - SHIFT_CALC_W'(bank_info.snr_shift);
    if (weight_shift > SHIFT_CALC_W'(J_MAX)) weight_shift = SHIFT_CALC_W'(J_MAX);
    if (weight_shift < SHIFT_CALC_W'(J_MIN)) weight_shift = SHIFT_CALC_W'(J_MIN);

    sym_nxt.tag          = i_tb_sym_desc.ctx.tag;
    sym_nxt.hdr          = (i_tb_sym_desc.kind == SYM_HDR);
    sym_nxt.idx          = i_tb_sym_desc.idx;
    sym_nxt.modu         = (i_tb_sym_desc.kind == SYM_HDR) ? MOD_BPSK : i_tb_sym_desc.modu;
    sym_nxt.nss_m1       = (i_tb_sym_desc.kind == SYM_HDR) ? '0 : i_tb_sym_desc.nss_m1;
    sym_nxt.bw40         = BW40_EN && i_tb_sym_desc.ctx.bw40;
    sym_nxt.qr_bank      = i_tb_sym_desc.qr_bank;
    sym_nxt.llr_scale    = i_tb_sym_desc.ctx.llr_scale;
    sym_nxt.expo_diff    = $signed({1'b0, i_tb_sym_expo}) - $signed({1'b0, bank_info.h_expo});
    sym_nxt.weight_shift = J_W'(weight_shift);
    sym_nxt.phase        = corr_head.phase;
    sym_nxt.slope        = corr_head.slope;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sym_r <= '0;
    else if (start) sym_r <= sym_nxt;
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
  assign pilot_mask = sym_r.bw40 ? PILOT_MASK_40 : PILOT_MASK_20;
  assign used_last  = sym_r.bw40 ? USED_IDX_W'(USED_40 - 1) : USED_IDX_W'(USED_20 - 1);
  assign used_step  = used_r + USED_IDX_W'(1);
  assign used_next  = used_step + USED_IDX_W'(pilot_mask[used_step]);
  assign last_tone  = (used_r == used_last);

  always_comb begin
    if (sym_r.bw40) begin
      tone_calc = (used_r < USED_IDX_W'(USED_40 / 2))
                ? TONE_CALC_W'(used_r) - TONE_CALC_W'(USED_40 / 2 + 1)
                : TONE_CALC_W'(used_r) - TONE_CALC_W'(USED_40 / 2 - 2);
    end else begin
      tone_calc = (used_r < USED_IDX_W'(USED_20 / 2))
                ? TONE_CALC_W'(used_r) - TONE_CALC_W'(USED_20 / 2)
                : TONE_CALC_W'(used_r) - TONE_CALC_W'(USED_20 / 2 - 1);
    end
  end

  // enter a tone when the credit covers its beats
  assign nss   = NSS_COUNT_W'(sym_r.nss_m1) + NSS_COUNT_W'(1);
  assign enter = (state_r == ST_READ) && (row_r == '0) && (credit_r >= CREDIT_W'(nss));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      row_r  <= '0;
    end else begin
      if (start) used_r <= '0;
      else if (enter) used_r <= used_next;
      if (enter) row_r <= sym_r.nss_m1;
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
      rd_en_r     <= 1'b0;
      row_valid_r <= 1'b0;
      release_r   <= 1'b0;
      hold_r      <= '0;
    end else begin
      rd_en_r      <= enter;
      row_valid_r  <= enter || (row_r != '0);
      release_r    <= (state_r == ST_LAST);
      hold_r.valid <= waiting || (state_r != ST_IDLE);
      hold_r.bank  <= (state_r != ST_IDLE) ? sym_r.qr_bank : i_tb_sym_desc.qr_bank;
      hold_r.tag   <= (state_r != ST_IDLE) ? sym_r.tag : i_tb_sym_desc.ctx.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      rd_bin_r         <= BIN_W'(tone_calc);
      rd_tone_r        <= used_r;
      row_meta_r.row   <= sym_r.nss_m1;
      row_meta_r.tone  <= TONE_NUM_W'(tone_calc);
      row_meta_r.lead  <= 1'b1;
      row_meta_r.first <= (used_r == '0);
      row_meta_r.last  <= last_tone && (sym_r.nss_m1 == '0);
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
                           i_tb_sym_desc.ctx.sigma2_floor, tone_calc[TONE_CALC_W-1:TONE_NUM_W]};

  assign o_tb_release = release_r;
  assign o_tb_rd_en = rd_en_r;
  assign o_tb_rd_bin = rd_bin_r;
  assign o_qr_rd_en = rd_en_r;
  assign o_qr_rd_bank = sym_r.qr_bank;
  assign o_qr_rd_tone = rd_tone_r;
  assign o_hold = hold_r;
  assign o_row_valid = row_valid_r;
  assign o_row_meta = row_meta_r;
  assign o_sym = sym_r;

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
