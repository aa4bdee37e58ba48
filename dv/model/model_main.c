/* Reference model self-test */

#include <complex.h>
#include <math.h>
#include <regex.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "oui_model.h"

#define FS_HZ 40e6

#define KNOWN_MAX 128
#define KNOWN_PATTERNS 8

static int failures;
static int known_failures;

/* Known failures, one case name, its signature and the reason a line */
static struct {
  char name[64];
  char reason[256];
  regex_t pattern[KNOWN_PATTERNS];
  int n_pattern;
  int seen;
} known[KNOWN_MAX];
static int n_known;

/* Take one error/RE/ pattern from *p, with \/ standing for a slash, and step past it */
static int read_pattern(const char **p, char *out, size_t size) {
  const char *s = *p;
  size_t n = 0;

  if (strncmp(s, "error/", 6)) return 0;
  for (s += 6; *s && *s != '/'; s++) {
    if (n + 2 >= size) return -1;
    if (*s == '\\' && s[1] == '/') s++;
    else if (*s == '\\' && s[1]) out[n++] = *s++;
    out[n++] = *s;
  }
  out[n] = 0;
  if (*s != '/' || (s[1] && s[1] != ' ' && s[1] != '\t')) return -1;
  *p = s + 1;
  return 1;
}

/* Read the known-issues list, counting a missing file or a bad line as a failure */
static void read_known(const char *path) {
  FILE *f = fopen(path, "r");
  char line[1024];
  int number = 0;

  if (!f) {
    printf("FAIL known issues: cannot read %s\n", path);
    failures++;
    return;
  }
  while (fgets(line, sizeof(line), f)) {
    char name[64], text[512];
    const char *p;
    int len = 0, got = 0, bad = 0;

    number++;
    line[strcspn(line, "\r\n")] = 0;
    if (line[strspn(line, " \t")] == 0 || line[strspn(line, " \t")] == '#') continue;
    if (sscanf(line, "%63s %n", name, &len) != 1 || n_known == KNOWN_MAX) {
      printf("FAIL known issues: %s:%d needs a case name, a signature and a reason\n", path,
             number);
      failures++;
      continue;
    }

    /* compile the signature */
    known[n_known].n_pattern = 0;
    p = line + len;
    while ((got = read_pattern(&p, text, sizeof(text))) == 1 &&
           known[n_known].n_pattern < KNOWN_PATTERNS) {
      if (regcomp(&known[n_known].pattern[known[n_known].n_pattern], text,
                  REG_EXTENDED | REG_NOSUB)) {
        bad = 1;
        break;
      }
      known[n_known].n_pattern++;
      p += strspn(p, " \t");
    }
    if (bad || got < 0 || known[n_known].n_pattern == 0 || *p == 0) {
      printf("FAIL known issues: %s:%d needs a case name, error/RE/ patterns and a reason\n",
             path, number);
      for (int i = 0; i < known[n_known].n_pattern; i++) regfree(&known[n_known].pattern[i]);
      failures++;
      continue;
    }
    snprintf(known[n_known].name, sizeof(known[n_known].name), "%s", name);
    snprintf(known[n_known].reason, sizeof(known[n_known].reason), "%s", p);
    n_known++;
  }
  fclose(f);
}

/* Report one case, a listed failure whose detail fits its signature as KNOWN */
static void result_case(int ok, const char *name, const char *id, const char *detail) {
  int k = -1, fits = 0;

  for (int i = 0; id && i < n_known; i++)
    if (!strcmp(known[i].name, id)) k = i;
  if (k >= 0) {
    known[k].seen = 1;
    for (int i = 0; i < known[k].n_pattern; i++)
      if (!regexec(&known[k].pattern[i], detail, 0, NULL, 0)) fits = 1;
  }

  if (ok) {
    printf("PASS %s: %s%s\n", name, detail,
           k >= 0 ? "  (listed as a known issue, now passes)" : "");
  } else if (fits) {
    printf("KNOWN %s: %s\n        signature of known issue %s matched: %s\n", name, detail, id,
           known[k].reason);
    known_failures++;
  } else {
    printf("FAIL %s: %s%s\n", name, detail,
           k >= 0 ? "\n        listed as a known issue, but its signature does not match" : "");
    failures++;
  }
  fflush(stdout);
}

static void result(int ok, const char *name, const char *detail) {
  result_case(ok, name, NULL, detail);
}

/* Find the data-tone index of a tone number, -1 for none */
static int data_index(int bw40, int k) {
  for (int d = 0; d < oui_data_tones(bw40); d++)
    if (oui_data_to_tone(bw40, d) == k) return d;
  return -1;
}

static int llr_of(const oui_beat_t *b, int i) {
  int v = (int)((b->data >> (6 * i)) & 0x3f);
  return v >= 32 ? v - 64 : v;
}

/* Sequences, header coding and constellations */
static void test_tables(void) {
  char text[160];
  printf("== tables\n");

  /* check the PN start and weight */
  static const int start[8] = {0, 0, 0, 0, 1, 1, 1, 0};
  int ok = 1, ones = 0;
  for (int i = 0; i < 8; i++) ok &= oui_pn(i) == start[i];
  for (int i = 0; i < 127; i++) ones += oui_pn(i);
  snprintf(text, sizeof(text), "first eight bits %s, %d ones in 127", ok ? "match" : "differ", ones);
  result(ok && ones == 64, "pn", text);

  /* divide each header word by the CRC polynomial */
  int bad = 0;
  for (int nss = 1; nss <= 4; nss++)
    for (int mod = 0; mod < 4; mod++)
      for (int len = 1; len <= 4095; len += 97) {
        uint32_t info = oui_hdr_info(nss, mod, len);
        uint64_t poly = 0;
        for (int i = 0; i < 24; i++) poly = (poly << 1) | ((info >> i) & 1u);
        for (int i = 7; i >= 0; i--) poly = (poly << 1) | ((info >> (24 + i)) & 1u);
        for (int i = 31; i >= 8; i--)
          if ((poly >> i) & 1u) poly ^= (uint64_t)0x107 << (i - 8);
        if (poly != 0 || ((info >> 16) & 0xff) != 0) bad++;
      }
  snprintf(text, sizeof(text), "%d header words with a remainder", bad);
  result(bad == 0, "crc8", text);

  /* check power and Gray neighbours */
  for (int mod = 0; mod < 4; mod++) {
    int m = oui_bits_per_tone(mod), points = 1 << m, gray_bad = 0;
    double power = 0.0, levels[64];
    int labels[64];
    for (int p = 0; p < points; p++) {
      uint8_t bits[6];
      for (int i = 0; i < m; i++) bits[i] = (uint8_t)((p >> (m - 1 - i)) & 1);
      double re, im;
      oui_tx_map(mod, bits, &re, &im);
      power += re * re + im * im;
      levels[p] = re;
      labels[p] = p >> (m - (m + 1) / 2);
    }
    for (int p = 0; p < points; p++)
      for (int q = 0; q < points; q++) {
        double gap = fabs(levels[p] - levels[q]);
        double step = mod == OUI_BPSK ? 2.0 : mod == OUI_QPSK ? 2.0 / sqrt(2.0)
                      : mod == OUI_QAM16 ? 2.0 / sqrt(10.0) : 2.0 / sqrt(42.0);
        if (fabs(gap - step) < 1e-9 && __builtin_popcount((unsigned)(labels[p] ^ labels[q])) != 1)
          gray_bad++;
      }
    snprintf(text, sizeof(text), "modulation %d mean power %.6f, %d non-Gray neighbours", mod,
             power / points, gray_bad);
    result(fabs(power / points - 1.0) < 1e-9 && gray_bad == 0, "constellation", text);
  }
}

/* FFT against a double-precision DFT */
static double dft_check(const oui_cpx_t (*win)[OUI_NUM_ANT], double *worst_excess,
                        int *expo_out, int *expo_bad, double *sig, double *err) {
  int64_t energy = 0;
  for (int n = 0; n < OUI_FFT_N; n++)
    for (int a = 0; a < OUI_NUM_ANT; a++)
      energy += (int64_t)win[n][a].re * win[n][a].re + (int64_t)win[n][a].im * win[n][a].im;
  int expect = 0;
  for (double t = 67108864.0; t <= 4294967296.0; t *= 4.0)
    if ((double)energy >= t) expect++;
  int expo = oui_fft_expo(win);
  if (expo != expect) (*expo_bad)++;
  *expo_out = expo;
  double scale = ldexp(1.0, expo);
  long errors = 0;
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    int64_t out[OUI_FFT_N][2];
    oui_fft_transform(&win[0][a], OUI_NUM_ANT, out, &errors);
    for (int q = 0; q < OUI_FFT_N; q++) {
      int k = oui_bit_reverse7(q);
      double complex ref = 0;
      for (int n = 0; n < OUI_FFT_N; n++)
        ref += (win[n][a].re + I * win[n][a].im) * cexp(-I * 2.0 * M_PI * n * k / OUI_FFT_N);
      double complex got = scale * (oui_fft_tone(out[q][0], expo) + I * oui_fft_tone(out[q][1], expo));
      if (fabs(creal(ref) / scale) > 32766.0 || fabs(cimag(ref) / scale) > 32766.0) continue;
      double bound = (expo > 0 ? ldexp(1.0, expo - 1) : 0.0) + 16.0;
      double e = fmax(fabs(creal(got - ref)), fabs(cimag(got - ref)));
      if (e - bound > *worst_excess) *worst_excess = e - bound;
      *sig += creal(ref) * creal(ref) + cimag(ref) * cimag(ref);
      *err += creal(got - ref) * creal(got - ref) + cimag(got - ref) * cimag(got - ref);
    }
  }
  return (double)errors;
}

