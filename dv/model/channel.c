/* Channel, AGC and ADC */

#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "oui_model.h"

#define FS_HZ 40e6
#define MAX_TAPS 8
#define INTERP_HALF 32
#define INTERP_BETA 8.0
#define AGC_WINDOW 32
#define AGC_STEP 16
#define AGC_HYST_DB 1.0
#define AGC_MIN_DB (-30.0)
#define AGC_MAX_DB 40.0

struct oui_stream {
  oui_scn_t scn;
  long len;
  uint32_t (*word)[OUI_NUM_ANT];
  uint16_t *gap;
  long pkt_stf[OUI_MAX_PKTS];
  long pkt_p0[OUI_MAX_PKTS];
  long pkt_end[OUI_MAX_PKTS];
  double agc_db[OUI_MAX_PKTS];
  oui_tx_t tx[OUI_MAX_PKTS];
  int n_cfg;
  long cfg_smp[OUI_MAX_PKTS + 1];
  oui_cfg_t cfg[OUI_MAX_PKTS + 1];
};

static char error_text[256];

const char *oui_model_error(void) { return error_text; }

static void set_error(const char *text, int pkt) {
  snprintf(error_text, sizeof(error_text), "%s (packet %d)", text, pkt);
}

/* Register reset values */
void oui_cfg_default(oui_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->enable = 1;
  cfg->bw40 = 1;
  cfg->gi_short = 1;
  cfg->smooth = 0;
  cfg->det_thr = 0x1800;
  cfg->plateau_len = 32;
  cfg->restart_ratio = 3;
  cfg->agc_settle = 64;
  cfg->sigma2_floor = 16;
  cfg->llr_scale = 32;
  cfg->loop_gain = 0x99;
}

void oui_pkt_default(oui_pkt_cfg_t *pkt) {
  memset(pkt, 0, sizeof(*pkt));
  pkt->bw40 = 1;
  pkt->gi_short = 1;
  pkt->nss = 4;
  pkt->mod = OUI_QAM64;
  pkt->len = 4;
  pkt->snr_db = 30.0;
  pkt->level_dbfs = -15.0;
  pkt->profile = OUI_CHAN_RAYLEIGH;
  pkt->delay_spread_ns = 50.0;
  pkt->chan_seed = 1;
  pkt->data_seed = 1;
  pkt->gap = 400;
  pkt->hdr_outcome = OUI_HDR_ACCEPT;
}

void oui_scn_default(oui_scn_t *scn) {
  memset(scn, 0, sizeof(*scn));
  scn->seed = 1;
  oui_cfg_default(&scn->cfg);
  scn->max_streams = 4;
  scn->bw40_en = 1;
  scn->n_pkts = 1;
  oui_pkt_default(&scn->pkt[0]);
  scn->tail = 400;
  scn->noise_dbfs = -45.0;
  scn->agc_en = 1;
  scn->agc_target_dbfs = -15.0;
  scn->strobe_mode = OUI_STROBE_EVEN;
}

