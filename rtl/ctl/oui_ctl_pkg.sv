// Control unit types and constants

package oui_ctl_pkg;

  import oui_pkg::*;

  // sequencer timing in samples
  localparam int DESCRIPTOR_LEAD = 8;
  localparam int LTF_WINDOW_0 = -WIN_BACKOFF;
  localparam int LTF_WINDOW_1 = LTF_LEN - WIN_BACKOFF;
  localparam int HEADER_WINDOW_0 = HDR_START + GI_LONG - WIN_BACKOFF;
  localparam int LAST_SAMPLE_OFFSET = FFT_N + WIN_BACKOFF - 1;
  localparam int HEADER_DEADLINE_SAMPLE = MTF_START + MTF_LEN - 1;

  // cycles from the port strobe to i_in_valid
  localparam int IN_LAT = 1;

  // Present a descriptor after the sample before its issue sample. oui_sync reports an abort
  // with the i_in_valid of the deciding sample, and the descriptors due on that sample must
  // already be out by then.
  localparam int ISSUE_ADVANCE = 1;

  localparam int DEADLINE_W = 8;
  localparam int COUNT_W = 16;
  localparam int LTF_COUNT_W = 3;

  // packet end causes, as in LAST_PKT.CAUSE
  typedef enum logic [2:0] {
    CAUSE_COMPLETED   = 3'd0,
    CAUSE_FALSE_ALARM = 3'd1,
    CAUSE_PREEMPTED   = 3'd2,
    CAUSE_HDR_INVALID = 3'd3,
    CAUSE_UNSUPPORTED = 3'd4,
    CAUSE_HDR_TIMEOUT = 3'd5
  } end_cause_e;

  // header-return outcomes
  typedef enum logic [1:0] {
    HDR_ACCEPTED    = 2'd0,
    HDR_INVALID     = 2'd1,
    HDR_UNSUPPORTED = 2'd2,
    HDR_TIMEOUT     = 2'd3
  } hdr_result_e;

  // accepted header
  typedef struct packed {
    logic [2:0]       nss;
    mod_e             modu;
    logic [LEN_W-1:0] len;
  } hdr_info_t;

  // register offsets, in 32-bit words
  localparam int REG_ADDR_W = 10;

  typedef enum logic [REG_ADDR_W-1:0] {
    REG_ID            = 10'h000,
    REG_VERSION       = 10'h001,
    REG_BUILD         = 10'h002,
    REG_CTRL          = 10'h004,
    REG_DET_THR       = 10'h005,
    REG_PLATEAU_LEN   = 10'h006,
    REG_RESTART_RATIO = 10'h007,
    REG_AGC_SETTLE    = 10'h008,
    REG_SIGMA2_FLOOR  = 10'h009,
    REG_LLR_SCALE     = 10'h00A,
    REG_LOOP_GAIN     = 10'h00B,
    REG_STATUS        = 10'h010,
    REG_LAST_PKT      = 10'h011,
    REG_LAST_HDR      = 10'h012,
    REG_SYNC_POWER    = 10'h013,
    REG_COARSE_FREQ   = 10'h014,
    REG_FINE_FREQ     = 10'h015,
    REG_IRQ_STATUS    = 10'h018,
    REG_IRQ_ENABLE    = 10'h019,
    REG_DROP_CNT      = 10'h01C,
    REG_DISCARD_CNT   = 10'h01D,
    REG_CLIP_CNT      = 10'h01E,
    REG_CNT_CLEAR     = 10'h01F,
    REG_ERR_ENERGY0   = 10'h020,
    REG_ERR_ENERGY1   = 10'h021,
    REG_ERR_ENERGY2   = 10'h022,
    REG_ERR_ENERGY3   = 10'h023
  } reg_addr_e;

  // identification
  localparam logic [31:0] ID_VALUE = 32'h4F55_5258;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // reset values
  localparam logic [15:0] DET_THR_RESET = 16'h1800;
  localparam logic [7:0] PLATEAU_LEN_RESET = 8'd32;
  localparam logic [3:0] RESTART_RATIO_RESET = 4'd3;
  localparam logic [15:0] AGC_SETTLE_RESET = 16'd64;
  localparam logic [FLOOR_W-1:0] SIGMA2_FLOOR_RESET = FLOOR_W'(16);
  localparam logic [SCALE_W-1:0] LLR_SCALE_RESET = SCALE_W'(32);
  localparam logic [7:0] LOOP_GAIN_RESET = 8'h99;

  // interrupt bits
  localparam int IRQ_W = 7;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ABORT = 1;
  localparam int IRQ_FALSE_ALARM = 2;
  localparam int IRQ_OVERFLOW = 3;
  localparam int IRQ_HDR_DISCARD = 4;
  localparam int IRQ_SMP_ERR = 5;
  localparam int IRQ_LLR_OVF = 6;

  // counter clear bits
  localparam int CLEAR_DROP = 0;
  localparam int CLEAR_DISCARD = 1;
  localparam int CLEAR_CLIP = 2;

endpackage