static void test_fft(void) {
  char text[200];
  printf("== fft\n");
  oui_rng_t rng;
  oui_rng_seed(&rng, 77);

  /* run random windows of every scale */
  double worst = -1e9, sig = 0, err = 0;
  int expo_bad = 0, seen[5] = {0};
  double width_errors = 0;
  for (int trial = 0; trial < 60; trial++) {
    oui_cpx_t win[OUI_FFT_N][OUI_NUM_ANT];
    int shift = trial % 12;
    for (int n = 0; n < OUI_FFT_N; n++)
      for (int a = 0; a < OUI_NUM_ANT; a++) {
        win[n][a].re = (int32_t)(oui_rng_next(&rng) % 4096) - 2048;
        win[n][a].im = (int32_t)(oui_rng_next(&rng) % 4096) - 2048;
        win[n][a].re >>= shift;
        win[n][a].im >>= shift;

        /* only a window of corner samples reaches exponent 4 */
        if (trial == 0) win[n][a].re = win[n][a].im = -2048;
      }
    int expo;
    width_errors += dft_check((const oui_cpx_t(*)[OUI_NUM_ANT])win, &worst, &expo, &expo_bad,
                              &sig, &err);
    seen[expo]++;
  }
  snprintf(text, sizeof(text),
           "60 random windows, exponents 0..4 seen %d %d %d %d %d, %d wrong, width overruns %.0f",
           seen[0], seen[1], seen[2], seen[3], seen[4], expo_bad, width_errors);
  result(expo_bad == 0 && width_errors == 0 && seen[0] && seen[4], "fft exponent", text);
  snprintf(text, sizeof(text), "largest error over 2^(expo-1) + 16 is %.2f", worst);
  result(worst <= 0.0, "fft tone error", text);

  /* measure SQNR on 64-QAM windows, -30 to -6 dBFS */
  oui_pkt_cfg_t pkt;
  oui_pkt_default(&pkt);
  pkt.len = 8;
  oui_tx_t tx;
  oui_tx_build(&tx, &pkt);
  long data0 = 384 + OUI_MTF_START + 4L * OUI_MTF_LEN;
  double worst_sqnr = 1e9;
  for (int level = -30; level <= -6; level += 6) {
    double amp = 2048.0 * pow(10.0, level / 20.0);
    double s = 0, e = 0, dummy = -1e9;
    int expo, bad = 0;
    for (int j = 0; j < pkt.len; j++) {
      oui_cpx_t win[OUI_FFT_N][OUI_NUM_ANT];
      for (int n = 0; n < OUI_FFT_N; n++)
        for (int a = 0; a < OUI_NUM_ANT; a++) {
          oui_dcpx_t v = tx.x[a][data0 + (long)j * 144 + 16 + n];
          win[n][a].re = (int32_t)oui_sat(llround(v.re * amp), 12);
          win[n][a].im = (int32_t)oui_sat(llround(v.im * amp), 12);
        }
      dft_check((const oui_cpx_t(*)[OUI_NUM_ANT])win, &dummy, &expo, &bad, &s, &e);
    }
    double sqnr = 10.0 * log10(s / e);
    printf("  64-QAM at %d dBFS: SQNR %.1f dB\n", level, sqnr);
    if (sqnr < worst_sqnr) worst_sqnr = sqnr;
  }
  oui_tx_free(&tx);
  snprintf(text, sizeof(text), "lowest SQNR %.1f dB against 44 dB", worst_sqnr);
  result(worst_sqnr >= 44.0, "fft sqnr", text);
}

/* Derotator against a double-precision rotation by the summed increments */
static void test_cfo(void) {
  char text[240];
  printf("== cfo\n");
  oui_rx_t *rx = oui_rx_new(4, 1);
  oui_rng_t rng;
  oui_rng_seed(&rng, 99);
  const int32_t coarse_freq = 45678, load_freq = 123457, trim_freq = -300001;
  const int32_t recoarse_freq = -55555, reload_freq = -98765;
  const uint32_t coarse_at = 20, early_sent = 30, early_at = 200, load_at = 40;
  const uint32_t trim_at = 300, trim_sent = 250, late_at = 500, late_sent = 520;
  const uint32_t clear_at = 600, stale_sent = 610, stale_at = 640, recoarse_at = 650;
  const uint32_t coarse_sent = 655, coarse_trim_at = 680, reload_at = 660, kept_at = 700;
  double theta = 0.0, worst_excess = -1e9;
  int32_t freq = 0;
  for (uint32_t n = 0; n < 800; n++) {
    rx->n = n;
    if (n == coarse_at) oui_cfo_load(rx, coarse_freq, 0, n);
    if (n == load_at) oui_cfo_load(rx, load_freq, 1, n);
    if (n == clear_at) oui_cfo_clear(rx, n);
    if (n == recoarse_at) oui_cfo_load(rx, recoarse_freq, 0, n);
    if (n == reload_at) oui_cfo_load(rx, reload_freq, 1, n);

    /* follow the expected increment, without the trims sent before a fine load */
    if (n == coarse_at) freq = coarse_freq;
    if (n == load_at) freq = load_freq;
    if (n == trim_at) freq += trim_freq;
    if (n == late_sent + 1) freq += trim_freq;
    if (n == clear_at) freq = 0;
    if (n == recoarse_at) freq = recoarse_freq;
    if (n == reload_at) freq = reload_freq;
    if (n == kept_at) freq += trim_freq;
    theta = n == clear_at ? 0.0 : theta + freq;
    oui_cpx_t raw[OUI_NUM_ANT], rot[OUI_NUM_ANT];
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      raw[a].re = (int32_t)(oui_rng_next(&rng) % 4095) - 2047;
      raw[a].im = (int32_t)(oui_rng_next(&rng) % 4095) - 2047;
    }
    oui_cfo_sample(rx, raw, rot);
    double phi = 2.0 * M_PI * fmod(theta, 16777216.0) / 16777216.0;
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      double complex x = raw[a].re + I * raw[a].im;
      double complex y = x * cexp(-I * phi);
      double mag = cabs(x);
      double bound = mag * (M_PI / 4096.0 + 2.0 / 32767.0) + 1.0;
      double e = cabs(y - (rot[a].re + I * rot[a].im));
      if (fabs(creal(y)) < 2047.0 && fabs(cimag(y)) < 2047.0 && e - bound > worst_excess)
        worst_excess = e - bound;
    }

    /* send trims before and after the fine loads, late, and after the clear */
    if (n == early_sent) oui_cfo_trim(rx, trim_freq, early_at);
    if (n == trim_sent) oui_cfo_trim(rx, trim_freq, trim_at);
    if (n == late_sent) oui_cfo_trim(rx, trim_freq, late_at);
    if (n == stale_sent) oui_cfo_trim(rx, trim_freq, stale_at);
    if (n == coarse_sent) oui_cfo_trim(rx, trim_freq, coarse_trim_at);
    if (n == reload_at) oui_cfo_trim(rx, trim_freq, kept_at);
  }
  oui_rx_free(rx);
  snprintf(text, sizeof(text),
           "coarse and fine loads, trim at its index, late trim, trims dropped after a coarse "
           "load and after a clear, trim kept with the next fine load: largest error over the "
           "bound %.2f LSB",
           worst_excess);
  result(worst_excess <= 0.0, "cfo derotation", text);
}

/* Read set n of a stream as complex values */
static void stream_at(const oui_stream_t *st, long n, double complex y[OUI_NUM_ANT]) {
  uint32_t word[OUI_NUM_ANT];
  oui_cpx_t x[OUI_NUM_ANT];
  oui_stream_set(st, n, word);
  oui_unpack_set(word, x);
  for (int a = 0; a < OUI_NUM_ANT; a++) y[a] = x[a].re + I * x[a].im;
}

/* Stimulus: level, SNR, CFO, SFO, clipping and AGC measured on the ADC stream */
static void test_channel(void) {
  char text[200];
  printf("== channel\n");

  /* measure powers and CFO without AGC */
  oui_scn_t scn;
  oui_scn_default(&scn);
  scn.agc_en = 0;
  scn.noise_dbfs = -45.0;
  oui_pkt_cfg_t *p = &scn.pkt[0];
  p->profile = OUI_CHAN_FLAT;
  p->snr_db = 20.0;
  p->level_dbfs = -25.0;
  p->cfo_hz = 100e3;
  p->gap = 2000;
  oui_stream_t *st = oui_stream_build(&scn);
  if (!st) {
    result(0, "channel", oui_model_error());
    return;
  }
  oui_truth_t truth;
  oui_stream_truth(st, 0, &truth);
  double noise = 0.0, signal = 0.0;
  double complex corr = 0;
  for (long n = 100; n < 1900; n++) {
    double complex y[OUI_NUM_ANT];
    stream_at(st, n, y);
    for (int a = 0; a < OUI_NUM_ANT; a++) noise += creal(y[a] * conj(y[a]));
  }
  noise /= 1800.0 * OUI_NUM_ANT;
  for (long n = truth.p0_smp + 8; n < truth.p0_smp + 120; n++) {
    double complex y0[OUI_NUM_ANT], y1[OUI_NUM_ANT];
    stream_at(st, n, y0);
    stream_at(st, n + 128, y1);
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      signal += creal(y0[a] * conj(y0[a]));
      corr += y1[a] * conj(y0[a]);
    }
  }
  signal /= 112.0 * OUI_NUM_ANT;
  double full = 2048.0 * 2048.0;
  double noise_db = 10.0 * log10(noise / full), level_db = 10.0 * log10((signal - noise) / full);
  double cfo = carg(corr) / (2.0 * M_PI * 128.0) * 40e6;
  snprintf(text, sizeof(text), "noise %.2f dBFS (set -45), long training %.2f dBFS (set -25)",
           noise_db, level_db);
  result(fabs(noise_db + 45.0) < 0.3 && fabs(level_db + 25.0) < 0.3, "channel level", text);
  snprintf(text, sizeof(text), "CFO over the long symbols %.0f Hz (set 100000)", cfo);
  result(fabs(cfo - 100e3) < 500.0, "channel cfo", text);
  oui_stream_free(st);

  /* find the long-symbol spacing under SFO */
  p->cfo_hz = 0.0;
  p->snr_db = 60.0;
  p->sfo_ppm = 2000.0;
  scn.noise_dbfs = -85.0;
  st = oui_stream_build(&scn);
  oui_stream_truth(st, 0, &truth);
  double best = 0.0, best_lag = 0.0;
  for (double lag = 127.0; lag <= 129.0; lag += 0.01) {
    double complex acc = 0;
    double e = 0.0;
    for (long n = truth.p0_smp + 16; n < truth.p0_smp + 112; n++) {
      double complex y0[OUI_NUM_ANT], ya[OUI_NUM_ANT], yb[OUI_NUM_ANT];
      long k = n + (long)floor(lag);
      double f = lag - floor(lag);
      stream_at(st, n, y0);
      stream_at(st, k, ya);
      stream_at(st, k + 1, yb);
      for (int a = 0; a < OUI_NUM_ANT; a++) {
        double complex v = (1.0 - f) * ya[a] + f * yb[a];
        acc += v * conj(y0[a]);
        e += creal(v * conj(v));
      }
    }
    double m = cabs(acc) / sqrt(e);
    if (m > best) {
      best = m;
      best_lag = lag;
    }
  }
  double expect = 128.0 / (1.0 + 2000e-6);
  snprintf(text, sizeof(text), "long symbols %.2f sets apart (expected %.2f)", best_lag, expect);
  result(fabs(best_lag - expect) < 0.06, "channel sfo", text);
  oui_stream_free(st);

  /* clip a loud packet */
  p->sfo_ppm = 0.0;
  p->level_dbfs = 3.0;
  p->snr_db = 30.0;
  scn.noise_dbfs = -27.0;
  st = oui_stream_build(&scn);
  long clipped = 0, beyond = 0;
  for (long n = 0; n < oui_stream_len(st); n++) {
    uint32_t word[OUI_NUM_ANT];
    oui_cpx_t x[OUI_NUM_ANT];
    oui_stream_set(st, n, word);
    oui_unpack_set(word, x);
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      clipped += x[a].re == -2048 || x[a].re == 2047 || x[a].im == -2048 || x[a].im == 2047;
      beyond += (word[a] >> 24) != 0;
    }
  }
  snprintf(text, sizeof(text), "%ld clipped components at +3 dBFS, %ld words over 24 bits",
           clipped, beyond);
  result(clipped > 100 && beyond == 0, "channel clip", text);
  oui_stream_free(st);

  /* bring a weak packet to the AGC target */
  oui_scn_default(&scn);
  scn.noise_dbfs = -60.0;
  scn.agc_target_dbfs = -15.0;
  p = &scn.pkt[0];
  p->profile = OUI_CHAN_FLAT;
  p->nss = 1;
  p->len = 2;
  p->level_dbfs = -40.0;
  p->snr_db = 20.0;
  scn.cfg.det_thr = 0x1800;
  scn.cfg.plateau_len = 32;
  st = oui_stream_build(&scn);
  oui_stream_truth(st, 0, &truth);
  signal = 0.0;
  for (long n = truth.p0_smp; n < truth.p0_smp + 256; n++) {
    double complex y[OUI_NUM_ANT];
    stream_at(st, n, y);
    for (int a = 0; a < OUI_NUM_ANT; a++) signal += creal(y[a] * conj(y[a]));
  }
  level_db = 10.0 * log10(signal / (256.0 * OUI_NUM_ANT) / full);

  /* the gain is set on the STF, which has 56 of the 114 tones of the long training */
  double expect_db = -15.0 + 10.0 * log10(114.0 / 56.0);
  snprintf(text, sizeof(text), "gain %.1f dB frozen at gain lock, long training at %.1f dBFS "
           "(expected %.1f)", truth.agc_gain_db, level_db, expect_db);
  result(fabs(level_db - expect_db) < 1.5 && truth.agc_gain_db > 20.0, "channel agc", text);
  oui_stream_free(st);
}

