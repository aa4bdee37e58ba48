// Control unit

module oui_ctl
  import oui_pkg::*;
  import oui_ctl_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    output cfg_t                                o_cfg,
    output logic                                o_arm,
    // samples and sync
    input  logic                                i_in_valid,
    input  logic        [  SMP_IDX_W-1:0]       i_in_idx,
    input  logic                                i_smp_err,
    input  logic                                i_smp_clip,
    input  logic                                i_gain_lock,
    input  logic                                i_det_valid,
    input  logic                                i_tim_valid,
    input  logic                                i_fine_valid,
    input  logic                                i_fail_valid,
    input  logic                                i_restart_valid,
    input  sync_info_t                          i_sync_info,
    output logic                                o_hdr_accepted,
    output logic        [      NSS_W-1:0]       o_hdr_streams,
    // descriptors
    output logic                                o_desc_valid,
    input  logic                                i_desc_ready,
    output sym_desc_t                           o_desc,
    input  logic                                i_flush_valid,
    input  sym_desc_t                           i_flush_desc,
    input  logic                                i_tb_drop,
    output logic                                o_train_valid,
    output train_done_t                         o_train,
    input  logic                                i_slip_valid,
    input  logic signed [            1:0]       i_slip,
    input  logic                                i_qr_done,
    // LLR beats
    input  logic                                i_llr_valid,
    input  llr_beat_t                           i_llr,
    output logic                                o_credit_ret,
    input  logic                                i_err_valid,
    input  logic        [MAX_STREAMS-1:0][31:0] i_err_energy,
    // header return
    input  logic                                i_hdr_valid,
    output logic                                o_hdr_ready,
    input  logic        [      TAG_W-1:0]       i_hdr_tag,
    input  logic                                i_hdr_ok,
    input  logic        [            2:0]       i_hdr_nss,
    input  logic        [            1:0]       i_hdr_mod,
    input  logic        [      LEN_W-1:0]       i_hdr_len,
    // AXI4-Stream
    output logic                                o_llr_tvalid,
    input  logic                                i_llr_tready,
    output logic        [ LLR_DATA_W-1:0]       o_llr_tdata,
    output logic        [ LLR_USER_W-1:0]       o_llr_tuser,
    output logic                                o_llr_tlast,
    // APB4
    input  logic                                i_apb_psel,
    input  logic                                i_apb_penable,
    input  logic                                i_apb_pwrite,
    input  logic        [           11:0]       i_apb_paddr,
    input  logic        [           31:0]       i_apb_pwdata,
    input  logic        [            3:0]       i_apb_pstrb,
    input  logic        [            2:0]       i_apb_pprot,
    output logic        [           31:0]       o_apb_prdata,
    output logic                                o_apb_pready,
    output logic                                o_apb_pslverr,
    // interrupt
    output logic                                o_irq
);

  cfg_t                        cfg;

  // sequencer to header block
  logic                        header_start;
  logic        [    TAG_W-1:0] header_start_tag;
  logic        [SMP_IDX_W-1:0] header_start_p0;
  logic                        header_cancel;
  logic                        header_result_valid;
  hdr_result_e                 header_result;
  hdr_info_t                   header_info;
  logic        [    TAG_W-1:0] header_tag;
  logic                        header_discard;
  logic                        header_awaited;

  // status
  logic                        end_valid;
  logic        [    TAG_W-1:0] end_tag;
  end_cause_e                  end_cause;
  logic                        busy;
  logic                        llr_overflow;
  logic                        llr_pending;

  oui_ctl_seq u_seq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_bw40               (cfg.bw40),
      .i_gi_short           (cfg.gi_short),
      .i_smooth             (cfg.smooth),
      .i_sigma2_floor       (cfg.sigma2_floor),
      .i_llr_scale          (cfg.llr_scale),
      .o_arm                (o_arm),
      .i_in_valid           (i_in_valid),
      .i_in_idx             (i_in_idx),
      .i_gain_lock          (i_gain_lock),
      .i_det_valid          (i_det_valid),
      .i_tim_valid          (i_tim_valid),
      .i_fail_valid         (i_fail_valid),
      .i_restart_valid      (i_restart_valid),
      .i_p0                 (i_sync_info.p0),
      .o_desc_valid         (o_desc_valid),
      .i_desc_ready         (i_desc_ready),
      .o_desc               (o_desc),
      .i_flush_valid        (i_flush_valid),
      .i_flush_tag          (i_flush_desc.ctx.tag),
      .i_flush_kind         (i_flush_desc.kind),
      .o_train_valid        (o_train_valid),
      .o_train              (o_train),
      .i_slip_valid         (i_slip_valid),
      .i_slip               (i_slip),
      .o_header_start       (header_start),
      .o_header_tag         (header_start_tag),
      .o_header_p0          (header_start_p0),
      .o_header_cancel      (header_cancel),
      .i_header_result_valid(header_result_valid),
      .i_header_result      (header_result),
      .i_header_info        (header_info),
      .o_hdr_accepted       (o_hdr_accepted),
      .o_hdr_streams        (o_hdr_streams),
      .o_end_valid          (end_valid),
      .o_end_tag            (end_tag),
      .o_end_cause          (end_cause),
      .o_busy               (busy)
  );

  oui_ctl_hdr u_hdr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_in_valid    (i_in_valid),
      .i_in_idx      (i_in_idx),
      .i_start       (header_start),
      .i_start_tag   (header_start_tag),
      .i_start_p0    (header_start_p0),
      .i_cancel      (header_cancel),
      .i_hdr_valid   (i_hdr_valid),
      .o_hdr_ready   (o_hdr_ready),
      .i_hdr_tag     (i_hdr_tag),
      .i_hdr_ok      (i_hdr_ok),
      .i_hdr_nss     (i_hdr_nss),
      .i_hdr_mod     (i_hdr_mod),
      .i_hdr_len     (i_hdr_len),
      .o_result_valid(header_result_valid),
      .o_result      (header_result),
      .o_info        (header_info),
      .o_tag         (header_tag),
      .o_discard     (header_discard),
      .o_awaited     (header_awaited)
  );

  oui_ctl_llr_buf u_llr_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_llr_valid (i_llr_valid),
      .i_llr       (i_llr),
      .o_credit_ret(o_credit_ret),
      .o_tvalid    (o_llr_tvalid),
      .i_tready    (i_llr_tready),
      .o_tdata     (o_llr_tdata),
      .o_tuser     (o_llr_tuser),
      .o_tlast     (o_llr_tlast),
      .o_overflow  (llr_overflow),
      .o_pending   (llr_pending)
  );

  oui_ctl_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_psel      (i_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr),
      .i_apb_pwdata    (i_apb_pwdata),
      .i_apb_pstrb     (i_apb_pstrb),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pready    (o_apb_pready),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_cfg           (cfg),
      .i_busy          (busy),
      .i_header_wait   (header_awaited),
      .i_gain_lock     (i_gain_lock),
      .i_llr_pending   (llr_pending),
      .i_end_valid     (end_valid),
      .i_end_tag       (end_tag),
      .i_end_cause     (end_cause),
      .i_header_accept (header_result_valid && (header_result == HDR_ACCEPTED)),
      .i_header_tag    (header_tag),
      .i_header_info   (header_info),
      .i_header_discard(header_discard),
      .i_det_valid     (i_det_valid),
      .i_tim_valid     (i_tim_valid),
      .i_fine_valid    (i_fine_valid),
      .i_sync_power    (i_sync_info.power),
      .i_coarse_freq   (i_sync_info.coarse_freq),
      .i_fine_freq     (i_sync_info.fine_freq),
      .i_err_valid     (i_err_valid),
      .i_err_energy    (i_err_energy),
      .i_tb_drop       (i_tb_drop),
      .i_smp_err       (i_smp_err),
      .i_smp_clip      (i_smp_clip),
      .i_llr_overflow  (llr_overflow),
      .o_irq           (o_irq)
  );

  assign o_cfg = cfg;

  // Protection type has no effect, the QR completion is taken for status with the complete
  // register map, and the sequencer needs only the tag and kind of a flushed symbol.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_apb_pprot, i_qr_done, i_flush_desc};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
