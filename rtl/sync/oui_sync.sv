// Packet synchronizer

module oui_sync
  import oui_pkg::*;
  import oui_sync_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_smp_valid,
    input  logic        [  NUM_ANT-1:0][2*SMP_W-1:0] i_smp_data,
    input  cfg_t                                     i_cfg,
    input  logic                                     i_arm,
    input  logic                                     i_hdr_accepted,
    input  logic        [    NSS_W-1:0]              i_hdr_streams,
    input  logic                                     i_rot_valid,
    input  smp_set_t                                 i_rot_data,
    input  logic        [SMP_IDX_W-1:0]              i_rot_idx,
    output logic                                     o_in_valid,
    output smp_set_t                                 o_in_data,
    output logic        [SMP_IDX_W-1:0]              o_in_idx,
    output logic                                     o_smp_err,
    output logic                                     o_smp_clip,
    output logic                                     o_nco_clear,
    output logic                                     o_nco_load,
    output logic                                     o_nco_fine,
    output logic signed [    NCO_W-1:0]              o_nco_freq,
    output logic                                     o_gain_lock,
    output logic                                     o_det_valid,
    output logic                                     o_tim_valid,
    output logic                                     o_fine_valid,
    output logic signed [  ANGLE_W-1:0]              o_fine_angle,
    output logic                                     o_fail_valid,
    output logic                                     o_restart_valid,
    output sync_info_t                               o_info
);

  // input stage
  logic                          accept;
  logic        [  SMP_IDX_W-1:0] accept_index;

  // detector
  det_meta_t                     meta;
  logic                          det_valid;
  det_meta_t                     det_meta;
  logic                          det_ok;
  logic                          det_periodic;
  logic                          det_dominant;
  logic signed [  DET_SUM_W-1:0] det_c_re;
  logic signed [  DET_SUM_W-1:0] det_c_im;
  logic        [  DET_SUM_W-1:0] det_p;

  // fine timing and fine CFO
  logic                          abort;
  logic                          tim_start;
  logic        [  SMP_IDX_W-1:0] tim_start_index;
  logic                          tim_bw40;
  logic                          tim_open;
  logic        [  SMP_IDX_W-1:0] tim_open_index;
  logic                          tim_done;
  logic                          tim_found;
  logic        [  SMP_IDX_W-1:0] tim_p0;
  logic        [  SMP_IDX_W-1:0] tim_decide_index;
  logic                          tim_early_fail;
  logic                          fine_start;
  logic        [  SMP_IDX_W-1:0] fine_p0;
  logic                          fine_done;
  logic signed [ FINE_SUM_W-1:0] fine_re;
  logic signed [ FINE_SUM_W-1:0] fine_im;

  // shared CORDIC
  logic                          cordic_in_valid;
  logic signed [CORDIC_IN_W-1:0] cordic_re;
  logic signed [CORDIC_IN_W-1:0] cordic_im;
  logic                          cordic_out_valid;
  logic signed [    ANGLE_W-1:0] cordic_angle;
  // The magnitude output is left open because only angles are needed here.
  // verilator lint_off UNUSEDSIGNAL
  logic        [  CORDIC_IN_W:0] cordic_mag;
  // verilator lint_on UNUSEDSIGNAL

  oui_sync_in u_in (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_smp_valid   (i_smp_valid),
      .i_smp_data    (i_smp_data),
      .o_accept      (accept),
      .o_accept_index(accept_index),
      .o_in_valid    (o_in_valid),
      .o_in_data     (o_in_data),
      .o_in_idx      (o_in_idx),
      .o_smp_err     (o_smp_err),
      .o_smp_clip    (o_smp_clip)
  );

  oui_sync_acorr u_acorr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_in_valid(o_in_valid),
      .i_in_data (o_in_data),
      .i_meta    (meta),
      .o_valid   (det_valid),
      .o_meta    (det_meta),
      .o_ok      (det_ok),
      .o_periodic(det_periodic),
      .o_dominant(det_dominant),
      .o_c_re    (det_c_re),
      .o_c_im    (det_c_im),
      .o_p       (det_p)
  );

  oui_sync_tim u_tim (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rot_valid   (i_rot_valid),
      .i_rot_data    (i_rot_data),
      .i_rot_idx     (i_rot_idx),
      .i_start       (tim_start),
      .i_start_index (tim_start_index),
      .i_bw40        (tim_bw40),
      .i_open        (tim_open),
      .i_open_index  (tim_open_index),
      .i_abort       (abort),
      .o_done        (tim_done),
      .o_found       (tim_found),
      .o_p0          (tim_p0),
      .o_decide_index(tim_decide_index),
      .o_early_fail  (tim_early_fail)
  );

  oui_sync_fcfo u_fcfo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rot_valid(i_rot_valid),
      .i_rot_data (i_rot_data),
      .i_rot_idx  (i_rot_idx),
      .i_start    (fine_start),
      .i_p0       (fine_p0),
      .i_abort    (abort),
      .o_done     (fine_done),
      .o_sum_re   (fine_re),
      .o_sum_im   (fine_im)
  );

  oui_cordic #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (14)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_in_valid),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .o_valid(cordic_out_valid),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  oui_sync_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_arm             (i_arm),
      .i_hdr_accepted    (i_hdr_accepted),
      .i_hdr_streams     (i_hdr_streams),
      .i_accept          (accept),
      .i_accept_index    (accept_index),
      .i_in_valid        (o_in_valid),
      .i_in_idx          (o_in_idx),
      .o_meta            (meta),
      .i_det_valid       (det_valid),
      .i_det_meta        (det_meta),
      .i_det_ok          (det_ok),
      .i_det_periodic    (det_periodic),
      .i_det_dominant    (det_dominant),
      .i_det_c_re        (det_c_re),
      .i_det_c_im        (det_c_im),
      .i_det_p           (det_p),
      .o_abort           (abort),
      .o_tim_start       (tim_start),
      .o_tim_start_index (tim_start_index),
      .o_tim_bw40        (tim_bw40),
      .o_tim_open        (tim_open),
      .o_tim_open_index  (tim_open_index),
      .i_tim_done        (tim_done),
      .i_tim_found       (tim_found),
      .i_tim_p0          (tim_p0),
      .i_tim_decide_index(tim_decide_index),
      .i_tim_early_fail  (tim_early_fail),
      .o_fine_start      (fine_start),
      .o_fine_p0         (fine_p0),
      .i_fine_done       (fine_done),
      .i_fine_re         (fine_re),
      .i_fine_im         (fine_im),
      .o_cordic_valid    (cordic_in_valid),
      .o_cordic_re       (cordic_re),
      .o_cordic_im       (cordic_im),
      .i_cordic_valid    (cordic_out_valid),
      .i_cordic_angle    (cordic_angle),
      .o_nco_clear       (o_nco_clear),
      .o_nco_load        (o_nco_load),
      .o_nco_fine        (o_nco_fine),
      .o_nco_freq        (o_nco_freq),
      .o_gain_lock       (o_gain_lock),
      .o_det_valid       (o_det_valid),
      .o_tim_valid       (o_tim_valid),
      .o_fine_valid      (o_fine_valid),
      .o_fine_angle      (o_fine_angle),
      .o_fail_valid      (o_fail_valid),
      .o_restart_valid   (o_restart_valid),
      .o_info            (o_info)
  );

endmodule