/* Bits of every data symbol of one tag from the LLR signs, and the block structure */
static long check_llrs(const oui_rx_t *rx, int tag, const uint8_t *truth_bits, int n_bits,
                       const oui_pkt_cfg_t *cfg, long *blocks, char *why, size_t why_len) {
  int m = oui_bits_per_tone(cfg->mod), ndata = oui_data_tones(cfg->bw40);
  long errors = 0, beats = 0, last_ok = 1, hdr_beats = 0;
  *blocks = 0;
  why[0] = 0;
  for (long i = 0; i < oui_rx_num_beats(rx); i++) {
    const oui_beat_t *b = oui_rx_beat(rx, i);
    int btag = (int)((b->user >> 22) & 0xf), hdr = (int)((b->user >> 21) & 1);
    int sym = (int)((b->user >> 9) & 0xfff), stream = (int)(b->user & 3);
    int k = (int)((b->user >> 2) & 0x7f);
    if (k >= 64) k -= 128;
    if (btag != tag) continue;
    int d = data_index(cfg->bw40, k);
    if (hdr) {
      hdr_beats++;
      continue;
    }
    if (d < 0 || sym >= cfg->len || stream >= cfg->nss) {
      snprintf(why, why_len, "beat %ld has tone %d sym %d stream %d", i, k, sym, stream);
      return -1;
    }
    beats++;
    int expect_last = d == ndata - 1 && stream == cfg->nss - 1;
    if (b->last != expect_last) last_ok = 0;
    if (b->last) (*blocks)++;
    const uint8_t *bits = truth_bits + ((size_t)sym * cfg->nss + stream) * n_bits;
    for (int j = 0; j < m; j++) {
      int llr = llr_of(b, j);
      if (llr == 0 || (llr > 0) != (bits[d * m + j] != 0)) errors++;
    }
    for (int j = m; j < 6; j++)
      if (llr_of(b, j) != 0) errors++;
  }
  if (beats != (long)cfg->len * ndata * cfg->nss || hdr_beats != 2L * ndata || !last_ok) {
    snprintf(why, why_len, "%ld data beats, %ld header beats, tlast %s", beats, hdr_beats,
             last_ok ? "ok" : "misplaced");
    return -1;
  }
  return errors;
}

/* The same for a scenario packet, with the tag of its header return */
static long check_bits(const oui_run_t *run, int pkt, const oui_pkt_cfg_t *cfg, long *blocks,
                       char *why, size_t why_len) {
  oui_truth_t truth;
  oui_stream_truth(run->stream, pkt, &truth);
  int tag = -1;
  for (long i = 0; i < oui_rx_num_recs(run->rx, OUI_REC_HDR_RET); i++) {
    oui_rec_t rec;
    oui_rx_rec(run->rx, OUI_REC_HDR_RET, i, &rec);
    if (rec.pkt == pkt) tag = rec.v[0];
  }
  return check_llrs(run->rx, tag, truth.bits, truth.n_bits, cfg, blocks, why, why_len);
}

/* Header return the model played against the transmitted header */
static int check_header(const oui_run_t *run, int pkt, const oui_pkt_cfg_t *cfg) {
  for (long i = 0; i < oui_rx_num_recs(run->rx, OUI_REC_HDR_RET); i++) {
    oui_rec_t rec;
    oui_rx_rec(run->rx, OUI_REC_HDR_RET, i, &rec);
    if (rec.pkt != pkt || rec.n < 6) continue;
    return rec.v[1] == 1 && rec.v[2] == cfg->nss && rec.v[3] == cfg->mod && rec.v[4] == cfg->len &&
           rec.v[5] == OUI_HDR_R_ACCEPT;
  }
  return 0;
}

static void test_ber(void) {
  char text[256], why[160];
  printf("== bits from LLR signs, 40 dB, no CFO or SFO\n");
  static const struct {
    int profile;
    int nss_max;
  } chans[2] = {{OUI_CHAN_FLAT, 4}, {OUI_CHAN_RAYLEIGH, 1}};
  for (int c = 0; c < 2; c++)
    for (int bw40 = 1; bw40 >= 0; bw40--)
      for (int nss = 1; nss <= chans[c].nss_max; nss++)
        for (int mod = 0; mod < 4; mod++) {
          oui_scn_t scn;
          oui_scn_default(&scn);
          oui_pkt_cfg_t *p = &scn.pkt[0];
          p->bw40 = bw40;
          p->nss = nss;
          p->mod = mod;
          p->len = 3;
          p->snr_db = 40.0;
          p->level_dbfs = -15.0;
          p->profile = chans[c].profile;
          p->chan_seed = (uint32_t)(100 + 16 * nss + mod);
          p->data_seed = (uint32_t)(200 + 16 * nss + mod);
          scn.noise_dbfs = -55.0;
          scn.cfg.det_thr = 0x1800;
          scn.cfg.plateau_len = 32;
          scn.seed = (uint32_t)(300 + 4 * nss + mod + 64 * bw40);
          oui_run_t run;
          char id[64];
          snprintf(id, sizeof(id), "ber/%s/bw%d/nss%d/mod%d", c ? "rayleigh" : "flat",
                   bw40 ? 40 : 20, nss, mod);
          if (oui_run(&scn, &run) != 0) {
            result_case(0, "ber", id, oui_model_error());
            continue;
          }
          long blocks = 0;
          long errors = check_bits(&run, 0, p, &blocks, why, sizeof(why));
          int hdr = check_header(&run, 0, p);
          snprintf(text, sizeof(text), "%s bw%d nss %d mod %d: %ld bit errors, %ld blocks, header %s%s%s",
                   c ? "rayleigh" : "flat", bw40 ? 40 : 20, nss, mod, errors, blocks,
                   hdr ? "ok" : "wrong", why[0] ? ", " : "", why);
          result_case(errors == 0 && blocks == p->len && hdr && oui_fft_errors(run.rx) == 0,
                      "ber", id, text);
          oui_run_free(&run);
        }
}

/* Acquisition at 15 dB over the offset range */
static void test_acq(void) {
  char text[256];
  printf("== acquisition, 15 dB, +/-295 kHz CFO, +/-50 ppm SFO, Rayleigh\n");
  const int packets = 24;
  oui_scn_t scn;
  oui_scn_default(&scn);
  scn.seed = 41;
  scn.n_pkts = packets;
  scn.cfg.det_thr = 0x1800;
  scn.cfg.plateau_len = 32;
  scn.noise_dbfs = -30.0;
  oui_rng_t rng;
  oui_rng_seed(&rng, 4242);
  for (int i = 0; i < packets; i++) {
    oui_pkt_cfg_t *p = &scn.pkt[i];
    oui_pkt_default(p);
    p->nss = 1 + (int)(oui_rng_next(&rng) % 4);
    p->mod = OUI_QPSK;
    p->len = 2;
    p->snr_db = 15.0;
    p->level_dbfs = -15.0;
    p->cfo_hz = (2.0 * oui_rng_uniform(&rng) - 1.0) * 295e3;
    p->sfo_ppm = (2.0 * oui_rng_uniform(&rng) - 1.0) * 50.0;
    p->chan_seed = 1000u + (uint32_t)i;
    p->data_seed = 2000u + (uint32_t)i;
    p->gap = 600;
  }
  oui_run_t run;
  if (oui_run(&scn, &run) != 0) {
    result(0, "acq", oui_model_error());
    return;
  }
  int found = 0, timing_bad = 0, coarse_bad = 0;
  double sum_sq = 0.0, worst = 0.0;
  for (int i = 0; i < packets; i++) {
    oui_truth_t truth;
    oui_stream_truth(run.stream, i, &truth);
    oui_rec_t tim, fine, coarse;
    int have_tim = 0, have_fine = 0, have_coarse = 0;
    for (long r = 0; r < oui_rx_num_recs(run.rx, OUI_REC_TIM); r++)
      if (oui_rx_rec(run.rx, OUI_REC_TIM, r, &tim) == 0 && tim.pkt == i) {
        have_tim = 1;
        break;
      }
    for (long r = 0; r < oui_rx_num_recs(run.rx, OUI_REC_FINE); r++)
      if (oui_rx_rec(run.rx, OUI_REC_FINE, r, &fine) == 0 && fine.pkt == i) {
        have_fine = 1;
        break;
      }
    for (long r = 0; r < oui_rx_num_recs(run.rx, OUI_REC_COARSE); r++)
      if (oui_rx_rec(run.rx, OUI_REC_COARSE, r, &coarse) == 0 && coarse.pkt == i) {
        have_coarse = 1;
        break;
      }
    if (!have_tim || !have_fine || !have_coarse) {
      printf("  packet %d: not acquired\n", i);
      continue;
    }
    found++;
    long p0 = (long)(((uint32_t)tim.v[0] - (uint32_t)truth.p0_smp + 0x8000u) & 0xffffu) - 0x8000;
    double coarse_hz = coarse.v[2] * FS_HZ / 16777216.0;
    double total_hz = (coarse.v[2] + fine.v[3]) * FS_HZ / 16777216.0;
    double cfo = scn.pkt[i].cfo_hz;
    double resid = cfo - total_hz;
    printf("  packet %d: p0 %+ld, CFO %.0f Hz, coarse error %.0f Hz, residual %.0f Hz\n", i, p0,
           cfo, cfo - coarse_hz, resid);
    if (p0 < -2 || p0 > 4) timing_bad++;
    if (fabs(cfo - coarse_hz) > 30e3) coarse_bad++;
    sum_sq += resid * resid;
    if (fabs(resid) > worst) worst = fabs(resid);
  }
  double rms = found ? sqrt(sum_sq / found) : 1e9;
  snprintf(text, sizeof(text), "%d of %d packets acquired", found, packets);
  result(found == packets, "acq detect", text);
  snprintf(text, sizeof(text), "%d packets with p0 outside -2..+4 of the first path", timing_bad);
  result(timing_bad == 0, "acq timing", text);
  snprintf(text, sizeof(text), "%d coarse estimates off by more than 30 kHz", coarse_bad);
  result(coarse_bad == 0, "acq coarse", text);
  snprintf(text, sizeof(text), "residual CFO %.0f Hz rms, %.0f Hz worst, limit 3125 Hz rms", rms,
           worst);
  result(rms <= 3125.0, "acq residual", text);
  oui_run_free(&run);
}

