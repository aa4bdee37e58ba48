/* Synchronizer model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "oui_model.h"

enum { ST_SEARCH, ST_ACQ, ST_PACKET, ST_REARM, ST_SETTLE };

struct oui_sync_state {
  /* auto-correlation */
  oui_cpx_t hist32[32][OUI_NUM_ANT];
  int32_t c_re[64], c_im[64], p[64];
  int64_t corr_re, corr_im, power;
  int64_t p_hist[32];
  int count;
  int ok;

  /* acquisition */
  int state;
  uint32_t n_d, n_f, n_x, n_1, p0;
  int det_bw40;
  int window_open, have_x, tim_done, fine_done;
  int coarse_cancel;

  /* restart on a stronger packet */
  int strong_count, dominant_run, restart;
  int span, train;
  uint32_t n_r, n_e, settle_end;
  int64_t best_m;
  int32_t coarse, fine, fine_angle;
  int64_t f_re, f_im;

  /* fine timing and lag-128 histories of the derotated stream */
  int8_t r_re[64][OUI_NUM_ANT], r_im[64][OUI_NUM_ANT];
  oui_cpx_t y128[128][OUI_NUM_ANT];

  /* o_info */
  uint32_t info_p0, info_power;
  int32_t info_coarse, info_fine;
};

static int8_t ltf_sign_re[2][64], ltf_sign_im[2][64];

/* Signs of the last 64 samples of the long symbol, exact zero counted positive */
static void ltf_signs_init(void) {
  static int ready;
  if (ready) return;
  for (int bw40 = 0; bw40 < 2; bw40++) {
    int used = oui_used_tones(bw40);
    for (int t = 0; t < 64; t++) {
      double re = 0.0, im = 0.0;
      for (int u = 0; u < used; u++) {
        int k = oui_used_to_tone(bw40, u);
        double ph = 2.0 * M_PI * (double)k * (64 + t) / OUI_FFT_N;
        re += oui_ltf(u) * cos(ph);
        im += oui_ltf(u) * sin(ph);
      }
      ltf_sign_re[bw40][t] = (re < -1e-6) ? -1 : 1;
      ltf_sign_im[bw40][t] = (im < -1e-6) ? -1 : 1;
    }
  }
  ready = 1;
}

/* Vectoring CORDIC with two guard bits and a two-bit wider angle */
int32_t oui_cordic(int64_t re, int64_t im, int in_w, int angle_w, int iter, int64_t *mag) {
  int z_w = angle_w + 2;
  int64_t x, y, z;
  (void)in_w;
  if (re < 0) {
    x = -re * 4;
    y = -im * 4;
    z = -((int64_t)1 << (z_w - 1));
  } else {
    x = re * 4;
    y = im * 4;
    z = 0;
  }
  for (int i = 0; i < iter; i++) {
    int64_t a = (int64_t)floor(atan(ldexp(1.0, -i)) / (2.0 * M_PI) * ldexp(1.0, z_w) + 0.5);
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z = z + a;
    } else {
      x = x - ys;
      y = y + xs;
      z = z - a;
    }
    z &= ((int64_t)1 << z_w) - 1;
    if (z >= ((int64_t)1 << (z_w - 1))) z -= (int64_t)1 << z_w;
  }
  if (mag) *mag = x >> 2;
  int64_t angle = oui_round_shift(z, 2) & (((int64_t)1 << angle_w) - 1);
  if (angle >= ((int64_t)1 << (angle_w - 1))) angle -= (int64_t)1 << angle_w;
  return (int32_t)angle;
}

int32_t oui_cordic_vec(int64_t re, int64_t im, int in_w, int angle_w, int iter) {
  return oui_cordic(re, im, in_w, angle_w, iter, NULL);
}

