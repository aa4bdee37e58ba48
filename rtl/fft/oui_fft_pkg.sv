// FFT internal types

package oui_fft_pkg;

  import oui_pkg::*;

  // input FIFO and descriptor queue
  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int SET_W = NUM_ANT * 2 * SMP_W;
  localparam int DESC_DEPTH = 2;
  localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int DESC_PTR_W = $clog2(DESC_DEPTH);

  // frames of four interleaved antennas
  localparam int ANT_W = $clog2(NUM_ANT);
  localparam int FRAME_LEN = NUM_ANT * FFT_N;
  localparam int FRAME_W = $clog2(FRAME_LEN);
  localparam int STAGES = BIN_W;

  // data widths by level, level s after butterfly stage s
  localparam int LEVEL0_W = SMP_W;
  localparam int LEVEL_BASE_W = SMP_W + 1;
  localparam int FINAL_W = LEVEL_BASE_W + STAGES;

  // block exponent
  localparam int ENERGY_W = 2 * SMP_W + FRAME_W;
  localparam int EXPO_MAX = 4;
  localparam int EXPO_THR0 = 26;
  localparam int EXPO_STEP = 2;
  localparam int TONE_MAX = 2 ** (TONE_W - 1) - 1;

  // width at the output of butterfly stage s
  function automatic int level_w(int s);
    return (s == 0) ? LEVEL0_W : LEVEL_BASE_W + s;
  endfunction

  // delay of butterfly stage s, in values of four antennas
  function automatic int stage_delay(int s);
    return NUM_ANT * (2 ** (STAGES - s));
  endfunction

  // frame position of the first value seen at the input of stage s after reset
  function automatic int stage_pos_init(int s);
    return (2 ** (FRAME_W + 1 - s)) % FRAME_LEN;
  endfunction

  // bit-reversed bin
  function automatic logic [BIN_W-1:0] bitrev(logic [BIN_W-1:0] q);
    logic [BIN_W-1:0] r;
    for (int i = 0; i < BIN_W; i++) r[i] = q[BIN_W-1-i];
    return r;
  endfunction

endpackage