/* Count packets detected in their STF and acquired, over batches of scenario packets */
static void run_detect(int packets, int profile, double delay_ns, int *detected, int *acquired) {
  oui_scn_t scn;
  int done = 0;
  *detected = *acquired = 0;
  while (done < packets) {
    int batch = packets - done > OUI_MAX_PKTS ? OUI_MAX_PKTS : packets - done;
    oui_scn_default(&scn);
    scn.seed = 91u + (uint32_t)done;
    scn.cfg.det_thr = 0x1800;
    scn.cfg.plateau_len = 32;
    scn.n_pkts = batch;
    scn.noise_dbfs = -18.0;
    for (int i = 0; i < batch; i++) {
      oui_pkt_cfg_t *p = &scn.pkt[i];
      oui_pkt_default(p);
      p->nss = 1;
      p->mod = OUI_BPSK;
      p->len = 1;
      p->snr_db = 3.0;
      p->level_dbfs = -15.0;
      p->profile = profile;
      p->delay_spread_ns = delay_ns;
      p->chan_seed = 5000u + (uint32_t)(done + i);
      p->data_seed = 6000u + (uint32_t)(done + i);
      p->cfo_hz = 20e3 * ((done + i) % 7 - 3);
      p->gap = 800;
    }
    oui_run_t run;
    if (oui_run(&scn, &run) != 0) {
      result(0, "detect", oui_model_error());
      return;
    }
    int seen[OUI_MAX_PKTS] = {0}, timed[OUI_MAX_PKTS] = {0};
    for (long r = 0; r < oui_rx_num_recs(run.rx, OUI_REC_DET); r++) {
      oui_rec_t det;
      oui_rx_rec(run.rx, OUI_REC_DET, r, &det);
      if (det.pkt < 0) continue;
      oui_truth_t truth;
      oui_stream_truth(run.stream, det.pkt, &truth);
      long at = (long)det.smp - truth.stf_smp;
      if (at >= 0 && at < 320) seen[det.pkt] = 1;
    }
    for (long r = 0; r < oui_rx_num_recs(run.rx, OUI_REC_TIM); r++) {
      oui_rec_t tim;
      oui_rx_rec(run.rx, OUI_REC_TIM, r, &tim);
      if (tim.pkt >= 0) timed[tim.pkt] = 1;
    }
    for (int i = 0; i < batch; i++) {
      *detected += seen[i];
      *acquired += seen[i] && timed[i];
    }
    oui_run_free(&run);
    done += batch;
  }
}

/* Back-to-back packets 16 us apart, each acquired once and decoded */
static void test_back_to_back(void) {
  char text[200], why[160];
  printf("== back-to-back packets 16 us apart\n");
  oui_scn_t scn;
  oui_scn_default(&scn);
  scn.seed = 17;
  scn.agc_en = 0;
  scn.noise_dbfs = -55.0;
  scn.n_pkts = 6;
  for (int i = 0; i < scn.n_pkts; i++) {
    oui_pkt_cfg_t *p = &scn.pkt[i];
    oui_pkt_default(p);
    p->bw40 = i % 2;
    p->nss = 1;
    p->mod = OUI_QAM16;
    p->len = 3;
    p->snr_db = 30.0;
    p->level_dbfs = -30.0;
    p->cfo_hz = 40e3 * (i - 3);
    p->chan_seed = 300u + (uint32_t)i;
    p->data_seed = 400u + (uint32_t)i;
    p->gap = i ? 640 - 8 : 600;
  }
  oui_run_t run;
  if (oui_run(&scn, &run) != 0) {
    result(0, "back to back", oui_model_error());
    return;
  }
  long fails = oui_rx_num_recs(run.rx, OUI_REC_FAIL), dets = oui_rx_num_recs(run.rx, OUI_REC_DET);
  long errors = 0, blocks = 0;
  for (int i = 0; i < scn.n_pkts; i++) {
    long b = 0, e = check_bits(&run, i, &scn.pkt[i], &b, why, sizeof(why));
    if (e < 0) {
      printf("  packet %d: %s\n", i, why);
      errors += 1000000;
    } else {
      errors += e;
    }
    blocks += b;
  }
  snprintf(text, sizeof(text), "%ld detections, %ld false alarms, %ld of %d blocks, %ld bit errors",
           dets, fails, blocks, 3 * scn.n_pkts, errors);
  result(dets == scn.n_pkts && fails == 0 && blocks == 3 * scn.n_pkts && errors == 0,
         "back to back", text);
  oui_run_free(&run);
}

/* Identical columns: the MMSE rows keep every r_kk at sigma or above, and every block arrives */
static void test_rank(void) {
  char text[300], why[160];
  printf("== rank-deficient channels with identical columns\n");
  for (int nss = 2; nss <= OUI_MAX_STREAMS; nss++)
    for (int snr = 30; snr <= 40; snr += 10) {
      oui_scn_t scn;
      oui_scn_default(&scn);
      scn.seed = (uint32_t)(70 + 4 * nss + snr / 10);
      scn.noise_dbfs = -55.0;
      oui_pkt_cfg_t *p = &scn.pkt[0];
      p->nss = nss;
      p->mod = OUI_QAM16;
      p->len = 3;
      p->snr_db = snr;
      p->level_dbfs = -15.0;
      p->profile = OUI_CHAN_SAME_COLS;
      p->chan_seed = 700u + (uint32_t)(nss * snr);
      p->data_seed = 800u + (uint32_t)(nss * snr);
      oui_run_t run;
      if (oui_run(&scn, &run) != 0) {
        result(0, "rank", oui_model_error());
        continue;
      }

      /* noise amplitude in H-word units at the data pass exponent */
      oui_rec_t rec;
      int bank = -1, expo = 0;
      double sigma = -1.0;
      if (oui_rx_rec(run.rx, OUI_REC_SIGMA2, 0, &rec) == 0) {
        double x = (double)(uint32_t)rec.v[0];
        if (x < 16.0 * rec.v[2]) x = 16.0 * rec.v[2];
        sigma = sqrt((x < 1.0 ? 1.0 : x) / 16.0) * ldexp(1.0, rec.v[1]);
      }
      for (long i = 0; i < oui_rx_num_recs(run.rx, OUI_REC_H_PASS); i++)
        if (oui_rx_rec(run.rx, OUI_REC_H_PASS, i, &rec) == 0 && rec.v[4] == 1) {
          bank = rec.v[3];
          expo = rec.v[5];
        }
      sigma = ldexp(sigma, -expo);

      /* allow the reciprocal square root error and one LSB of rounding */
      long words = 0, below = 0;
      double lowest = 1e30;
      int diag = 2 + 2 * OUI_NUM_ANT * scn.max_streams;
      for (long i = 0; i < oui_rx_num_recs(run.rx, OUI_REC_QR); i++) {
        oui_rx_rec(run.rx, OUI_REC_QR, i, &rec);
        if (rec.v[0] != bank) continue;
        words++;
        for (int l = 0; l < nss; l++) {
          double r = rec.v[diag + l];
          if (r < lowest) lowest = r;
          if (r < sigma * (1.0 - ldexp(1.0, -10)) - 1.0 || r < 1.0) below++;
        }
      }
      long blocks = 0;
      long errors = check_bits(&run, 0, p, &blocks, why, sizeof(why));
      snprintf(text, sizeof(text),
               "nss %d %d dB: %ld QR words, lowest r_kk %.0f against sigma %.1f, %ld below, "
               "%ld blocks%s%s", nss, snr, words, lowest, sigma, below, blocks,
               why[0] ? ", " : "", why);
      result(sigma > 0.0 && bank >= 0 && words > 0 && below == 0 && errors >= 0 &&
                 blocks == p->len,
             "rank", text);
      oui_run_free(&run);
    }
}

/* Long packets at the SFO limit slip the window and decode without a bit error */
static void test_track(void) {
  char text[300], why[160];
  printf("== tracking, 50 ppm SFO, long packets with several slips\n");
  static const struct {
    int bw40;
    int gi_short;
    double ppm;
  } cases[4] = {{1, 1, 50.0}, {1, 0, -50.0}, {0, 1, -50.0}, {0, 0, 50.0}};
  for (int c = 0; c < 4; c++) {
    oui_scn_t scn;
    oui_scn_default(&scn);
    scn.seed = (uint32_t)(51 + c);
    scn.noise_dbfs = -55.0;
    scn.cfg.loop_gain = 0x99;
    oui_pkt_cfg_t *p = &scn.pkt[0];
    p->bw40 = cases[c].bw40;
    p->gi_short = cases[c].gi_short;
    p->nss = 1;
    p->mod = OUI_QAM16;
    p->len = 400;
    p->snr_db = 30.0;
    p->level_dbfs = -15.0;
    p->profile = OUI_CHAN_FLAT;
    p->sfo_ppm = cases[c].ppm;
    p->cfo_hz = 100e3 * (c % 2 ? -1 : 1);
    p->chan_seed = 500u + (uint32_t)c;
    p->data_seed = 600u + (uint32_t)c;
    oui_run_t run;
    if (oui_run(&scn, &run) != 0) {
      result(0, "track", oui_model_error());
      continue;
    }

    /* count slips, which move the window earlier when the receiver clock runs fast */
    long slips = oui_rx_num_recs(run.rx, OUI_REC_SLIP), wrong_sign = 0, trims = 0;
    for (long i = 0; i < slips; i++) {
      oui_rec_t rec;
      oui_rx_rec(run.rx, OUI_REC_SLIP, i, &rec);
      if ((rec.v[0] > 0) == (cases[c].ppm > 0)) wrong_sign++;
    }
    trims = oui_rx_num_recs(run.rx, OUI_REC_TRIM);
    double span = p->len * (double)((p->gi_short ? 16 : 32) + 128);
    long drift = lround(fabs(cases[c].ppm) * 1e-6 * span);
    long blocks = 0;
    long errors = check_bits(&run, 0, p, &blocks, why, sizeof(why));
    snprintf(text, sizeof(text),
             "bw%d gi_short=%d %+.0f ppm: %ld slips (drift %ld samples, %ld of the wrong sign), "
             "%ld trims, %ld bit errors, %ld blocks%s%s",
             p->bw40 ? 40 : 20, p->gi_short, cases[c].ppm, slips, drift, wrong_sign, trims, errors,
             blocks, why[0] ? ", " : "", why);
    result(slips >= 2 && labs(slips - drift) <= 1 && wrong_sign == 0 && trims == p->len - 2 &&
               errors == 0 && blocks == p->len,
           "track", text);
    oui_run_free(&run);
  }
}

