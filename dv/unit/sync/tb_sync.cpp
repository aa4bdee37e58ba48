// Synchronizer unit testbench driver

#include <cmath>
#include <cstdio>
#include <random>

#include "Vtb_sync_top.h"
#include "tb_run.h"
#include "verilated.h"

static Vtb_sync_top* dut;
static FILE* out;
static unsigned long cycle = 0;
static int last_lock = 0;
static int last_coarse = 0;
static int quiet = 0;
static int arm_with_strobe = 0;
static int header_due = 0;
static int header_accepted = 0;
static int header_streams = 0;

static int sext(unsigned v, int w) { return (int)(v << (32 - w)) >> (32 - w); }

// log the outputs of the cycle, then step the clock
static void tick() {
  dut->i_clk = 0;
  dut->eval();

  // log the input stage, in full or its NCO events only
  if (dut->o_in_valid && quiet == 1) {
    fprintf(out, "K %lu %u %d %d %d %d\n", cycle, dut->o_in_idx, dut->o_nco_clear, dut->o_nco_load,
            dut->o_nco_fine, sext(dut->o_nco_freq, 24));
  }
  if (dut->o_in_valid && (!quiet || (quiet == 2 && (dut->o_nco_clear || dut->o_nco_load)))) {
    fprintf(out, "I %lu %u %d %d %d %d", cycle, dut->o_in_idx, dut->o_smp_clip, dut->o_nco_clear,
            dut->o_nco_load, dut->o_nco_fine);
    fprintf(out, " %d", sext(dut->o_nco_freq, 24));
    for (int a = 0; a < 4; a++) {
      unsigned long long bits = 0;
      for (int b = 0; b < 24; b++) {
        int pos = 24 * a + b;
        if ((dut->o_in_data[pos / 32] >> (pos % 32)) & 1) bits |= 1ull << b;
      }
      fprintf(out, " %d %d", sext((bits >> 12) & 0xfff, 12), sext(bits & 0xfff, 12));
    }
    fprintf(out, "\n");
  }
  // log the derotated samples
  if (dut->o_rot_valid && !quiet) {
    fprintf(out, "O %lu %u", cycle, dut->o_rot_idx);
    for (int a = 0; a < 4; a++) {
      unsigned long long bits = 0;
      for (int b = 0; b < 24; b++) {
        int pos = 24 * a + b;
        if ((dut->o_rot_data[pos / 32] >> (pos % 32)) & 1) bits |= 1ull << b;
      }
      fprintf(out, " %d %d", sext((bits >> 12) & 0xfff, 12), sext(bits & 0xfff, 12));
    }
    fprintf(out, "\n");
  }
  // log the sync events
  if (dut->o_smp_err) fprintf(out, "ERR %lu\n", cycle);
  if (dut->o_det_valid) fprintf(out, "DET %lu %u\n", cycle, dut->o_info_power);
  if (dut->o_tim_valid)
    fprintf(out, "TIM %lu %u %d\n", cycle, dut->o_info_p0, sext(dut->o_info_coarse, 24));
  if (dut->o_fine_valid)
    fprintf(out, "FINE %lu %d %d\n", cycle, sext(dut->o_info_fine, 24),
            sext(dut->o_fine_angle, 16));
  if (dut->o_fail_valid) fprintf(out, "FAIL %lu\n", cycle);
  if (dut->o_restart_valid) fprintf(out, "RESTART %lu\n", cycle);
  if (sext(dut->o_info_coarse, 24) != last_coarse) {
    last_coarse = sext(dut->o_info_coarse, 24);
    fprintf(out, "CINFO %lu %d\n", cycle, last_coarse);
  }
  if (dut->o_gain_lock != last_lock) {
    fprintf(out, "LOCK %lu %d\n", cycle, dut->o_gain_lock);
    last_lock = dut->o_gain_lock;
  }

  dut->i_clk = 1;
  dut->eval();
  cycle++;
}

// strobe once after gap-1 idle cycles, with a queued arm in the same cycle
static void strobe(int gap, const int* v) {
  for (int k = 1; k < gap; k++) tick();
  for (int w = 0; w < 3; w++) dut->i_smp_data[w] = 0;
  for (int a = 0; a < 4; a++) {
    unsigned bits = ((unsigned)(v[2 * a] & 0xfff) << 12) | (unsigned)(v[2 * a + 1] & 0xfff);
    for (int b = 0; b < 24; b++) {
      int pos = 24 * a + b;
      if ((bits >> b) & 1) dut->i_smp_data[pos / 32] |= 1u << (pos % 32);
    }
  }
  dut->i_smp_valid = 1;
  dut->i_arm = arm_with_strobe;

  // change the header level in the strobe cycle, so that this set is the first to see it
  if (header_due) {
    dut->i_hdr_accepted = header_accepted;
    dut->i_hdr_streams = header_streams;
    fprintf(out, "HDR %lu %d %d\n", cycle, header_accepted, header_streams);
    header_due = 0;
  }
  tick();
  dut->i_smp_valid = 0;
  dut->i_arm = 0;
  arm_with_strobe = 0;
}