/* Quarter-wave table lookup */
void oui_sincos(uint32_t phase, int phase_w, int out_w, int32_t *cs, int32_t *sn) {
  static int32_t table[1025];
  static int table_w;
  int t = phase_w < 12 ? phase_w : 12;
  int d = phase_w - t;
  int n = 1 << (t - 2);
  if (table_w != out_w * 100 + t) {
    for (int j = 0; j <= n; j++)
      table[j] = (int32_t)floor((ldexp(1.0, out_w - 1) - 1.0) * sin(M_PI * j / (2.0 * n)) + 0.5);
    table_w = out_w * 100 + t;
  }
  uint32_t u = d > 0 ? ((phase + (1u << (d - 1))) >> d) & ((1u << t) - 1) : phase;
  int q = (int)(u >> (t - 2)), k = (int)(u & (uint32_t)(n - 1));
  switch (q) {
    case 0:
      *cs = table[n - k];
      *sn = table[k];
      break;
    case 1:
      *cs = -table[k];
      *sn = table[n - k];
      break;
    case 2:
      *cs = -table[n - k];
      *sn = -table[k];
      break;
    default:
      *cs = table[k];
      *sn = -table[n - k];
      break;
  }
}

void oui_sync_init(oui_rx_t *rx) {
  ltf_signs_init();
  rx->sync = calloc(1, sizeof(*rx->sync));
  rx->sync->state = ST_SEARCH;
}

void oui_sync_free(oui_rx_t *rx) {
  free(rx->sync);
  rx->sync = NULL;
}

/* A restart decided earlier takes effect on the set being pushed */
int oui_sync_restart_due(const oui_rx_t *rx) {
  const struct oui_sync_state *s = rx->sync;

  return (s->state == ST_ACQ || s->state == ST_PACKET) && s->restart && rx->n == s->n_e;
}

int oui_sync_restart_set(const oui_rx_t *rx, uint32_t *n_e) {
  const struct oui_sync_state *s = rx->sync;

  *n_e = s->n_e;
  return (s->state == ST_ACQ || s->state == ST_PACKET) && s->restart;
}

static int32_t wrap24(int64_t v) {
  v &= 0xffffff;
  return (int32_t)(v >= 0x800000 ? v - 0x1000000 : v);
}

static uint32_t idx16(uint32_t n) { return n & 0xffffu; }

/* End of the MTF span for packet sample p, from the header state this set sees */
static int train_over(const oui_rx_t *rx, uint32_t p) {
  int streams;

  if (!oui_ctl_hdr_accepted(rx, &streams)) return 0;
  if (streams == 0) return 1;
  return (p & 0xffffu) >= OUI_MTF_START + OUI_MTF_LEN * (uint32_t)oui_n_ltf(streams + 1);
}

/* Record one sync event with the o_info it leaves */
static void sync_rec(oui_rx_t *rx, int kind, int32_t extra) {
  struct oui_sync_state *s = rx->sync;
  int32_t v[6] = {(int32_t)s->info_p0, (int32_t)s->info_power, s->info_coarse, s->info_fine,
                  s->fine_angle, extra};
  oui_rec_add(rx, kind, 6, v);
}

static void set_gain_lock(oui_rx_t *rx, int level) {
  if (rx->gain_lock == level) return;
  rx->gain_lock = level;
  int32_t v[1] = {level};
  oui_rec_add(rx, OUI_REC_GAIN, 1, v);
}

/* o_info with p0 as a full index, which the model keeps to avoid 16-bit wrap */
static oui_sync_info_t info_of(const struct oui_sync_state *s) {
  oui_sync_info_t info = {s->p0, s->info_power, s->info_coarse, s->info_fine};
  return info;
}

/* End the packet as a false alarm */
static void false_alarm(oui_rx_t *rx, int cause) {
  struct oui_sync_state *s = rx->sync;
  s->state = ST_REARM;
  s->n_f = rx->n;
  set_gain_lock(rx, 0);
  sync_rec(rx, OUI_REC_FAIL, cause);
  oui_ctl_fail(rx, cause);
}