/* Count restarts and pre-empted packet ends of a run */
static void count_restarts(const oui_rx_t *rx, long *restarts, long *preempted, long *completed) {
  *restarts = oui_rx_num_recs(rx, OUI_REC_RESTART);
  *preempted = *completed = 0;
  for (long r = 0; r < oui_rx_num_recs(rx, OUI_REC_PKT); r++) {
    oui_rec_t rec;
    oui_rx_rec(rx, OUI_REC_PKT, r, &rec);
    *preempted += rec.v[1] == OUI_PKT_PREEMPTED;
    *completed += rec.v[1] == OUI_PKT_OK;
  }
}

/* Stronger packets in the preamble or data of another pre-empt it, weaker steps do not */
static void test_restart_steps(void) {
  char text[400], why[160];
  static const struct {
    int nss;
    long overlap;
    double step_db;
    int restarts;
    const char *where;
  } cases[6] = {{1, 200, 20.0, 1, "STF"},   {1, 1200, 20.0, 1, "data"},
                {1, 1200, 3.0, 0, "data"},  {2, 150, 15.0, 1, "STF"},
                {2, 500, 15.0, 1, "LTF"},   {2, 1444, 15.0, 1, "data"}};
  for (int c = 0; c < 6; c++) {
    oui_scn_t scn;
    oui_scn_default(&scn);
    scn.seed = 23;
    scn.noise_dbfs = -55.0;
    scn.n_pkts = 2;
    for (int i = 0; i < 2; i++) {
      oui_pkt_cfg_t *p = &scn.pkt[i];
      oui_pkt_default(p);
      p->nss = i ? 1 : cases[c].nss;
      p->mod = OUI_QPSK;
      p->len = i ? 6 : 8;
      p->level_dbfs = -30.0 + i * cases[c].step_db;
      p->snr_db = 25.0 + i * cases[c].step_db;
      p->chan_seed = 40u + (uint32_t)i;
      p->data_seed = 50u + (uint32_t)i;
      if (cases[c].nss > 1) p->profile = OUI_CHAN_FLAT;
    }
    scn.pkt[1].overlap = cases[c].overlap;
    oui_run_t run;
    if (oui_run(&scn, &run) != 0) {
      result(0, "restart", oui_model_error());
      continue;
    }
    long restarts, preempted, completed, blocks = 0;
    count_restarts(run.rx, &restarts, &preempted, &completed);
    int ok = restarts == cases[c].restarts && preempted == cases[c].restarts;
    if (cases[c].restarts) {
      long errors = check_bits(&run, 1, &scn.pkt[1], &blocks, why, sizeof(why));
      ok = ok && errors == 0 && blocks == scn.pkt[1].len && check_header(&run, 1, &scn.pkt[1]);
      snprintf(text, sizeof(text), "+%.0f dB in the %s of %d stream%s, %ld sets after the STF: "
               "%ld restart, %ld pre-empted, second packet %ld blocks, %ld bit errors%s%s",
               cases[c].step_db, cases[c].where, cases[c].nss, cases[c].nss > 1 ? "s" : "",
               cases[c].overlap, restarts, preempted, blocks, errors, why[0] ? ", " : "", why);
    } else {
      snprintf(text, sizeof(text), "+%.0f dB in the %s of %d stream%s, %ld sets after the STF: "
               "%ld restarts, %ld pre-empted", cases[c].step_db, cases[c].where, cases[c].nss,
               cases[c].nss > 1 ? "s" : "", cases[c].overlap, restarts, preempted);
    }
    result(ok, "restart", text);
    oui_run_free(&run);
  }
}

/* Run a pair whose stronger second packet starts at packet sample arrive_p of the first */
static int preempt_pair(const oui_pkt_cfg_t pkt[2], const oui_cfg_t *cfg, long arrive_p,
                        uint32_t seed, long *lead, char *text, size_t len) {
  char why[160];
  oui_scn_t scn;
  oui_scn_default(&scn);
  if (cfg) scn.cfg = *cfg;
  scn.seed = seed;
  scn.agc_en = 0;
  scn.noise_dbfs = -60.0;
  scn.n_pkts = 2;
  scn.pkt[0] = pkt[0];
  scn.pkt[1] = pkt[1];
  scn.pkt[1].overlap = 384 + arrive_p;
  oui_run_t run;
  if (oui_run(&scn, &run) != 0) {
    snprintf(text, len, "%s", oui_model_error());
    return 0;
  }

  /* the first packet is pre-empted and the second decodes */
  long restarts, preempted, completed, blocks = 0;
  count_restarts(run.rx, &restarts, &preempted, &completed);
  long errors = check_bits(&run, 1, &scn.pkt[1], &blocks, why, sizeof(why));
  int ok = restarts == 1 && preempted == 1 && errors == 0 && blocks == scn.pkt[1].len &&
           check_header(&run, 1, &scn.pkt[1]);

  /* measure n_r from the second packet's first STF sample */
  oui_rec_t rec;
  oui_truth_t truth;
  *lead = -1;
  if (restarts >= 1 && oui_rx_rec(run.rx, OUI_REC_RESTART, 0, &rec) == 0 &&
      oui_stream_truth(run.stream, 1, &truth) == 0)
    *lead = (long)rec.smp - 4 - truth.stf_smp;
  snprintf(text, len, "seed %u, bw%d, GI %d, %d stream%s, %ld sets after p = 0: %ld restarts, "
           "%ld pre-empted, n_r %ld after the STF, second packet %ld blocks, %ld bit errors%s%s",
           seed, pkt[0].bw40 ? 40 : 20, pkt[0].gi_short ? OUI_GI_SHORT : OUI_GI_LONG, pkt[0].nss,
           pkt[0].nss > 1 ? "s" : "", arrive_p, restarts, preempted, *lead, blocks, errors,
           why[0] ? ", " : "", why);
  oui_run_free(&run);
  return ok;
}

/* Widen a range of n_r by one pair */
static void widen(long range[2], long lead) {
  if (lead < range[0]) range[0] = lead;
  if (lead > range[1]) range[1] = lead;
}

static int range_text(char *text, size_t len, const char *what, const long range[2]) {
  const char *gap = what[0] ? " " : "";
  if (range[0] > range[1]) return snprintf(text, len, ", no n_r%s%s", gap, what);
  return snprintf(text, len, ", n_r %ld to %ld sets after the STF%s%s", range[0], range[1], gap,
                  what);
}

/* Draw pair i of a sweep, the second packet one stream and step_db stronger */
static void pair_packets(oui_pkt_cfg_t pkt[2], int i, uint32_t seed, double step_db, int nss,
                         int profile) {
  for (int k = 0; k < 2; k++) {
    oui_pkt_cfg_t *p = &pkt[k];
    oui_pkt_default(p);
    p->bw40 = i % 2;
    p->gi_short = (i / 2) % 2;
    p->nss = k ? 1 : nss;
    p->mod = OUI_QPSK;
    p->len = k ? 6 : 8;
    p->level_dbfs = -30.0 + k * step_db;
    p->snr_db = 30.0 + k * step_db;
    p->profile = profile;
    p->chan_seed = 2 * seed + (uint32_t)k;
    p->data_seed = 2 * seed + 1000u + (uint32_t)k;
  }
}

/* Sweep pairs whose first packet is weaker by step_db, drawing the arrival in each */
static void preempt_sweep(const char *name, int mtf, double step_db, uint32_t seed0) {
  char text[400], summary[300];
  const int pairs = 40;
  int passed = 0;
  long train[2] = {100000, -100000}, other[2] = {100000, -100000};

  for (int i = 0; i < pairs; i++) {
    uint32_t seed = seed0 + (uint32_t)i;
    oui_pkt_cfg_t pkt[2];
    oui_rng_t rng;
    oui_rng_seed(&rng, seed);

    /* vary the first packet and draw where the second starts */
    pair_packets(pkt, i, seed, step_db, mtf ? 1 + (i / 4) % OUI_MAX_STREAMS : 1,
                 mtf ? OUI_CHAN_RAYLEIGH : OUI_CHAN_IDENTITY);
    for (int k = 0; k < 2; k++) {
      pkt[k].delay_spread_ns = 6.25 * (i % 3);
      pkt[k].rx_norm = mtf;
    }
    long arrive_p = mtf ? OUI_MTF_START + (long)(oui_rng_next(&rng) %
                                                 (uint64_t)(OUI_MTF_LEN * oui_n_ltf(pkt[0].nss)))
                        : 899 + (long)(oui_rng_next(&rng) % 301);

    long lead;
    int ok = preempt_pair(pkt, NULL, arrive_p, seed, &lead, text, sizeof(text));
    if (ok) {
      passed++;
      widen(mtf && pkt[0].nss > 1 ? train : other, lead);
    } else {
      result(0, name, text);
    }
  }
  int at = snprintf(summary, sizeof(summary), "+%.1f dB, seeds %u to %u: %d of %d pairs pre-empt "
                    "and decode", step_db, seed0, seed0 + (uint32_t)pairs - 1, passed, pairs);
  if (mtf) {
    at += range_text(summary + at, sizeof(summary) - (size_t)at,
                     "in the MTF of 2 or more streams", train);
    range_text(summary + at, sizeof(summary) - (size_t)at, "in the MTF of 1 stream", other);
  } else {
    range_text(summary + at, sizeof(summary) - (size_t)at, "in the data", other);
  }
  result(passed == pairs, name, summary);
}

/* Pairs that must still pre-empt with a long settle, the second packet 15 dB up */
static void settle_sweep(int settle, int data, uint32_t seed0) {
  char name[80], text[400], summary[300];
  const int pairs = 40;
  int passed = 0;
  long range[2] = {100000, -100000};
  oui_cfg_t cfg;
  oui_cfg_default(&cfg);
  cfg.plateau_len = 32;
  cfg.agc_settle = settle;
  snprintf(name, sizeof(name), "restart settle %d in the %s", settle, data ? "data" : "MTF");

  for (int i = 0; i < pairs; i++) {
    uint32_t seed = seed0 + (uint32_t)i;
    oui_pkt_cfg_t pkt[2];
    oui_rng_t rng;
    oui_rng_seed(&rng, seed);

    /* one stream each on identity channels */
    pair_packets(pkt, i, seed, 15.0, 1, OUI_CHAN_IDENTITY);

    /* draw the arrival in the MTF or 100 to 400 sets into the data */
    long arrive_p = data ? OUI_MTF_START + OUI_MTF_LEN + 100 + (long)(oui_rng_next(&rng) % 301)
                         : OUI_MTF_START + (long)(oui_rng_next(&rng) % OUI_MTF_LEN);
    long lead;
    if (preempt_pair(pkt, &cfg, arrive_p, seed, &lead, text, sizeof(text))) {
      passed++;
      widen(range, lead);
    } else {
      result(0, name, text);
    }
  }
  int at = snprintf(summary, sizeof(summary), "plateau 32, +15 dB, seeds %u to %u: %d of %d pairs "
                    "pre-empt and decode", seed0, seed0 + (uint32_t)pairs - 1, passed, pairs);
  range_text(summary + at, sizeof(summary) - (size_t)at, "", range);
  result(passed == pairs, name, summary);
}