/* Kaiser-windowed sinc, fractional delay interpolation */
static double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  for (int k = 1; k < 40; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

static double complex interp(const double complex *z, long n, double t) {
  long base = (long)floor(t);
  double frac = t - (double)base;
  double complex acc = 0;
  double norm = bessel_i0(INTERP_BETA);
  for (int i = -INTERP_HALF + 1; i <= INTERP_HALF; i++) {
    long k = base + i;
    if (k < 0 || k >= n) continue;
    double d = frac - i;
    double r = d / INTERP_HALF;
    if (r <= -1.0 || r >= 1.0) continue;
    double w = bessel_i0(INTERP_BETA * sqrt(1.0 - r * r)) / norm;
    double s = (fabs(d) < 1e-12) ? 1.0 : sin(M_PI * d) / (M_PI * d);
    acc += z[k] * s * w;
  }
  return acc;
}

/* Draw the channel of one packet before the column gains, h[rx][tx][tap] */
static int draw_taps(const oui_pkt_cfg_t *pkt, double complex h[4][4][MAX_TAPS]) {
  oui_rng_t rng;
  oui_rng_seed(&rng, ((uint64_t)pkt->chan_seed << 20) ^ 0x5a5a1234u);
  memset(h, 0, sizeof(double complex) * 4 * 4 * MAX_TAPS);
  int taps = 1;
  if (pkt->profile == OUI_CHAN_FLAT) {
    for (int r = 0; r < 4; r++)
      for (int t = 0; t < 4; t++) h[r][t][0] = cexp(-I * 2.0 * M_PI * r * t / 4.0);
    return 1;
  }
  if (pkt->profile == OUI_CHAN_IDENTITY) {
    for (int r = 0; r < 4; r++) h[r][r][0] = 1.0;
    return 1;
  }

  /* draw the taps of an exponential profile */
  double power[MAX_TAPS], total = 0.0;
  double ts_ns = 1e9 / FS_HZ;
  if (pkt->delay_spread_ns > 0.0) {
    taps = (int)ceil(4.0 * pkt->delay_spread_ns / ts_ns) + 1;
    if (taps > MAX_TAPS) taps = MAX_TAPS;
  }
  for (int l = 0; l < taps; l++) {
    power[l] = pkt->delay_spread_ns > 0.0 ? exp(-l * ts_ns / pkt->delay_spread_ns) : 1.0;
    total += power[l];
  }
  for (int r = 0; r < 4; r++)
    for (int t = 0; t < 4; t++)
      for (int l = 0; l < taps; l++) {
        double re, im;
        oui_rng_gauss(&rng, &re, &im);
        h[r][t][l] = sqrt(power[l] / total) * (re + I * im);
      }
  if (pkt->profile == OUI_CHAN_SAME_COLS)
    for (int r = 0; r < 4; r++)
      for (int t = 1; t < 4; t++) memcpy(h[r][t], h[r][0], sizeof(h[r][0]));
  return taps;
}

/* Draw the channel of one packet, h[rx][tx][tap] */
static int draw_channel(const oui_pkt_cfg_t *pkt, double complex h[4][4][MAX_TAPS]) {
  int taps = draw_taps(pkt, h);

  /* normalize column 0, which sends the long training, to unit power per receive antenna */
  if (pkt->rx_norm) {
    double power = 0.0;
    for (int r = 0; r < 4; r++)
      for (int l = 0; l < taps; l++) power += creal(h[r][0][l] * conj(h[r][0][l])) / 4.0;
    for (int r = 0; r < 4; r++)
      for (int t = 0; t < 4; t++)
        for (int l = 0; l < taps; l++) h[r][t][l] /= sqrt(power);
  }

  /* scale the transmit columns */
  for (int t = 0; t < 4; t++) {
    if (pkt->tx_gain_db[t] == 0.0) continue;
    double gain = pow(10.0, pkt->tx_gain_db[t] / 20.0);
    for (int r = 0; r < 4; r++)
      for (int l = 0; l < taps; l++) h[r][t][l] *= gain;
  }
  return taps;
}

/* Add one packet through its channel to the analog stream */
static void add_packet(double complex *y[4], long len, const oui_tx_t *tx,
                       const oui_pkt_cfg_t *pkt, long stf, oui_rng_t *rng) {
  double complex h[4][4][MAX_TAPS];
  int taps = draw_channel(pkt, h);
  long nz = tx->n_smp + taps;
  double complex *z = malloc(sizeof(double complex) * (size_t)nz);
  double amp = pow(10.0, pkt->level_dbfs / 20.0);
  double delta = pkt->sfo_ppm * 1e-6;
  double frac = oui_rng_uniform(rng);
  double phase0 = 2.0 * M_PI * oui_rng_uniform(rng);

  for (int r = 0; r < 4; r++) {
    /* apply the multipath at the transmit rate */
    for (long n = 0; n < nz; n++) {
      double complex acc = 0;
      for (int t = 0; t < 4; t++) {
        const double complex *x = (const double complex *)tx->x[t];
        for (int l = 0; l < taps; l++) {
          long k = n - l;
          if (k >= 0 && k < tx->n_smp && h[r][t][l] != 0) acc += h[r][t][l] * x[k];
        }
      }
      z[n] = acc;
    }

    /* resample, then add the carrier offset */
    for (long m = stf; m < len; m++) {
      double t = (double)(m - stf) * (1.0 + delta) - frac;
      if (t > (double)nz + INTERP_HALF) break;
      double complex v = interp(z, nz, t);
      double ph = phase0 + 2.0 * M_PI * pkt->cfo_hz * (double)(m - stf) / FS_HZ;
      if (t >= 320.0) ph += 2.0 * M_PI * pkt->cfo_ltf_hz * (t - 320.0) / FS_HZ;
      y[r][m] += amp * v * cexp(I * ph);
    }
  }
  free(z);
}

/* Place every packet in the stream, return the stream length */
static long layout(const oui_scn_t *scn, long *stf_out, long *p0_out, long *end_out) {
  long at = 0, end = 0;
  for (int i = 0; i < scn->n_pkts; i++) {
    const oui_pkt_cfg_t *pkt = &scn->pkt[i];
    int g = pkt->gi_short ? OUI_GI_SHORT : OUI_GI_LONG;
    long n_smp = 384 + OUI_MTF_START + (long)OUI_MTF_LEN * oui_n_ltf(pkt->nss) +
                 (long)pkt->len * (g + OUI_FFT_N);
    long stf = (i > 0 && pkt->overlap > 0) ? stf_out[i - 1] + pkt->overlap : at + pkt->gap;
    double scale = 1.0 / (1.0 + pkt->sfo_ppm * 1e-6);
    stf_out[i] = stf;
    p0_out[i] = stf + lround(384.0 * scale);
    end_out[i] = stf + (long)ceil((double)n_smp * scale);
    at = end_out[i] + MAX_TAPS;
    if (at > end) end = at;
  }
  return (scn->n_pkts > 0 ? end : 0) + scn->tail;
}

long oui_scn_p0(const oui_scn_t *scn, int pkt) {
  long stf[OUI_MAX_PKTS], p0[OUI_MAX_PKTS], end[OUI_MAX_PKTS];
  if (pkt < 0 || pkt >= scn->n_pkts || scn->n_pkts > OUI_MAX_PKTS) return -1;
  layout(scn, stf, p0, end);
  return p0[pkt];
}

oui_stream_t *oui_stream_build(const oui_scn_t *scn) {
  error_text[0] = 0;
  if (scn->n_pkts < 0 || scn->n_pkts > OUI_MAX_PKTS) {
    set_error("bad packet count", scn->n_pkts);
    return NULL;
  }
  oui_stream_t *st = calloc(1, sizeof(*st));
  st->scn = *scn;

  /* build and place the packets */
  for (int i = 0; i < scn->n_pkts; i++) {
    if (oui_tx_build(&st->tx[i], &scn->pkt[i]) != 0) {
      set_error("bad packet parameters", i);
      oui_stream_free(st);
      return NULL;
    }
  }
  st->len = layout(scn, st->pkt_stf, st->pkt_p0, st->pkt_end);
  if (st->len <= 0) {
    set_error("empty stream", -1);
    oui_stream_free(st);
    return NULL;
  }

  /* add the signals */
  double complex *y[4];
  for (int r = 0; r < 4; r++) y[r] = calloc((size_t)st->len, sizeof(double complex));
  oui_rng_t rng;
  oui_rng_seed(&rng, scn->seed);
  for (int i = 0; i < scn->n_pkts; i++) add_packet(y, st->len, &st->tx[i], &scn->pkt[i],
                                                   st->pkt_stf[i], &rng);

  /* add noise, the previous packet's over each gap */
  double noise_db = scn->noise_dbfs;
  int next = 0;
  for (long m = 0; m < st->len; m++) {
    while (next < scn->n_pkts && m >= st->pkt_stf[next]) {
      noise_db = scn->pkt[next].level_dbfs - scn->pkt[next].snr_db;
      next++;
    }
    double sigma = pow(10.0, noise_db / 20.0);
    for (int r = 0; r < 4; r++) {
      double re, im;
      oui_rng_gauss(&rng, &re, &im);
      y[r][m] += sigma * (re + I * im);
    }
  }

  /* plan one register write per packet */
  st->n_cfg = 0;
  for (int i = 0; i < scn->n_pkts; i++) {
    oui_cfg_t cfg = scn->cfg;
    cfg.bw40 = scn->pkt[i].bw40;
    cfg.gi_short = scn->pkt[i].gi_short;
    long smp = (i == 0) ? 0 : (scn->pkt[i].overlap > 0 ? st->pkt_stf[i] : st->pkt_end[i - 1]);
    st->cfg_smp[st->n_cfg] = smp;
    st->cfg[st->n_cfg++] = cfg;
  }
  if (scn->n_pkts == 0) {
    st->cfg_smp[0] = 0;
    st->cfg[0] = scn->cfg;
    st->n_cfg = 1;
  }

  /* draw the strobe plan */
  st->gap = malloc(sizeof(uint16_t) * (size_t)st->len);
  for (long m = 0; m < st->len; m++) {
    int extra = 0;
    if (scn->strobe_mode == OUI_STROBE_RANDOM && scn->strobe_extra_max > 0)
      extra = (int)(oui_rng_next(&rng) % (uint64_t)(scn->strobe_extra_max + 1));
    st->gap[m] = (uint16_t)(OUI_SMP_PERIOD + extra);
  }

  /* run AGC, ADC and the generator's own receiver */
  st->word = malloc(sizeof(*st->word) * (size_t)st->len);
  oui_rx_t *rx = oui_rx_new(scn->max_streams, scn->bw40_en);
  oui_rx_auto(rx, st);
  double gain_db = 0.0;
  if (scn->agc_en) gain_db = scn->agc_target_dbfs - scn->noise_dbfs;
  if (gain_db > AGC_MAX_DB) gain_db = AGC_MAX_DB;
  if (gain_db < AGC_MIN_DB) gain_db = AGC_MIN_DB;
  double window[AGC_WINDOW] = {0};
  double window_sum = 0.0;
  int window_fill = 0, cfg_next = 0, lock_prev = 0;
  for (int i = 0; i < scn->n_pkts; i++) st->agc_db[i] = 0.0;
  for (long m = 0; m < st->len; m++) {
    while (cfg_next < st->n_cfg && st->cfg_smp[cfg_next] <= m) oui_rx_cfg(rx, &st->cfg[cfg_next++]);
    double g = pow(10.0, gain_db / 20.0);
    oui_cpx_t adc[OUI_NUM_ANT];
    double p = 0.0;
    for (int r = 0; r < 4; r++) {
      double complex v = y[r][m];
      p += creal(v) * creal(v) + cimag(v) * cimag(v);
      adc[r].re = (int32_t)oui_sat(llround(creal(v) * g * 2048.0), OUI_SMP_W);
      adc[r].im = (int32_t)oui_sat(llround(cimag(v) * g * 2048.0), OUI_SMP_W);
      st->word[m][r] = oui_pack_smp(adc, r);
    }
    oui_rx_push(rx, st->word[m]);

    /* track the power only while gain lock is low */
    if (rx->gain_lock && !lock_prev) {
      for (int i = scn->n_pkts - 1; i >= 0; i--)
        if (st->pkt_stf[i] <= m) {
          st->agc_db[i] = gain_db;
          break;
        }
    }
    lock_prev = rx->gain_lock;
    window_sum += p / 4.0 - window[m % AGC_WINDOW];
    window[m % AGC_WINDOW] = p / 4.0;
    if (window_fill < AGC_WINDOW) window_fill++;
    if (scn->agc_en && !rx->gain_lock && window_fill == AGC_WINDOW && (m % AGC_STEP) == 0) {
      double meas = 10.0 * log10(window_sum / AGC_WINDOW + 1e-30);
      double want = scn->agc_target_dbfs - meas;
      if (want > AGC_MAX_DB) want = AGC_MAX_DB;
      if (want < AGC_MIN_DB) want = AGC_MIN_DB;
      if (fabs(want - gain_db) > AGC_HYST_DB) gain_db = want;
    }
  }
  oui_rx_free(rx);
  for (int r = 0; r < 4; r++) free(y[r]);
  return st;
}

void oui_stream_free(oui_stream_t *st) {
  if (!st) return;
  for (int i = 0; i < OUI_MAX_PKTS; i++) oui_tx_free(&st->tx[i]);
  free(st->word);
  free(st->gap);
  free(st);
}

long oui_stream_len(const oui_stream_t *st) { return st->len; }

void oui_stream_set(const oui_stream_t *st, long n, uint32_t word[OUI_NUM_ANT]) {
  for (int a = 0; a < OUI_NUM_ANT; a++) word[a] = (n >= 0 && n < st->len) ? st->word[n][a] : 0;
}

int oui_stream_gap(const oui_stream_t *st, long n) {
  return (n >= 0 && n < st->len) ? st->gap[n] : OUI_SMP_PERIOD;
}

int oui_stream_truth(const oui_stream_t *st, int pkt, oui_truth_t *truth) {
  if (pkt < 0 || pkt >= st->scn.n_pkts) return -1;
  truth->stf_smp = st->pkt_stf[pkt];
  truth->p0_smp = st->pkt_p0[pkt];
  truth->end_smp = st->pkt_end[pkt];
  truth->n_bits = st->tx[pkt].n_bits;
  truth->bits = st->tx[pkt].bits;
  truth->hdr_info = st->tx[pkt].hdr_info;
  truth->agc_gain_db = st->agc_db[pkt];
  return 0;
}

int oui_stream_num_cfg(const oui_stream_t *st) { return st->n_cfg; }

int oui_stream_cfg(const oui_stream_t *st, int i, long *smp, oui_cfg_t *cfg) {
  if (i < 0 || i >= st->n_cfg) return -1;
  *smp = st->cfg_smp[i];
  *cfg = st->cfg[i];
  return 0;
}

const oui_scn_t *oui_stream_scn(const oui_stream_t *st) { return &st->scn; }

/* Scenario packet whose STF starts last at or before set n */
int oui_stream_pkt_at(const oui_stream_t *st, long n) {
  int best = -1;
  for (int i = 0; i < st->scn.n_pkts; i++)
    if (st->pkt_stf[i] <= n) best = i;
  return best;
}
