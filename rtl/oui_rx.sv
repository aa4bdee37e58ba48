// Ouidah-RX receiver top

module oui_rx
  import oui_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // samples
    input  logic                               i_smp_valid,
    input  logic [   NUM_ANT-1:0][2*SMP_W-1:0] i_smp_data,
    // AGC
    output logic                               o_gain_lock,
    // LLR stream
    output logic                               o_llr_tvalid,
    input  logic                               i_llr_tready,
    output logic [LLR_DATA_W-1:0]              o_llr_tdata,
    output logic [LLR_USER_W-1:0]              o_llr_tuser,
    output logic                               o_llr_tlast,
    // header return
    input  logic                               i_hdr_valid,
    output logic                               o_hdr_ready,
    input  logic [     TAG_W-1:0]              i_hdr_tag,
    input  logic                               i_hdr_ok,
    input  logic [           2:0]              i_hdr_nss,
    input  logic [           1:0]              i_hdr_mod,
    input  logic [     LEN_W-1:0]              i_hdr_len,
    // APB4
    input  logic                               i_apb_psel,
    input  logic                               i_apb_penable,
    input  logic                               i_apb_pwrite,
    input  logic [          11:0]              i_apb_paddr,
    input  logic [          31:0]              i_apb_pwdata,
    input  logic [           3:0]              i_apb_pstrb,
    input  logic [           2:0]              i_apb_pprot,
    output logic [          31:0]              o_apb_prdata,
    output logic                               o_apb_pready,
    output logic                               o_apb_pslverr,
    // interrupt
    output logic                               o_irq
);

  // configuration and control
  cfg_t                                cfg;
  logic                                arm;

  // accepted samples
  logic                                in_valid;
  smp_set_t                            in_data;
  logic        [  SMP_IDX_W-1:0]       in_idx;
  logic                                smp_err;
  logic                                smp_clip;

  // derotated samples
  logic                                rot_valid;
  smp_set_t                            rot_data;
  logic        [  SMP_IDX_W-1:0]       rot_idx;

  // NCO control
  logic                                nco_clear;
  logic                                nco_load;
  logic                                nco_fine;
  logic signed [      NCO_W-1:0]       nco_freq;
  logic                                trim_valid;
  logic signed [      NCO_W-1:0]       trim_freq;
  logic        [  SMP_IDX_W-1:0]       trim_idx;

  // sync events
  logic                                det_valid;
  logic                                tim_valid;
  logic                                fine_valid;
  logic signed [    ANGLE_W-1:0]       fine_angle;
  logic                                fail_valid;
  logic                                restart_valid;
  sync_info_t                          sync_info;

  // header state of the running packet
  logic                                hdr_accepted;
  logic        [      NSS_W-1:0]       hdr_streams;

  // descriptors
  logic                                desc_valid;
  logic                                desc_ready;
  sym_desc_t                           desc;
  logic                                flush_valid;
  sym_desc_t                           flush_desc;
  logic                                train_valid;
  train_done_t                         train;
  logic                                slip_valid;
  logic signed [            1:0]       slip;

  // tone stream
  logic                                tone_valid;
  tone_beat_t                          tone;

  // tone buffer
  logic                                tb_sym_valid;
  sym_desc_t                           tb_sym_desc;
  logic        [      EXP_W-1:0]       tb_sym_expo;
  logic                                tb_release;
  logic                                tb_rd_en;
  logic        [      BIN_W-1:0]       tb_rd_bin;
  tone_word_t                          tb_rd_data;
  logic                                tb_drop;
  bank_hold_t                          tb_hold;

  // H store and noise
  logic                                h_pass_valid;
  train_done_t                         h_pass;
  logic                                h_pass_mtf;
  logic        [      EXP_W-1:0]       h_pass_expo;
  logic                                h_pass_bw40;
  logic                                h_pass_smooth;
  logic        [   USED_IDX_W:0]       h_ready_cnt;
  logic                                h_rd_en;
  logic        [ USED_IDX_W-1:0]       h_rd_tone;
  h_word_t                             h_rd_data;
  logic                                sigma2_valid;
  logic        [           31:0]       sigma2;
  logic        [      EXP_W-1:0]       sigma2_expo;
  logic        [    FLOOR_W-1:0]       sigma2_floor;
  logic                                pil_valid;
  pilot_h_t                            pil;

  // QR store
  logic                                qr_rd_en;
  logic                                qr_rd_bank;
  logic        [ USED_IDX_W-1:0]       qr_rd_tone;
  qr_word_t                            qr_rd_data;
  logic        [   QR_BANKS-1:0]       qr_ready;
  qr_info_t    [   QR_BANKS-1:0]       qr_info;
  logic                                qr_done;
  bank_hold_t                          det_hold;

  // tracking
  logic                                corr_valid;
  trk_corr_t                           corr;

  // LLRs
  logic                                llr_valid;
  llr_beat_t                           llr;
  logic                                credit_ret;
  logic                                err_valid;
  logic        [MAX_STREAMS-1:0][31:0] err_energy;

  oui_sync u_sync (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_smp_valid    (i_smp_valid),
      .i_smp_data     (i_smp_data),
      .i_cfg          (cfg),
      .i_arm          (arm),
      .i_hdr_accepted (hdr_accepted),
      .i_hdr_streams  (hdr_streams),
      .i_rot_valid    (rot_valid),
      .i_rot_data     (rot_data),
      .i_rot_idx      (rot_idx),
      .o_in_valid     (in_valid),
      .o_in_data      (in_data),
      .o_in_idx       (in_idx),
      .o_smp_err      (smp_err),
      .o_smp_clip     (smp_clip),
      .o_nco_clear    (nco_clear),
      .o_nco_load     (nco_load),
      .o_nco_fine     (nco_fine),
      .o_nco_freq     (nco_freq),
      .o_gain_lock    (o_gain_lock),
      .o_det_valid    (det_valid),
      .o_tim_valid    (tim_valid),
      .o_fine_valid   (fine_valid),
      .o_fine_angle   (fine_angle),
      .o_fail_valid   (fail_valid),
      .o_restart_valid(restart_valid),
      .o_info         (sync_info)
  );

  oui_cfo u_cfo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (in_valid),
      .i_in_data   (in_data),
      .i_in_idx    (in_idx),
      .i_nco_clear (nco_clear),
      .i_nco_load  (nco_load),
      .i_nco_fine  (nco_fine),
      .i_nco_freq  (nco_freq),
      .i_trim_valid(trim_valid),
      .i_trim_freq (trim_freq),
      .i_trim_idx  (trim_idx),
      .o_rot_valid (rot_valid),
      .o_rot_data  (rot_data),
      .o_rot_idx   (rot_idx)
  );

  oui_fft u_fft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rot_valid   (rot_valid),
      .i_rot_data    (rot_data),
      .i_rot_idx     (rot_idx),
      .i_desc_valid  (desc_valid),
      .o_desc_ready  (desc_ready),
      .i_desc        (desc),
      .o_tone_valid  (tone_valid),
      .o_tone        (tone),
      .o_flush_valid (flush_valid),
      .o_flush_desc  (flush_desc),
      .o_tb_sym_valid(tb_sym_valid),
      .o_tb_sym_desc (tb_sym_desc),
      .o_tb_sym_expo (tb_sym_expo),
      .i_tb_release  (tb_release),
      .i_tb_rd_en    (tb_rd_en),
      .i_tb_rd_bin   (tb_rd_bin),
      .o_tb_rd_data  (tb_rd_data),
      .o_tb_drop     (tb_drop),
      .o_tb_hold     (tb_hold)
  );

  oui_chest u_chest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tone_valid  (tone_valid),
      .i_tone        (tone),
      .i_fine_valid  (fine_valid),
      .i_fine_angle  (fine_angle),
      .i_train_valid (train_valid),
      .i_train       (train),
      .o_pass_valid  (h_pass_valid),
      .o_pass        (h_pass),
      .o_pass_mtf    (h_pass_mtf),
      .o_pass_expo   (h_pass_expo),
      .o_pass_bw40   (h_pass_bw40),
      .o_pass_smooth (h_pass_smooth),
      .o_ready_cnt   (h_ready_cnt),
      .i_h_rd_en     (h_rd_en),
      .i_h_rd_tone   (h_rd_tone),
      .o_h_rd_data   (h_rd_data),
      .o_sigma2_valid(sigma2_valid),
      .o_sigma2      (sigma2),
      .o_sigma2_expo (sigma2_expo),
      .o_sigma2_floor(sigma2_floor),
      .o_pil_valid   (pil_valid),
      .o_pil         (pil)
  );

  oui_sqrd u_sqrd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pass_valid  (h_pass_valid),
      .i_pass        (h_pass),
      .i_pass_mtf    (h_pass_mtf),
      .i_pass_expo   (h_pass_expo),
      .i_pass_bw40   (h_pass_bw40),
      .i_pass_smooth (h_pass_smooth),
      .i_ready_cnt   (h_ready_cnt),
      .o_h_rd_en     (h_rd_en),
      .o_h_rd_tone   (h_rd_tone),
      .i_h_rd_data   (h_rd_data),
      .i_sigma2_valid(sigma2_valid),
      .i_sigma2      (sigma2),
      .i_sigma2_expo (sigma2_expo),
      .i_sigma2_floor(sigma2_floor),
      .i_tb_hold     (tb_hold),
      .i_det_hold    (det_hold),
      .i_qr_rd_en    (qr_rd_en),
      .i_qr_rd_bank  (qr_rd_bank),
      .i_qr_rd_tone  (qr_rd_tone),
      .o_qr_rd_data  (qr_rd_data),
      .o_qr_ready    (qr_ready),
      .o_qr_info     (qr_info),
      .o_qr_done     (qr_done)
  );

  oui_trk u_trk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tone_valid(tone_valid),
      .i_tone      (tone),
      .i_pil_valid (pil_valid),
      .i_pil       (pil),
      .i_cfg       (cfg),
      .o_corr_valid(corr_valid),
      .o_corr      (corr),
      .o_trim_valid(trim_valid),
      .o_trim_freq (trim_freq),
      .o_trim_idx  (trim_idx),
      .o_slip_valid(slip_valid),
      .o_slip      (slip)
  );

  oui_det u_det (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tb_sym_valid(tb_sym_valid),
      .i_tb_sym_desc (tb_sym_desc),
      .i_tb_sym_expo (tb_sym_expo),
      .o_tb_release  (tb_release),
      .o_tb_rd_en    (tb_rd_en),
      .o_tb_rd_bin   (tb_rd_bin),
      .i_tb_rd_data  (tb_rd_data),
      .i_corr_valid  (corr_valid),
      .i_corr        (corr),
      .o_qr_rd_en    (qr_rd_en),
      .o_qr_rd_bank  (qr_rd_bank),
      .o_qr_rd_tone  (qr_rd_tone),
      .i_qr_rd_data  (qr_rd_data),
      .i_qr_ready    (qr_ready),
      .i_qr_info     (qr_info),
      .o_hold        (det_hold),
      .i_credit_ret  (credit_ret),
      .o_llr_valid   (llr_valid),
      .o_llr         (llr),
      .o_err_valid   (err_valid),
      .o_err_energy  (err_energy)
  );

  oui_ctl u_ctl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_cfg          (cfg),
      .o_arm          (arm),
      .i_in_valid     (in_valid),
      .i_in_idx       (in_idx),
      .i_smp_err      (smp_err),
      .i_smp_clip     (smp_clip),
      .i_gain_lock    (o_gain_lock),
      .i_det_valid    (det_valid),
      .i_tim_valid    (tim_valid),
      .i_fine_valid   (fine_valid),
      .i_fail_valid   (fail_valid),
      .i_restart_valid(restart_valid),
      .i_sync_info    (sync_info),
      .o_hdr_accepted (hdr_accepted),
      .o_hdr_streams  (hdr_streams),
      .o_desc_valid   (desc_valid),
      .i_desc_ready   (desc_ready),
      .o_desc         (desc),
      .i_flush_valid  (flush_valid),
      .i_flush_desc   (flush_desc),
      .i_tb_drop      (tb_drop),
      .o_train_valid  (train_valid),
      .o_train        (train),
      .i_slip_valid   (slip_valid),
      .i_slip         (slip),
      .i_qr_done      (qr_done),
      .i_llr_valid    (llr_valid),
      .i_llr          (llr),
      .o_credit_ret   (credit_ret),
      .i_err_valid    (err_valid),
      .i_err_energy   (err_energy),
      .i_hdr_valid    (i_hdr_valid),
      .o_hdr_ready    (o_hdr_ready),
      .i_hdr_tag      (i_hdr_tag),
      .i_hdr_ok       (i_hdr_ok),
      .i_hdr_nss      (i_hdr_nss),
      .i_hdr_mod      (i_hdr_mod),
      .i_hdr_len      (i_hdr_len),
      .o_llr_tvalid   (o_llr_tvalid),
      .i_llr_tready   (i_llr_tready),
      .o_llr_tdata    (o_llr_tdata),
      .o_llr_tuser    (o_llr_tuser),
      .o_llr_tlast    (o_llr_tlast),
      .i_apb_psel     (i_apb_psel),
      .i_apb_penable  (i_apb_penable),
      .i_apb_pwrite   (i_apb_pwrite),
      .i_apb_paddr    (i_apb_paddr),
      .i_apb_pwdata   (i_apb_pwdata),
      .i_apb_pstrb    (i_apb_pstrb),
      .i_apb_pprot    (i_apb_pprot),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq)
  );

`ifndef SYNTHESIS
  // The FFT queue must take long symbol 0 at once. A header outcome in the same cycle would
  // otherwise withdraw it after the model has given its QR pass a bank.
  a_ltf0_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (desc_valid && (desc.kind == SYM_LTF) && (desc.idx == '0)) |-> desc_ready);

  // A trim leaves within four samples of the last sample of its symbol's window. The NCO relies
  // on this to drop the last trim of a pre-empted packet before the next fine load.
  logic [SMP_IDX_W-1:0] trim_window_last;

  assign trim_window_last = trim_idx - SMP_IDX_W'(oui_trk_pkg::TRIM_LEAD - FFT_N + 1) -
      (slip_valid ? SMP_IDX_W'(slip) : '0);

  a_trim_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trim_valid |-> ((in_idx - trim_window_last) <= SMP_IDX_W'(4)));
`endif

endmodule