int main(int argc, char** argv) {
  FILE* in = nullptr;
  if (!tb_start(argc, argv, "tb_sync", &in, &out)) return 2;
  // reset with the default configuration
  dut = new Vtb_sync_top;
  dut->i_rst_n = 0;
  dut->i_smp_valid = 0;
  dut->i_arm = 0;
  dut->i_hdr_accepted = 0;
  dut->i_hdr_streams = 0;
  dut->i_trim_valid = 0;
  dut->i_enable = 1;
  dut->i_bw40 = 1;
  dut->i_det_thr = 0x1800;
  dut->i_plateau_len = 32;
  dut->i_restart_ratio = 3;
  dut->i_agc_settle = 64;

  // Clock once in reset before logging, because the outputs show power-up values until the
  // first edge.
  dut->i_clk = 0;
  dut->eval();
  dut->i_clk = 1;
  dut->eval();
  for (int k = 0; k < 5; k++) tick();
  dut->i_rst_n = 1;

  // play the stimulus lines
  char line[512];
  while (fgets(line, sizeof line, in)) {
    char kind = line[0];
    if (kind == 'S') {
      // strobe one set after gap-1 idle cycles
      int gap, v[8];
      if (sscanf(line + 1, "%d %d %d %d %d %d %d %d %d", &gap, &v[0], &v[1], &v[2], &v[3], &v[4],
                 &v[5], &v[6], &v[7]) != 9) {
        fprintf(stderr, "bad line: %s", line);
        return 2;
      }
      strobe(gap, v);
    } else if (kind == 'N') {
      // strobe noise from a seeded generator with gaps from gap_min to gap_max
      long count;
      double rms;
      unsigned long seed;
      int gap_min, gap_max;
      if (sscanf(line + 1, "%ld %lf %lu %d %d", &count, &rms, &seed, &gap_min, &gap_max) != 5) {
        fprintf(stderr, "bad line: %s", line);
        return 2;
      }
      std::mt19937_64 gen(seed);
      std::normal_distribution<double> normal(0.0, rms);
      std::uniform_int_distribution<int> gaps(gap_min, gap_max);
      int v[8];
      for (long n = 0; n < count; n++) {
        for (int k = 0; k < 8; k++) {
          double r = std::nearbyint(normal(gen));
          v[k] = r > 2047.0 ? 2047 : r < -2048.0 ? -2048 : (int)r;
        }
        strobe(gaps(gen), v);
      }
      fprintf(out, "NOISE %lu %ld\n", cycle, count);
    } else if (kind == 'C') {
      // set the configuration
      int enable, bw40, thr, plateau, ratio = 3, settle = 64;
      sscanf(line + 1, "%d %d %d %d %d %d", &enable, &bw40, &thr, &plateau, &ratio, &settle);
      dut->i_enable = enable;
      dut->i_bw40 = bw40;
      dut->i_det_thr = thr;
      dut->i_plateau_len = plateau;
      dut->i_restart_ratio = ratio;
      dut->i_agc_settle = settle;
    } else if (kind == 'Q') {
      // choose how much to log
      sscanf(line + 1, "%d", &quiet);
    } else if (kind == 'a') {
      // arm with the next strobe
      arm_with_strobe = 1;
    } else if (kind == 'H') {
      // set the header level with the next strobe
      if (sscanf(line + 1, "%d %d", &header_accepted, &header_streams) != 2) {
        fprintf(stderr, "bad line: %s", line);
        return 2;
      }
      header_due = 1;
    } else if (kind == 'A') {
      // arm alone
      dut->i_arm = 1;
      tick();
      dut->i_arm = 0;
    } else if (kind == 'T') {
      // trim the NCO
      int idx, freq;
      sscanf(line + 1, "%d %d", &idx, &freq);
      dut->i_trim_valid = 1;
      dut->i_trim_idx = idx;
      dut->i_trim_freq = freq & 0xffffff;
      fprintf(out, "TRIM %lu %d %d\n", cycle, idx, freq);
      tick();
      dut->i_trim_valid = 0;
    } else if (kind == 'R') {
      // Hold reset for n cycles. The next line starts in the first cycle after it.
      int n;
      sscanf(line + 1, "%d", &n);
      dut->i_rst_n = 0;
      fprintf(out, "RST %lu\n", cycle);
      for (int k = 0; k < n; k++) tick();
      dut->i_rst_n = 1;
      fprintf(out, "RUN %lu\n", cycle);
    } else if (kind == 'W') {
      // wait n cycles
      int n;
      sscanf(line + 1, "%d", &n);
      for (int k = 0; k < n; k++) tick();
    }
  }
  // drain and close
  for (int k = 0; k < 200; k++) tick();
  fprintf(out, "END %lu\n", cycle);
  fclose(out);
  dut->final();
  delete dut;
  return 0;
}
