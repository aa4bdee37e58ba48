// Reference model imports

package oui_dpi_pkg;

  // look up register symbols
  import "DPI-C" function int unsigned oui_regs_hdr(
    input  string name,
    output int    found
  );

  // set up the scenario
  import "DPI-C" function void oui_dpi_scn_reset(input int seed);
  import "DPI-C" function void oui_dpi_scn_noise(input int level_x100);
  import "DPI-C" function void oui_dpi_scn_gap(input int n_smp);
  import "DPI-C" function void oui_dpi_scn_agc(
    input int enable,
    input int target_x100
  );
  import "DPI-C" function void oui_dpi_scn_strobe(
    input int mode,
    input int extra_max
  );
  import "DPI-C" function void oui_dpi_scn_overlap(input int n_smp);
  import "DPI-C" function void oui_dpi_scn_delay_spread(input int ns);
  import "DPI-C" function void oui_dpi_scn_tx_gain(
    input int tx,
    input int gain_x1000
  );
  import "DPI-C" function void oui_dpi_scn_hdr_plan(
    input int pkt,
    input int outcome
  );
  import "DPI-C" function void oui_dpi_scn_cfg(
    input int enable,
    input int bw40,
    input int gi_short,
    input int smooth,
    input int det_thr,
    input int plateau_len,
    input int sigma2_floor,
    input int llr_scale,
    input int restart_ratio,
    input int agc_settle,
    input int loop_gain
  );
  import "DPI-C" function int oui_dpi_scn_packet(
    input int bw40,
    input int gi_short,
    input int nss,
    input int modu,
    input int len,
    input int chan,
    input int chan_seed,
    input int snr_x100,
    input int level_x100,
    input int cfo_hz,
    input int cfo_ltf_hz,
    input int sfo_ppm_x100,
    input int data_seed
  );

  // The stream is built on the first call of this group.
  import "DPI-C" function int oui_dpi_scn_len();
  import "DPI-C" function void oui_dpi_scn_sample(
    input int n,
    output bit [95:0] smp
  );
  import "DPI-C" function int oui_dpi_scn_gap_cycles(input int n);
  import "DPI-C" function int oui_dpi_scn_info(
    input  int pkt,
    output int hdr_bits
  );
  import "DPI-C" function int oui_dpi_scn_cfg_write(
    input  int i,
    output int smp,
    output int bw40,
    output int gi_short
  );

  // run the lockstep receiver
  import "DPI-C" function void oui_dpi_rx_reset(
    input int max_streams,
    input int bw40_en
  );
  import "DPI-C" function void oui_dpi_rx_cfg(
    input int enable,
    input int bw40,
    input int gi_short,
    input int smooth,
    input int det_thr,
    input int plateau_len,
    input int sigma2_floor,
    input int llr_scale,
    input int restart_ratio,
    input int agc_settle,
    input int loop_gain
  );
  import "DPI-C" function void oui_dpi_rx_push(input int n, input bit [95:0] smp);
  import "DPI-C" function int oui_dpi_rx_hdr(
    input int tag,
    input int ok,
    input int nss,
    input int modu,
    input int len
  );
  import "DPI-C" function int oui_dpi_rx_hdr_strobe(
    input int tag,
    input int ok,
    input int nss,
    input int modu,
    input int len
  );
  import "DPI-C" function void oui_dpi_rx_hdr_timeout();
  import "DPI-C" function int oui_dpi_rx_det_edge(input int det_smp);
  import "DPI-C" function void oui_dpi_rx_keep(
    input int kind,
    input int keep
  );

  // pop expected beats and records
  import "DPI-C" function int oui_dpi_rx_beat(
    output bit [35:0] data,
    output bit [25:0] user,
    output bit last
  );
  import "DPI-C" function int oui_dpi_rx_rec(
    input  int kind,
    output int smp,
    output int n
  );
  import "DPI-C" function int oui_dpi_rx_rec_val(input int j);

  // Keep these values equal to the model's oui_rec_kind.
  typedef enum int {
    REC_DET       = 0,
    REC_TIM       = 1,
    REC_COARSE    = 2,
    REC_FINE      = 3,
    REC_FAIL      = 4,
    REC_NCO_CLEAR = 5,
    REC_DESC      = 6,
    REC_TONE      = 7,
    REC_FLUSH     = 8,
    REC_TB_SYM    = 9,
    REC_TRAIN     = 10,
    REC_TRIM      = 11,
    REC_SLIP      = 12,
    REC_CORR      = 13,
    REC_H_PASS    = 14,
    REC_SIGMA2    = 15,
    REC_PIL       = 16,
    REC_QR        = 17,
    REC_LLR       = 18,
    REC_HDR_RET   = 19,
    REC_GAIN      = 20,
    REC_SYM       = 21,
    REC_PKT       = 22,
    REC_ROT       = 23,
    REC_RESTART   = 24
  } rec_kind_e;

  // planned header outcomes
  localparam int HDR_PLAN_ACCEPT = 0;
  localparam int HDR_PLAN_INVALID = 1;
  localparam int HDR_PLAN_UNSUPPORTED = 2;
  localparam int HDR_PLAN_ZERO_LEN = 3;
  localparam int HDR_PLAN_TIMEOUT = 4;

  // packet end causes
  localparam int PKT_OK = 0;
  localparam int PKT_FALSE_ALARM = 1;
  localparam int PKT_PREEMPTED = 2;
  localparam int PKT_HDR_INVALID = 3;
  localparam int PKT_UNSUPPORTED = 4;
  localparam int PKT_HDR_TIMEOUT = 5;

endpackage