/* Packets of two to four streams with a weak transmit antenna 0 never pre-empt themselves */
static void test_restart_own_fields(void) {
  char text[300];
  static const double column0_db[5] = {-6.0, -11.0, -16.0, -21.0, -26.0};
  long packets = 0, restarts = 0, detected = 0, acquired = 0, completed = 0;

  for (int run_index = 0; run_index < 8; run_index++) {
    oui_scn_t scn;
    oui_scn_default(&scn);
    scn.seed = 700u + (uint32_t)run_index;
    scn.noise_dbfs = -61.0;
    scn.n_pkts = 15;

    /* fill one run per bandwidth, GI and profile with every stream count and column gain */
    for (int k = 0; k < scn.n_pkts; k++) {
      oui_pkt_cfg_t *p = &scn.pkt[k];
      oui_pkt_default(p);
      p->bw40 = run_index % 2;
      p->gi_short = (run_index / 2) % 2;
      p->nss = 2 + k % 3;
      p->mod = OUI_QPSK;
      p->len = 4;
      p->level_dbfs = -21.0;
      p->snr_db = 40.0;
      p->delay_spread_ns = run_index >= 4 ? 50.0 : 0.0;
      p->tx_gain_db[0] = column0_db[k / 3];
      p->chan_seed = 800u + 16u * (uint32_t)run_index + (uint32_t)k;
      p->data_seed = 900u + 16u * (uint32_t)run_index + (uint32_t)k;
    }
    oui_run_t run;
    if (oui_run(&scn, &run) != 0) {
      result(0, "restart own fields", oui_model_error());
      continue;
    }

    /* count the runs' packets and their ends */
    long r, pre, done;
    count_restarts(run.rx, &r, &pre, &done);
    packets += scn.n_pkts;
    restarts += r;
    completed += done;
    detected += oui_rx_num_recs(run.rx, OUI_REC_DET);
    acquired += oui_rx_num_recs(run.rx, OUI_REC_TIM);
    printf("  bw%d, GI %d, %s: %d packets, %ld restarts\n", run_index % 2 ? 40 : 20,
           (run_index / 2) % 2 ? OUI_GI_SHORT : OUI_GI_LONG,
           run_index >= 4 ? "50 ns Rayleigh" : "flat Rayleigh", scn.n_pkts, r);
    oui_run_free(&run);
  }
  snprintf(text, sizeof(text), "2 to 4 streams, transmit antenna 0 -6 to -26 dB: %ld packets, "
           "%ld detected, %ld acquired, %ld completed, %ld restarts", packets, detected, acquired,
           completed, restarts);
  result(restarts == 0 && detected == packets && acquired == packets, "restart own fields", text);
}

/* Largest |C|^2 / (P Pd) over the packet's own training span and over the rest of its MTF and data */
static void own_ratio(const oui_stream_t *st, long p0, int nss, long end, double *mtf_max,
                      double *data_max, int *run_max) {
  double complex x[96][OUI_NUM_ANT], prods[96], c = 0.0;
  double pw[96], powers[96], power = 0.0;
  long span_end = OUI_MTF_START + (long)OUI_MTF_LEN * oui_n_ltf(nss);
  int run = 0;

  memset(x, 0, sizeof(x));
  memset(prods, 0, sizeof(prods));
  memset(pw, 0, sizeof(pw));
  memset(powers, 0, sizeof(powers));
  for (long n = p0 + OUI_MTF_START - 96; n < end; n++) {
    uint32_t word[OUI_NUM_ANT];
    oui_cpx_t raw[OUI_NUM_ANT];
    oui_stream_set(st, n, word);
    oui_unpack_set(word, raw);

    /* slide the lag-32 correlation and the power over 64 sets */
    int slot = (int)(n % 96);
    double complex prod = 0.0;
    double p = 0.0;
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      double complex v = raw[a].re + I * raw[a].im;
      prod += v * conj(x[(slot + 64) % 96][a]);
      p += creal(v) * creal(v) + cimag(v) * cimag(v);
      x[slot][a] = v;
    }
    c += prod - prods[(slot + 32) % 96];
    power += p - pw[(slot + 32) % 96];
    prods[slot] = prod;
    pw[slot] = p;

    /* the delayed window power is the power 32 sets back */
    powers[slot] = power;
    double power_d = powers[(slot + 64) % 96];
    long pk = n - p0;
    if (pk < OUI_MTF_START || power <= 0.0 || power_d <= 0.0) continue;
    double ratio = (creal(c) * creal(c) + cimag(c) * cimag(c)) / (power * power_d);
    int in_span = pk >= OUI_TRAIN_START && pk < span_end;
    double *top = in_span ? mtf_max : data_max;
    if (ratio > *top) *top = ratio;
    run = in_span && ratio > 0.5 ? run + 1 : 0;
    if (run > *run_max) *run_max = run;
  }
}

/*
 * Own fields of lone multi-stream packets with a weak transmit antenna 0 at plateau 0 to 15.
 * Space the packets widely, because a short plateau detects the trailing edge of a packet and
 * the false alarm can re-arm the search inside the next STF.
 */
static void test_restart_small_plateau(void) {
  char text[400];
  const int per_run = 8;
  long packets = 0, restarts = 0, acquired = 0, completed = 0;
  double mtf_max = 0.0, data_max = 0.0;
  int run_max = 0;

  for (int plateau = 0; plateau <= 15; plateau++) {
    long r_plateau = 0;
    for (int run_index = 0; run_index < 4; run_index++) {
      oui_scn_t scn;
      oui_scn_default(&scn);
      scn.seed = 3000u + 4u * (uint32_t)plateau + (uint32_t)run_index;
      scn.noise_dbfs = -61.0;
      scn.cfg.plateau_len = plateau;
      scn.n_pkts = per_run;

      /* step the stream count and the column gain through the whole sweep */
      for (int k = 0; k < per_run; k++) {
        oui_pkt_cfg_t *p = &scn.pkt[k];
        int draw = (plateau * 4 + run_index) * per_run + k;
        oui_pkt_default(p);
        p->bw40 = run_index % 2;
        p->gi_short = (draw / 3) % 2;
        p->nss = 2 + draw % (OUI_MAX_STREAMS - 1);
        p->mod = OUI_QPSK;
        p->len = 4;
        p->gap = 1200;
        p->level_dbfs = -21.0;
        p->snr_db = 40.0;
        p->delay_spread_ns = run_index >= 2 ? 50.0 : 0.0;
        p->tx_gain_db[0] = -6.0 - 5.0 * ((draw / 2) % 5);
        p->chan_seed = 5000u + (uint32_t)draw;
        p->data_seed = 7000u + (uint32_t)draw;
      }
      oui_run_t run;
      if (oui_run(&scn, &run) != 0) {
        result(0, "restart own fields small plateau", oui_model_error());
        continue;
      }

      /* count the ends and measure the ratio from each acquired packet's p0 */
      long r, pre, done;
      count_restarts(run.rx, &r, &pre, &done);
      packets += per_run;
      restarts += r;
      r_plateau += r;
      completed += done;
      acquired += oui_rx_num_recs(run.rx, OUI_REC_TIM);
      for (long i = 0; i < oui_rx_num_recs(run.rx, OUI_REC_TIM); i++) {
        oui_rec_t tim;
        oui_truth_t truth;
        oui_rx_rec(run.rx, OUI_REC_TIM, i, &tim);
        long p0 = (long)(tim.smp - ((tim.smp - (uint32_t)tim.v[0]) & 0xffffu));
        for (int k = 0; k < per_run; k++)
          if (oui_stream_truth(run.stream, k, &truth) == 0 && p0 > truth.stf_smp &&
              p0 < truth.end_smp)
            own_ratio(run.stream, p0, scn.pkt[k].nss, truth.end_smp, &mtf_max, &data_max,
                      &run_max);
      }
      oui_run_free(&run);
    }
    printf("  plateau %d: %d packets, %ld restarts\n", plateau, 4 * per_run, r_plateau);
  }
  printf("  max |C|^2 / (P Pd): %.3f in the own training span, at most %d sets in a row above 1/2, "
         "%.3f from the MTF on outside it (measured)\n", mtf_max, run_max, data_max);
  snprintf(text, sizeof(text), "2 to %d streams, transmit antenna 0 -6 to -26 dB, plateau 0 to 15: "
           "%ld packets, %ld acquired, %ld completed, %ld restarts", OUI_MAX_STREAMS, packets,
           acquired, completed, restarts);
  result(restarts == 0 && acquired == packets && completed == packets,
         "restart own fields small plateau", text);
}

/* Push a word stream and answer each header from its own LLRs, as the external decoder does */
static void push_with_headers(oui_rx_t *rx, const uint32_t (*words)[OUI_NUM_ANT], long len,
                              int bw40) {
  long acc[32] = {0}, beat_at = 0, det_seen = 0, det_smp = -1;
  int ndata = oui_data_tones(bw40), answer = 0, tag = 0;
  uint32_t info = 0;

  for (long n = 0; n < len; n++) {
    /* answer a decoded header before the next set */
    if (answer) {
      int ok = oui_crc8(info & 0xffffffu) == (info >> 24);
      oui_rx_hdr(rx, tag, ok, (int)(info & 3) + 1, (int)((info >> 2) & 3),
                 (int)((info >> 4) & 0xfff));
      answer = 0;
    }
    oui_rx_push(rx, words[n]);

    /* report o_det_valid between the strobes of sets n_d + 2 and n_d + 3 */
    if (oui_rx_num_recs(rx, OUI_REC_DET) > det_seen) {
      oui_rec_t rec;
      oui_rx_rec(rx, OUI_REC_DET, det_seen++, &rec);
      det_smp = (long)rec.smp;
    }
    if (det_smp >= 0 && n == det_smp + 2) {
      oui_rx_det_edge(rx, (int)det_smp);
      det_smp = -1;
    }

    /* combine the header LLRs */
    for (; beat_at < oui_rx_num_beats(rx); beat_at++) {
      const oui_beat_t *b = oui_rx_beat(rx, beat_at);
      if (!((b->user >> 21) & 1)) continue;
      int sym = (int)((b->user >> 9) & 0xfff), k = (int)((b->user >> 2) & 0x7f);
      int d = data_index(bw40, k >= 64 ? k - 128 : k);
      if (d < 0) continue;
      if (sym == 0 && d == 0) memset(acc, 0, sizeof(acc));
      int j = sym * ndata + d;
      acc[j % 32] += oui_pn(j) ? -llr_of(b, 0) : llr_of(b, 0);
      if (sym == 1 && b->last) {
        info = 0;
        for (int i = 0; i < 32; i++)
          if (acc[i] > 0) info |= 1u << i;
        tag = (int)((b->user >> 22) & 0xf);
        answer = 1;
      }
    }
  }
}

