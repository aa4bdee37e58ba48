// Synchronizer constants and types

package oui_sync_pkg;

  import oui_pkg::*;

  // lag-32 detector
  localparam int DET_LAG = 32;
  localparam int DET_WIN = 64;
  localparam int DET_SHIFT = 10;
  localparam int DET_C_W = 16;
  localparam int DET_P_W = 16;
  localparam int DET_SUM_W = 22;
  localparam int DET_NORM_W = 16;
  localparam int DET_THR_W = 16;
  localparam int DET_P_MIN = 64;
  localparam int PLATEAU_W = 8;
  localparam int PROD_W = 2 * SMP_W + 1;
  localparam int ACC_W = PROD_W + 2;

  // coarse CFO, in samples after detection
  localparam int COARSE_END = 64;
  localparam int COARSE_LOAD = 68;

  // fine timing
  localparam int TIM_TAPS = 64;
  localparam int TIM_HALF = TIM_TAPS / 2;
  localparam int TIM_W = 7;
  localparam int TIM_SHIFT = SMP_W - TIM_W;
  localparam int TIM_TERM_W = TIM_W + 2;
  localparam int TIM_HALF_W = TIM_TERM_W + 5;
  localparam int TIM_X_W = TIM_HALF_W + 1;
  localparam int TIM_SQ_W = 2 * TIM_X_W - 1;
  localparam int TIM_M_W = 30;
  localparam int TIM_E_W = 22;
  localparam int TIM_EN_W = 16;
  localparam int TIM_THR_MUL = 12;
  localparam int TIM_SEARCH = 384;
  localparam int TIM_SPAN = 8;
  localparam int TIM_MIN_LEAD = COARSE_LOAD + TIM_TAPS;
  localparam int TIM_EARLY_HIT = COARSE_LOAD - TIM_SPAN;

  // fine CFO, in packet samples
  localparam int FINE_LAG = 128;
  localparam int FINE_FIRST = 128;
  localparam int FINE_LAST = 255;
  localparam int FINE_SHIFT = 9;
  localparam int FINE_C_W = 17;
  localparam int FINE_SUM_W = 24;

  // angle to NCO increment, a turn is 2^ANGLE_W in angles and 2^NCO_W in increments
  localparam int COARSE_GAIN = NCO_W - ANGLE_W - $clog2(DET_LAG);
  localparam int FINE_GAIN = NCO_W - ANGLE_W - $clog2(FINE_LAG);

  // re-arm after a false alarm, in samples
  localparam int REARM_DELAY = 4;

  // restart on a stronger packet, in samples after the decision sample
  localparam int RESTART_DELAY = 4;
  localparam int RATIO_W = 4;
  localparam int SETTLE_W = 16;

  // restart tests, thresholds in the units of det_thr
  localparam int PERIODIC_THR = 'h6000;
  localparam int DOMINANT_RUN = 32;
  localparam int DOMINANT_W = $clog2(DOMINANT_RUN + 1);

  // The training span starts 32 samples before the guard interval of MTF symbol 1, the first
  // that repeats the end of the symbol before it, to leave room for the channel's delay spread.
  localparam int TRAIN_START = MTF_START + MTF_LEN - 32;

  // end of the MTF of a packet with two and four long training symbols, in packet samples
  localparam int TRAIN_END_2 = MTF_START + 2 * MTF_LEN;
  localparam int TRAIN_END_4 = MTF_START + 4 * MTF_LEN;

  // shared CORDIC
  localparam int CORDIC_IN_W = 24;

  // reduced sample for fine timing
  typedef struct packed {
    logic signed [TIM_W-1:0] re;
    logic signed [TIM_W-1:0] im;
  } tim_sample_t;

  typedef tim_sample_t [NUM_ANT-1:0] tim_set_t;

  // per-sample settings captured with o_in_valid
  typedef struct packed {
    logic [SMP_IDX_W-1:0] idx;
    logic                 search;
    logic                 epoch;
    logic                 bw40;
    logic [DET_THR_W-1:0] thr;
    logic [PLATEAU_W-1:0] plateau;
    logic [RATIO_W-1:0]   ratio;
  } det_meta_t;

endpackage