/* i_arm drops the gain lock of a packet in the next cycle, ahead of the set it reaches */
void oui_sync_arm(oui_rx_t *rx) {
  const struct oui_sync_state *s = rx->sync;

  if (s->state == ST_ACQ || s->state == ST_PACKET) set_gain_lock(rx, 0);
}

static void start_search(oui_rx_t *rx) {
  struct oui_sync_state *s = rx->sync;
  s->state = ST_SEARCH;
  s->count = 0;
  s->window_open = s->have_x = s->tim_done = s->fine_done = 0;
  oui_cfo_clear(rx, rx->n);
}

void oui_sync_sample(oui_rx_t *rx, const oui_cpx_t raw[OUI_NUM_ANT]) {
  struct oui_sync_state *s = rx->sync;
  uint32_t n = rx->n;

  /* correlate at lag 32 and sum over 64 sets */
  int64_t cr = 0, ci = 0, pw = 0;
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    const oui_cpx_t *x = &raw[a], *xd = &s->hist32[n % 32][a];
    cr += (int64_t)x->re * xd->re + (int64_t)x->im * xd->im;
    ci += (int64_t)x->im * xd->re - (int64_t)x->re * xd->im;
    pw += (int64_t)x->re * x->re + (int64_t)x->im * x->im;
  }
  memcpy(s->hist32[n % 32], raw, sizeof(s->hist32[0]));
  int32_t c_re = (int32_t)oui_sat(oui_round_shift(cr, 10), 16);
  int32_t c_im = (int32_t)oui_sat(oui_round_shift(ci, 10), 16);
  int32_t p = (int32_t)oui_round_shift(pw, 10);
  s->corr_re += c_re - s->c_re[n % 64];
  s->corr_im += c_im - s->c_im[n % 64];
  s->power += p - s->p[n % 64];
  s->c_re[n % 64] = c_re;
  s->c_im[n % 64] = c_im;
  s->p[n % 64] = p;

  /* compare against both window powers, top bit of the larger at bit 14 */
  int64_t power_d = s->p_hist[n % 32];
  int64_t larger = s->power > power_d ? s->power : power_d;
  int len = 0;
  for (int64_t v = larger; v > 0; v >>= 1) len++;
  int sh = len - 15;
  int64_t pn = sh >= 0 ? s->power >> sh : s->power << -sh;
  int64_t pdn = sh >= 0 ? power_d >> sh : power_d << -sh;
  int64_t cr_n = oui_sat(sh >= 0 ? s->corr_re >> sh : s->corr_re * ((int64_t)1 << -sh), 16);
  int64_t ci_n = oui_sat(sh >= 0 ? s->corr_im >> sh : s->corr_im * ((int64_t)1 << -sh), 16);
  uint64_t lhs = (uint64_t)(cr_n * cr_n + ci_n * ci_n);
  uint64_t rhs = (uint64_t)(rx->cfg.det_thr & 0xffff) * (uint64_t)((pn * pdn) >> 16);
  int ok = lhs > rhs && s->power >= 64 && power_d >= 64;
  uint64_t norm = (uint64_t)((pn * pdn) >> 16);
  int periodic = lhs > norm * 0x6000;
  int dominant = lhs > (norm << 15);
  s->p_hist[n % 32] = s->power;
  s->ok = ok;

  /* re-arm from oui_ctl, after a false alarm or after the settle */
  if (rx->arm_now) {
    if (s->state == ST_SEARCH || s->state == ST_SETTLE) {
      oui_cfo_clear(rx, n);
    } else {
      set_gain_lock(rx, 0);
      start_search(rx);
    }
  } else if (s->state == ST_REARM && n == s->n_f + 4) {
    start_search(rx);
  } else if (s->state == ST_SETTLE && n == s->settle_end) {
    start_search(rx);
  }

  /* drop the packet four sets after a restart and hold the search for the settle time */
  if ((s->state == ST_ACQ || s->state == ST_PACKET) && s->restart && n == s->n_e) {
    int settle = rx->cfg.agc_settle > 0 ? rx->cfg.agc_settle : 1;
    s->state = ST_SETTLE;
    s->settle_end = n + (uint32_t)settle;
    set_gain_lock(rx, 0);
    oui_cfo_clear(rx, n);
    sync_rec(rx, OUI_REC_RESTART, (int32_t)idx16(n));
    oui_ctl_restart(rx);
  }

  /* count the plateau and detect */
  int searching = s->state == ST_SEARCH && rx->cfg.enable && (rx->bw40_en || !rx->cfg.bw40);
  s->count = (searching && ok) ? (s->count < 255 ? s->count + 1 : 255) : 0;
  int plateau = rx->cfg.plateau_len > 0 ? rx->cfg.plateau_len : 1;
  if (searching && s->count >= plateau) {
    s->state = ST_ACQ;
    s->n_d = n;
    s->det_bw40 = rx->cfg.bw40 ? 1 : 0;
    s->window_open = s->have_x = s->tim_done = s->fine_done = 0;
    s->coarse_cancel = 0;
    s->strong_count = s->dominant_run = s->restart = 0;
    s->span = s->train = 0;
    s->info_power = (uint32_t)s->power;
    if (rx->auto_stream) rx->pkt = oui_stream_pkt_at(rx->auto_stream, (long)n);
    set_gain_lock(rx, 1);
    sync_rec(rx, OUI_REC_DET, (int32_t)idx16(n));
    oui_sync_info_t info = info_of(s);
    oui_ctl_detect(rx, &info);
  }

  /* load the coarse CFO, then the fine one */
  if (s->state == ST_ACQ || s->state == ST_PACKET) {
    if (n == s->n_d + 64) {
      int32_t angle = oui_cordic(s->corr_re, s->corr_im, 24, OUI_ANGLE_W, 14, NULL);
      s->coarse = wrap24((int64_t)angle * 8);
    }
    /* A doomed late detection keeps its coarse load only with a restart decided by n_d + 65 */
    int restored = s->restart && s->n_r <= s->n_d + 65;
    if (n == s->n_d + 68 && (!s->coarse_cancel || restored)) {
      s->info_coarse = s->coarse;
      oui_cfo_load(rx, s->coarse, 0, n);
      sync_rec(rx, OUI_REC_COARSE, (int32_t)idx16(n));
    }
    if (s->fine_done && n == s->p0 + OUI_FINE_CFO_LAND)
      oui_cfo_load(rx, wrap24((int64_t)s->coarse + s->fine), 1, n);
  }

  /* look for a stronger packet on every set after detection */
  if ((s->state == ST_ACQ || s->state == ST_PACKET) && !s->restart && n != s->n_d) {
    if (s->state == ST_PACKET && n - s->p0 == OUI_TRAIN_START) s->span = s->train = 1;
    if (s->train && train_over(rx, n - s->p0)) s->train = 0;

    /* count the restart and the dominance run */
    int ratio = rx->cfg.restart_ratio & 0xf;
    int strong = ok && ((s->power >> ratio) > (int64_t)s->info_power);
    s->strong_count = strong ? (s->strong_count < 255 ? s->strong_count + 1 : 255) : 0;
    int run = s->dominant_run < OUI_DOMINANT_RUN ? s->dominant_run + 1 : OUI_DOMINANT_RUN;
    s->dominant_run = strong && dominant ? run : 0;

    /* The packet's own MTF correlates at lag 32 under the P-matrix cover, so its span needs a
       dominance run that the guard intervals cannot reach. */
    int part_ok = s->train ? s->dominant_run >= OUI_DOMINANT_RUN : periodic;
    if (s->strong_count >= plateau && part_ok) {
      s->restart = 1;
      s->n_r = n;
      s->n_e = n + 4;
    }
  }
}