/*
 * A multi-stream packet whose transmit antenna 0 is weak, alone or with a second packet on the
 * plain unitary channel arriving at its packet sample arrive_p, step_db above its data power.
 */
static void weak_column_case(int bw40, int nss, int two, double step_db, long arrive_p,
                             int preempt) {
  char text[400], why[160];
  const double column0_db = -12.0, level_dbfs = -21.0, noise_dbfs = -60.0;
  const long lead = 400, tail = 1200;
  oui_pkt_cfg_t pkt[2];
  oui_tx_t tx[2];
  long start[2] = {lead, lead + 384 + arrive_p};
  double amp[2], gain0[2] = {pow(10.0, column0_db / 20.0), 1.0};
  for (int i = 0; i < 1 + two; i++) {
    oui_pkt_default(&pkt[i]);
    pkt[i].bw40 = bw40;
    pkt[i].nss = i ? 1 : nss;
    pkt[i].mod = OUI_QPSK;
    pkt[i].len = 6;
    pkt[i].data_seed = (uint32_t)(61 + 8 * bw40 + 2 * nss + i);
    if (oui_tx_build(&tx[i], &pkt[i]) != 0) {
      result(0, "restart weak column", "transmitter rejected the packet");
      return;
    }
  }

  /* set the second packet's long training step_db above the first packet's data */
  double data_power = (gain0[0] * gain0[0] + 3.0) / 4.0;
  amp[0] = pow(10.0, level_dbfs / 20.0);
  amp[1] = amp[0] * sqrt(data_power) * pow(10.0, step_db / 20.0);

  /* apply the unitary flat channel with column 0 scaled, then noise and the ADC */
  long len = (two ? start[1] + tx[1].n_smp : lead + tx[0].n_smp) + tail;
  uint32_t (*words)[OUI_NUM_ANT] = malloc(sizeof(*words) * (size_t)len);
  double sigma = pow(10.0, noise_dbfs / 20.0);
  oui_rng_t rng;
  oui_rng_seed(&rng, (uint64_t)(62 + 8 * bw40 + 2 * nss + two));
  for (long n = 0; n < len; n++) {
    oui_cpx_t adc[OUI_NUM_ANT];
    for (int r = 0; r < OUI_NUM_ANT; r++) {
      double complex v = 0.0;
      for (int i = 0; i < 1 + two; i++) {
        long k = n - start[i];
        for (int t = 0; k >= 0 && k < tx[i].n_smp && t < OUI_NUM_ANT; t++) {
          double complex x = tx[i].x[t][k].re + I * tx[i].x[t][k].im;
          v += amp[i] * (t == 0 ? gain0[i] : 1.0) * cexp(-I * 2.0 * M_PI * r * t / 4.0) * x;
        }
      }
      double re, im;
      oui_rng_gauss(&rng, &re, &im);
      v += sigma * (re + I * im);
      adc[r].re = (int32_t)oui_sat(llround(creal(v) * 2048.0), OUI_SMP_W);
      adc[r].im = (int32_t)oui_sat(llround(cimag(v) * 2048.0), OUI_SMP_W);
    }
    for (int r = 0; r < OUI_NUM_ANT; r++) words[n][r] = oui_pack_smp(adc, r);
  }

  oui_rx_t *rx = oui_rx_new(4, 1);
  oui_cfg_t cfg;
  oui_cfg_default(&cfg);
  cfg.bw40 = bw40;
  cfg.gi_short = pkt[0].gi_short;
  oui_rx_cfg(rx, &cfg);
  push_with_headers(rx, (const uint32_t(*)[OUI_NUM_ANT])words, len, bw40);

  /* find the received packet by its accepted stream count */
  long restarts, preempted, completed, blocks = 0, errors;
  int received = two && preempt, tag = -1, ok;
  count_restarts(rx, &restarts, &preempted, &completed);
  for (long i = 0; i < oui_rx_num_recs(rx, OUI_REC_HDR_RET); i++) {
    oui_rec_t rec;
    oui_rx_rec(rx, OUI_REC_HDR_RET, i, &rec);
    if (tag < 0 && rec.v[5] == OUI_HDR_R_ACCEPT && rec.v[2] == pkt[received].nss) tag = rec.v[0];
  }
  errors = check_llrs(rx, tag, tx[received].bits, tx[received].n_bits, &pkt[received], &blocks,
                      why, sizeof(why));

  /* check bits only where no other packet overlaps the received one */
  if (received)
    ok = restarts == 1 && preempted == 1 && completed == 1 && errors == 0;
  else
    ok = restarts == 0 && preempted == 0 && completed >= 1 && errors >= 0 && (two || errors == 0);
  ok = ok && blocks == pkt[received].len;
  char second[80] = "";
  if (two)
    snprintf(second, sizeof(second), ", +%.0f dB over its data at p = %ld", step_db, arrive_p);
  snprintf(text, sizeof(text), "bw%d, %d streams, flat, transmit antenna 0 %+.0f dB%s: %ld "
           "restarts, %ld completed, packet %d %ld blocks, %ld bit errors%s%s",
           bw40 ? 40 : 20, nss, column0_db, second, restarts, completed, received, blocks, errors,
           why[0] ? ", " : "", why);
  result(ok, "restart weak column", text);
  oui_rx_free(rx);
  free(words);
  for (int i = 0; i < 1 + two; i++) oui_tx_free(&tx[i]);
}

static void test_restart_weak_column(void) {
  for (int bw40 = 0; bw40 < 2; bw40++)
    for (int nss = 2; nss <= OUI_MAX_STREAMS; nss++) weak_column_case(bw40, nss, 0, 0.0, 0, 0);

  /* Step the second packet's long training 0 and 15 dB above the first packet's data. Both
     steps pass the power test against the weak preamble, but only the second makes |C|^2 / (P Pd)
     dominant, at about 0.88 against 0.11 for the first. */
  for (int bw40 = 0; bw40 < 2; bw40++) {
    int nss = bw40 ? 4 : 2;
    long arrive = bw40 ? 1400 : 1040;
    weak_column_case(bw40, nss, 1, 0.0, arrive, 0);
    weak_column_case(bw40, nss, 1, 15.0, arrive, 1);
  }
}

/* Last record of a kind made before sample limit, -1 when none */
static long last_rec_before(const oui_rx_t *rx, int kind, uint32_t limit, oui_rec_t *rec) {
  long found = -1;
  for (long i = 0; i < oui_rx_num_recs(rx, kind); i++) {
    oui_rec_t r;
    oui_rx_rec(rx, kind, i, &r);
    if (r.smp < limit) {
      found = i;
      *rec = r;
    }
  }
  return found;
}

/* Fine increment of a packet whose NCO holds only its coarse load from the clear on */
static int32_t fine_without_trim(const oui_stream_t *st, uint32_t clear_at, uint32_t coarse_at,
                                 int32_t coarse, uint32_t p0, int32_t *angle) {
  oui_cpx_t y[OUI_FFT_N][OUI_NUM_ANT];
  uint32_t theta = 0;
  int32_t freq = 0;
  int64_t f_re = 0, f_im = 0;

  memset(y, 0, sizeof(y));
  for (uint32_t n = clear_at; n <= p0 + 255; n++) {
    uint32_t word[OUI_NUM_ANT];
    oui_cpx_t raw[OUI_NUM_ANT], rot[OUI_NUM_ANT];
    int32_t cs, sn;

    /* step the phase with the coarse increment alone */
    if (n == coarse_at) freq = coarse;
    theta = n == clear_at ? 0 : (theta + (uint32_t)freq) & 0xffffffu;
    oui_stream_set(st, (long)n, word);
    oui_unpack_set(word, raw);
    oui_sincos(theta, OUI_NCO_W, 16, &cs, &sn);
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      rot[a].re = (int32_t)oui_sat(
          oui_round_shift((int64_t)raw[a].re * cs + (int64_t)raw[a].im * sn, 15), OUI_SMP_W);
      rot[a].im = (int32_t)oui_sat(
          oui_round_shift((int64_t)raw[a].im * cs - (int64_t)raw[a].re * sn, 15), OUI_SMP_W);
    }

    /* sum the lag-128 products over the second long symbol */
    if (n >= p0 + 128) {
      int64_t re = 0, im = 0;
      for (int a = 0; a < OUI_NUM_ANT; a++) {
        const oui_cpx_t *d = &y[n % OUI_FFT_N][a];
        re += (int64_t)rot[a].re * d->re + (int64_t)rot[a].im * d->im;
        im += (int64_t)rot[a].im * d->re - (int64_t)rot[a].re * d->im;
      }
      f_re += oui_sat(oui_round_shift(re, 9), 17);
      f_im += oui_sat(oui_round_shift(im, 9), 17);
    }
    memcpy(y[n % OUI_FFT_N], rot, sizeof(y[0]));
  }
  *angle = oui_cordic(f_re, f_im, 24, OUI_ANGLE_W, 14, NULL);
  int64_t fine = ((int64_t)*angle * 2) & 0xffffff;
  return (int32_t)(fine >= 0x800000 ? fine - 0x1000000 : fine);
}

