// Synchronizer and derotator test harness

module tb_sync_top
  import oui_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_smp_valid,
    input  logic        [  NUM_ANT-1:0][2*SMP_W-1:0] i_smp_data,
    input  logic                                     i_enable,
    input  logic                                     i_bw40,
    input  logic        [         15:0]              i_det_thr,
    input  logic        [          7:0]              i_plateau_len,
    input  logic        [          3:0]              i_restart_ratio,
    input  logic        [         15:0]              i_agc_settle,
    input  logic                                     i_arm,
    input  logic                                     i_hdr_accepted,
    input  logic        [          1:0]              i_hdr_streams,
    input  logic                                     i_trim_valid,
    input  logic signed [    NCO_W-1:0]              i_trim_freq,
    input  logic        [SMP_IDX_W-1:0]              i_trim_idx,
    output logic                                     o_in_valid,
    output logic        [  NUM_ANT-1:0][2*SMP_W-1:0] o_in_data,
    output logic        [SMP_IDX_W-1:0]              o_in_idx,
    output logic                                     o_smp_err,
    output logic                                     o_smp_clip,
    output logic                                     o_nco_clear,
    output logic                                     o_nco_load,
    output logic                                     o_nco_fine,
    output logic signed [    NCO_W-1:0]              o_nco_freq,
    output logic                                     o_rot_valid,
    output logic        [  NUM_ANT-1:0][2*SMP_W-1:0] o_rot_data,
    output logic        [SMP_IDX_W-1:0]              o_rot_idx,
    output logic                                     o_gain_lock,
    output logic                                     o_det_valid,
    output logic                                     o_tim_valid,
    output logic                                     o_fine_valid,
    output logic signed [  ANGLE_W-1:0]              o_fine_angle,
    output logic                                     o_fail_valid,
    output logic                                     o_restart_valid,
    output logic        [SMP_IDX_W-1:0]              o_info_p0,
    output logic        [         31:0]              o_info_power,
    output logic signed [    NCO_W-1:0]              o_info_coarse,
    output logic signed [    NCO_W-1:0]              o_info_fine
);

  cfg_t       cfg;
  smp_set_t   in_data;
  smp_set_t   rot_data;
  sync_info_t info;

  // drive the configuration fields under test
  always_comb begin
    cfg               = '0;
    cfg.enable        = i_enable;
    cfg.bw40          = i_bw40;
    cfg.det_thr       = i_det_thr;
    cfg.plateau_len   = i_plateau_len;
    cfg.restart_ratio = i_restart_ratio;
    cfg.agc_settle    = i_agc_settle;
  end

  oui_sync u_sync (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_smp_valid    (i_smp_valid),
      .i_smp_data     (i_smp_data),
      .i_cfg          (cfg),
      .i_arm          (i_arm),
      .i_hdr_accepted (i_hdr_accepted),
      .i_hdr_streams  (i_hdr_streams),
      .i_rot_valid    (o_rot_valid),
      .i_rot_data     (rot_data),
      .i_rot_idx      (o_rot_idx),
      .o_in_valid     (o_in_valid),
      .o_in_data      (in_data),
      .o_in_idx       (o_in_idx),
      .o_smp_err      (o_smp_err),
      .o_smp_clip     (o_smp_clip),
      .o_nco_clear    (o_nco_clear),
      .o_nco_load     (o_nco_load),
      .o_nco_fine     (o_nco_fine),
      .o_nco_freq     (o_nco_freq),
      .o_gain_lock    (o_gain_lock),
      .o_det_valid    (o_det_valid),
      .o_tim_valid    (o_tim_valid),
      .o_fine_valid   (o_fine_valid),
      .o_fine_angle   (o_fine_angle),
      .o_fail_valid   (o_fail_valid),
      .o_restart_valid(o_restart_valid),
      .o_info         (info)
  );

  oui_cfo u_cfo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (o_in_valid),
      .i_in_data   (in_data),
      .i_in_idx    (o_in_idx),
      .i_nco_clear (o_nco_clear),
      .i_nco_load  (o_nco_load),
      .i_nco_fine  (o_nco_fine),
      .i_nco_freq  (o_nco_freq),
      .i_trim_valid(i_trim_valid),
      .i_trim_freq (i_trim_freq),
      .i_trim_idx  (i_trim_idx),
      .o_rot_valid (o_rot_valid),
      .o_rot_data  (rot_data),
      .o_rot_idx   (o_rot_idx)
  );

  assign o_in_data     = in_data;
  assign o_rot_data    = rot_data;
  assign o_info_p0     = info.p0;
  assign o_info_power  = info.power;
  assign o_info_coarse = info.coarse_freq;
  assign o_info_fine   = info.fine_freq;

endmodule