void oui_sync_rot(oui_rx_t *rx, const oui_cpx_t rot[OUI_NUM_ANT]) {
  struct oui_sync_state *s = rx->sync;
  uint32_t n = rx->n;

  /* correlate the reduced copy with the long-symbol signs */
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    s->r_re[n % 64][a] = (int8_t)oui_sat(oui_round_shift(rot[a].re, 5), 7);
    s->r_im[n % 64][a] = (int8_t)oui_sat(oui_round_shift(rot[a].im, 5), 7);
  }
  const int8_t *g_re = ltf_sign_re[s->det_bw40], *g_im = ltf_sign_im[s->det_bw40];
  int64_t metric = 0, energy = 0;
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    int64_t xr = 0, xi = 0;
    for (int t = 0; t < 64; t++) {
      int slot = (int)((n + 1 + (uint32_t)t) % 64);
      int64_t rr = s->r_re[slot][a], ri = s->r_im[slot][a];
      xr += rr * g_re[t] + ri * g_im[t];
      xi += ri * g_re[t] - rr * g_im[t];
      energy += rr * rr + ri * ri;
    }
    metric += xr * xr + xi * xi;
  }
  int hit = metric > 12 * energy;

  /* correlate at lag 128 */
  int64_t fr = 0, fi = 0;
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    const oui_cpx_t *y = &rot[a], *yd = &s->y128[n % 128][a];
    fr += (int64_t)y->re * yd->re + (int64_t)y->im * yd->im;
    fi += (int64_t)y->im * yd->re - (int64_t)y->re * yd->im;
  }
  memcpy(s->y128[n % 128], rot, sizeof(s->y128[0]));

  if ((s->state != ST_ACQ && s->state != ST_PACKET) || s->restart) return;

  /* find the first hit after the plateau, then the peak of eight */
  if (s->state == ST_ACQ) {
    if (!s->window_open && n > s->n_d && n <= s->n_d + 384 && !s->ok) s->window_open = 1;
    if (!s->have_x) {
      if (s->window_open && n <= s->n_d + 384 && hit) {
        s->have_x = 1;
        s->n_x = n;
        s->coarse_cancel = n <= s->n_d + 60;
        s->n_1 = n;
        s->best_m = metric;
      } else if (n >= s->n_d + 384) {
        false_alarm(rx, 0);
        return;
      }
    } else if (metric > s->best_m) {
      s->best_m = metric;
      s->n_1 = n;
    }
    if (s->have_x && n == s->n_x + 7) {
      uint32_t p0 = s->n_1 + 1;
      if (((p0 - s->n_d) & 0xffffu) < 132) {
        false_alarm(rx, 1);
        return;
      }
      s->state = ST_PACKET;
      s->p0 = p0;
      s->tim_done = 1;
      s->f_re = s->f_im = 0;
      s->info_p0 = idx16(p0);
      sync_rec(rx, OUI_REC_TIM, (int32_t)idx16(s->n_x));
      oui_rx_timing(rx, p0);
      oui_sync_info_t info = info_of(s);
      oui_ctl_timing(rx, &info);
    }
    return;
  }

  /* sum the fine CFO over the second long symbol */
  if (!s->fine_done && n >= s->p0 + 128 && n <= s->p0 + 255) {
    s->f_re += oui_sat(oui_round_shift(fr, 9), 17);
    s->f_im += oui_sat(oui_round_shift(fi, 9), 17);
    if (n == s->p0 + 255) {
      s->fine_angle = oui_cordic(s->f_re, s->f_im, 24, OUI_ANGLE_W, 14, NULL);
      s->fine = wrap24((int64_t)s->fine_angle * 2);
      s->info_fine = s->fine;
      s->fine_done = 1;
      sync_rec(rx, OUI_REC_FINE, (int32_t)idx16(s->p0 + OUI_FINE_CFO_LAND));
      oui_sync_info_t info = info_of(s);
      oui_ctl_fine(rx, &info, s->fine_angle);
    }
  }
}