/* The last trim of a pre-empted packet, sent after the next coarse load, never reaches it */
static void test_restart_trim(void) {
  char text[400], why[160];
  oui_scn_t scn;
  oui_scn_default(&scn);
  scn.seed = 29;
  scn.noise_dbfs = -55.0;
  scn.cfg.agc_settle = 1;
  scn.cfg.loop_gain = 0x91;
  scn.n_pkts = 2;
  for (int i = 0; i < 2; i++) {
    oui_pkt_cfg_t *p = &scn.pkt[i];
    oui_pkt_default(p);
    p->nss = 1;
    p->mod = OUI_QPSK;
    p->len = i ? 6 : 12;
    p->level_dbfs = -30.0 + i * 15.0;
    p->snr_db = 25.0 + i * 15.0;
    p->cfo_hz = i ? -60e3 : 90e3;
    p->chan_seed = 70u + (uint32_t)i;
    p->data_seed = 80u + (uint32_t)i;
  }

  /* Start the stronger packet so that the restart comes soon after a data window starts. That
     symbol still completes and sends its trim after the next packet's coarse load. */
  scn.pkt[1].overlap = 1499;
  oui_run_t run;
  if (oui_run(&scn, &run) != 0) {
    result(0, "restart trim", oui_model_error());
    return;
  }

  /* find the restart and the next packet's clear, coarse load, timing and fine estimate */
  oui_rec_t restart, det, clear, coarse, tim, fine, trim;
  int have = oui_rx_rec(run.rx, OUI_REC_RESTART, 0, &restart) == 0 &&
             oui_rx_num_recs(run.rx, OUI_REC_RESTART) == 1 &&
             oui_rx_rec(run.rx, OUI_REC_DET, 1, &det) == 0 &&
             oui_rx_rec(run.rx, OUI_REC_COARSE, oui_rx_num_recs(run.rx, OUI_REC_COARSE) - 1,
                        &coarse) == 0 &&
             oui_rx_rec(run.rx, OUI_REC_TIM, 1, &tim) == 0 &&
             oui_rx_rec(run.rx, OUI_REC_FINE, 1, &fine) == 0 &&
             last_rec_before(run.rx, OUI_REC_NCO_CLEAR, det.smp, &clear) >= 0;
  uint32_t p0 = 0, fine_load = 0;
  if (have) {
    p0 = tim.smp - ((tim.smp - (uint32_t)tim.v[0]) & 0xffffu);
    fine_load = p0 + OUI_FINE_CFO_LAND;
    have = coarse.smp > restart.smp && last_rec_before(run.rx, OUI_REC_TRIM, fine_load, &trim) >= 0;
  }
  if (!have) {
    result(0, "restart trim", "the run lacks a restart, a second detection, timing or trim");
    oui_run_free(&run);
    return;
  }

  /* the precondition: a non-zero trim of the pre-empted packet after the next coarse load */
  int late = trim.smp > coarse.smp && trim.v[0] != 0;
  int32_t angle = 0;
  int32_t expect = fine_without_trim(run.stream, clear.smp, coarse.smp, coarse.v[2], p0, &angle);
  long blocks = 0;
  long errors = check_bits(&run, 1, &scn.pkt[1], &blocks, why, sizeof(why));
  snprintf(text, sizeof(text), "AGC_SETTLE 1, LOOP_GAIN 0x91: restart at set %u, coarse load at "
           "%u, trim %d sent at %u, fine %d (angle %d) against %d (angle %d) without the trim, "
           "second packet %ld blocks, %ld bit errors%s%s", restart.smp, coarse.smp, trim.v[0],
           trim.smp, fine.v[3], fine.v[4], expect, angle, blocks, errors, why[0] ? ", " : "", why);
  result(late && fine.v[3] == expect && fine.v[4] == angle && errors == 0 &&
             blocks == scn.pkt[1].len,
         "restart trim", text);
  oui_run_free(&run);
}

/* Look for the MTF flush, training-complete event and data pass of one tag */
static int train_of_tag(const oui_rx_t *rx, int tag, uint32_t *last_mtf, int *trained,
                        int *passed) {
  oui_rec_t rec;
  int found = 0;

  *trained = *passed = 0;
  for (long i = 0; oui_rx_rec(rx, OUI_REC_FLUSH, i, &rec) == 0; i++)
    if (rec.v[0] == tag && rec.v[6] == OUI_SYM_MTF) {
      *last_mtf = rec.smp;
      found = 1;
    }
  for (long i = 0; oui_rx_rec(rx, OUI_REC_TRAIN, i, &rec) == 0; i++) *trained += rec.v[0] == tag;
  for (long i = 0; oui_rx_rec(rx, OUI_REC_H_PASS, i, &rec) == 0; i++)
    *passed += rec.v[0] == tag && rec.v[4] == 1;
  return found;
}

/* A restart whose n_e is one, two or three sets after the last MTF sample, at ten cycles a set */
static void test_restart_train(void) {
  char text[400];
  static const struct {
    uint32_t seed;
    long arrive_p;
    long after;
  } cases[3] = {{44, 661, 1}, {44, 653, 2}, {43, 659, 3}};

  for (int c = 0; c < 3; c++) {
    oui_scn_t scn;
    oui_scn_default(&scn);
    scn.seed = cases[c].seed;
    scn.agc_en = 0;
    scn.noise_dbfs = -60.0;
    scn.n_pkts = 2;
    for (int k = 0; k < 2; k++) {
      oui_pkt_cfg_t *p = &scn.pkt[k];
      oui_pkt_default(p);
      p->bw40 = 0;
      p->nss = 1;
      p->mod = OUI_QPSK;
      p->len = k ? 6 : 8;
      p->level_dbfs = -30.0 + k * 15.0;
      p->snr_db = 30.0 + k * 15.0;
      p->profile = OUI_CHAN_IDENTITY;
      p->chan_seed = 60u + (uint32_t)k;
      p->data_seed = 70u + (uint32_t)k;
    }
    scn.pkt[1].overlap = 384 + cases[c].arrive_p;
    oui_run_t run;
    if (oui_run(&scn, &run) != 0) {
      result(0, "restart train race", oui_model_error());
      return;
    }

    /* find n_e and the last MTF sample of the pre-empted packet */
    oui_rec_t restart;
    uint32_t last_mtf = 0;
    int trained = 0, passed = 0;
    int have = oui_rx_num_recs(run.rx, OUI_REC_RESTART) == 1 &&
               oui_rx_rec(run.rx, OUI_REC_RESTART, 0, &restart) == 0 &&
               train_of_tag(run.rx, 0, &last_mtf, &trained, &passed);
    long after = have ? (long)(int32_t)(restart.smp - last_mtf) : 0;
    if (after != cases[c].after) {
      snprintf(text, sizeof(text), "seed %u, stronger packet at p = %ld: n_e %ld sets after the "
               "last MTF sample, placed for %ld", cases[c].seed, cases[c].arrive_p, after,
               cases[c].after);
      result(0, "restart train race", text);
      oui_run_free(&run);
      continue;
    }

    /* Expect the event when o_train_valid, 2 cycles after the flush start 21 cycles after the
       strobe of the last MTF sample, is no earlier than i_restart_valid, 1 cycle after the
       strobe of n_e. */
    long cycles = 0;
    for (uint32_t n = last_mtf + 1; n != restart.smp + 1; n++)
      cycles += oui_stream_gap(run.stream, (long)n);
    int expect = cycles + 1 >= 21 + 2;
    snprintf(text, sizeof(text), "n_e %ld set%s (%ld cycles) after the last MTF sample %u: %d "
             "training-complete record%s and %d data pass%s for tag 0, expected %d", after,
             after > 1 ? "s" : "", cycles, last_mtf, trained, trained == 1 ? "" : "s", passed,
             passed == 1 ? "" : "es", expect);
    result(trained == expect && passed == expect, "restart train race", text);
    oui_run_free(&run);
  }
}

static void test_restart(void) {
  printf("== restart on a stronger packet\n");
  test_restart_steps();
  preempt_sweep("restart in the MTF", 1, 15.0, 1100);
  preempt_sweep("restart in the data", 0, 10.5, 1200);
  for (int settle = 120; settle <= 136; settle += 16) {
    settle_sweep(settle, 0, 1300);
    settle_sweep(settle, 1, 1400);
  }
  test_restart_own_fields();
  test_restart_small_plateau();
  test_restart_weak_column();
  test_restart_trim();
  test_restart_train();
}

/* Detection at 3 dB and false alarms on noise */
static void test_detect(int packets, long noise_symbols) {
  char text[200];
  int detected, acquired;
  printf("== detection at 3 dB over %d packets, unitary channel without fading\n", packets);
  run_detect(packets, OUI_CHAN_FLAT, 0.0, &detected, &acquired);
  snprintf(text, sizeof(text), "%d of %d detected in their STF, %d acquired, need 99%%", detected,
           packets, acquired);
  result(detected * 100 >= 99 * packets && acquired * 100 >= 99 * packets, "detect 3 dB", text);

  /* Rayleigh fading sets the SNR only on average, so these are measurements, not checks */
  run_detect(packets, OUI_CHAN_RAYLEIGH, 50.0, &detected, &acquired);
  printf("  Rayleigh, 50 ns: %d of %d detected, %d acquired (measured)\n", detected, packets,
         acquired);

  printf("== false alarms on %ld noise-only symbols\n", noise_symbols);
  oui_scn_t scn;
  oui_scn_default(&scn);
  scn.cfg.det_thr = 0x1800;
  scn.cfg.plateau_len = 32;
  scn.n_pkts = 0;
  scn.tail = noise_symbols * 144;
  scn.seed = 5;
  oui_run_t run;
  if (oui_run(&scn, &run) != 0) {
    result(0, "false alarm", oui_model_error());
    return;
  }
  long alarms = oui_rx_num_recs(run.rx, OUI_REC_DET);
  snprintf(text, sizeof(text), "%ld detections, limit %ld", alarms, noise_symbols / 10000);
  result(alarms * 10000 <= noise_symbols, "false alarm", text);
  oui_run_free(&run);

  /* count detections at fixed levels without AGC */
  printf("== false alarms without AGC, noise -50 to -20 dBFS, 1,500 symbols each\n");
  alarms = 0;
  for (int level = -50; level <= -20; level += 5) {
    oui_scn_default(&scn);
    scn.cfg.det_thr = 0x1800;
    scn.cfg.plateau_len = 32;
    scn.n_pkts = 0;
    scn.agc_en = 0;
    scn.noise_dbfs = level;
    scn.tail = 1500L * 144;
    scn.seed = (uint32_t)(600 - level);
    if (oui_run(&scn, &run) != 0) {
      result(0, "false alarm", oui_model_error());
      return;
    }
    long n = oui_rx_num_recs(run.rx, OUI_REC_DET);
    printf("  %d dBFS: %ld detections\n", level, n);
    alarms += n;
    oui_run_free(&run);
  }
  snprintf(text, sizeof(text), "%ld detections in 10,500 symbols, limit 1", alarms);
  result(alarms <= 1, "false alarm low level", text);
}

int main(int argc, char **argv) {
  int first = 1;

  /* read the known failures first */
  if (argc > 2 && !strcmp(argv[1], "--known")) {
    read_known(argv[2]);
    first = 3;
  }

  int all = argc <= first;
  for (int i = first; i < argc || all; i++) {
    const char *name = all ? "all" : argv[i];
    int any = !strcmp(name, "all");
    if (any || !strcmp(name, "tables")) test_tables();
    if (any || !strcmp(name, "fft")) test_fft();
    if (any || !strcmp(name, "cfo")) test_cfo();
    if (any || !strcmp(name, "channel")) test_channel();
    if (any || !strcmp(name, "ber")) test_ber();
    if (any || !strcmp(name, "acq")) test_acq();
    if (any || !strcmp(name, "detect")) test_detect(100, 10000);
    if (any || !strcmp(name, "b2b")) test_back_to_back();
    if (any || !strcmp(name, "restart")) test_restart();
    if (any || !strcmp(name, "track")) test_track();
    if (any || !strcmp(name, "rank")) test_rank();
    if (all) break;
  }
  /* a listed case that no longer exists is a stale list */
  for (int k = 0; all && k < n_known; k++)
    if (!known[k].seen) {
      printf("FAIL known issues: %s names no case of the self-test\n", known[k].name);
      failures++;
    }

  printf("%s: %d failure%s, %d known failure%s\n", failures ? "FAIL" : "PASS", failures,
         failures == 1 ? "" : "s", known_failures, known_failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
