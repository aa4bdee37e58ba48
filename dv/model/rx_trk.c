/* Ouidah-RX tracking model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

#define TRK_CORR_W 40
#define TRK_CORDIC_IN_W 24
#define TRK_CORDIC_ITER 14

#define TRK_PHASE_MOD (1u << 24)
#define TRK_SLIP_STEP (1 << 17)
#define TRK_HALF_SAMPLE (1 << 16)
#define TRK_TRIM_OFFSET 140

struct oui_trk_state {
  oui_cpx_t hl[OUI_MAX_PILOTS][OUI_NUM_ANT];
  oui_cpx_t hm[OUI_MAX_PILOTS][OUI_MAX_STREAMS][OUI_NUM_ANT];
  int hl_tag[OUI_MAX_PILOTS];
  int hm_tag[OUI_MAX_PILOTS];
  rx_corr_t last;

  /* previous symbol on the tone stream */
  int prev_valid;
  int prev_tag;
  int prev_kind;
  int prev_idx;

  /* loop state in 2^-24 turn units */
  int in_loop;
  int kp, ki, kt, kd;
  uint32_t ph;
  int32_t sl;
  int32_t dr;
  int32_t tp;
  int q;

  /* results of the update at the last fit */
  uint32_t ph_fit;
  int32_t sl_fit;
  int32_t dr_fit;
  int32_t t_fit;
  int c_fit;
};

void oui_trk_init(oui_rx_t *rx) { rx->trk = calloc(1, sizeof(*rx->trk)); }

void oui_trk_free(oui_rx_t *rx) {
  free(rx->trk);
  rx->trk = NULL;
}

/* Pilot channel from oui_chest, one pilot at a time */
void rx_trk_pilot(oui_rx_t *rx, int mtf, int tag, int pilot, const oui_cpx_t h[][OUI_NUM_ANT]) {
  struct oui_trk_state *s = rx->trk;

  if (!mtf) {
    memcpy(s->hl[pilot], h[0], sizeof(s->hl[pilot]));
    s->hl_tag[pilot] = tag;
  } else {
    memcpy(s->hm[pilot], h, sizeof(s->hm[pilot]));
    s->hm_tag[pilot] = tag;
  }
}

/* Count the bits below bit 39 that repeat the sign bit */
static int redundant_signs(int64_t v) {
  int sign = (int)((v >> (TRK_CORR_W - 1)) & 1);
  int n = 0;

  for (int b = TRK_CORR_W - 2; b >= 0 && (int)((v >> b) & 1) == sign; b--) n++;
  return n;
}

/* Wrap to a 40-bit two's complement value */
static int64_t wrap40(int64_t v) {
  uint64_t u = (uint64_t)v & ((1ull << TRK_CORR_W) - 1);

  return (u >> (TRK_CORR_W - 1)) ? (int64_t)(u | ~((1ull << TRK_CORR_W) - 1)) : (int64_t)u;
}

/* Vectoring CORDIC, angle in 2^-angle_w turn */
int32_t rx_cordic_vec(int64_t re, int64_t im, int in_w, int angle_w, int iter) {
  int zw = angle_w + 2;
  int64_t half = (int64_t)1 << (zw - 1);
  int64_t x, y, z;

  (void)in_w;
  if (re < 0) {
    x = -re * 4;
    y = -im * 4;
    z = -half;
  } else {
    x = re * 4;
    y = im * 4;
    z = 0;
  }

  for (int i = 0; i < iter; i++) {
    int64_t step = (int64_t)floor(atan(ldexp(1.0, -i)) / (2.0 * M_PI) * ldexp(1.0, zw) + 0.5);
    int64_t xs = x >> i, ys = y >> i;

    if (y >= 0) {
      x += ys;
      y -= xs;
      z += step;
    } else {
      x -= ys;
      y += xs;
      z -= step;
    }
    z = ((z + half) & ((half << 1) - 1)) - half;
  }

  z = (z + 2) >> 2;
  z &= ((int64_t)1 << angle_w) - 1;
  return (int32_t)(z >= ((int64_t)1 << (angle_w - 1)) ? z - ((int64_t)1 << angle_w) : z);
}

static int32_t sat_bits(int64_t v, int w) { return (int32_t)oui_sat(v, w); }

static int32_t wrap16(int64_t v) {
  int64_t u = v & 0xffff;

  return (int32_t)(u >= 0x8000 ? u - 0x10000 : u);
}

/* Angle of one pilot's correlation, normalized to the CORDIC input */
static int32_t pilot_angle(int64_t c_re, int64_t c_im) {
  int sh;
  int64_t x_re, x_im;

  c_re = wrap40(c_re);
  c_im = wrap40(c_im);
  sh = redundant_signs(c_re);
  if (redundant_signs(c_im) < sh) sh = redundant_signs(c_im);
  x_re = wrap40((int64_t)((uint64_t)c_re << sh)) >> 16;
  x_im = wrap40((int64_t)((uint64_t)c_im << sh)) >> 16;
  return rx_cordic_vec(x_re, x_im, TRK_CORDIC_IN_W, OUI_ANGLE_W, TRK_CORDIC_ITER);
}

/* Start the loops at data symbol 0 with the live gains */
static void loop_start(oui_rx_t *rx) {
  struct oui_trk_state *s = rx->trk;
  int gain = rx->cfg.loop_gain;

  s->kp = gain & 3;
  s->ki = (gain >> 2) & 3;
  s->kt = (gain >> 4) & 3;
  s->kd = (gain >> 6) & 3;
  s->ph = 0;
  s->sl = s->dr = s->tp = 0;
  s->q = 0;
  s->in_loop = 1;
}

/* Carry the loops to the next data symbol: slip check, trim, slip request, prediction */
static void loop_next(oui_rx_t *rx, const oui_desc_t *desc) {
  struct oui_trk_state *s = rx->trk;
  int slip = desc->slip;
  int n_len = (desc->ctx.gi_short ? 16 : 32) + OUI_FFT_N;
  int32_t sent = 0;
  int64_t turn;

  if (slip != s->q) rx_model_warn(rx, "data symbol carries a slip other than the outstanding one");
  s->q = 0;

  if (!desc->last) {
    int c = s->c_fit;
    uint32_t idx = (desc->win + TRK_TRIM_OFFSET + (uint32_t)c) & 0xffffu;
    int32_t v[2] = {s->t_fit, (int32_t)idx};

    sent = s->t_fit;
    oui_cfo_trim(rx, sent, idx);
    oui_rec_add(rx, OUI_REC_TRIM, 2, v);
    if (c != 0) {
      int32_t w[1] = {c};

      oui_ctl_slip(rx, c);
      oui_rec_add(rx, OUI_REC_SLIP, 1, w);
      s->q = c;
    }
  }

  turn = (2 * (int64_t)(n_len + slip) * sent + (151 + 2 * (int64_t)slip) * s->tp + 1) >> 1;
  s->ph = (uint32_t)(((int64_t)s->ph_fit + turn) & (TRK_PHASE_MOD - 1));
  s->sl = sat_bits((int64_t)s->sl_fit + (int64_t)TRK_SLIP_STEP * slip, 24);
  s->dr = s->dr_fit;
  s->tp = sent;
}

/* Update at the fit of a data symbol in the loops */
static void loop_fit(struct oui_trk_state *s, int gi_short, int32_t a, int32_t b) {
  int64_t rn = gi_short ? 455 : 410;
  int64_t se;

  s->ph_fit = (uint32_t)(((int64_t)s->ph + a * ((int64_t)1 << (7 - s->kp))) & (TRK_PHASE_MOD - 1));
  s->t_fit = (int32_t)((a * rn + ((int64_t)1 << (10 + s->ki))) >> (11 + s->ki));
  s->dr_fit = sat_bits((int64_t)s->dr + b * ((int64_t)1 << (5 - s->kd)), 24);
  s->sl_fit = sat_bits((int64_t)s->sl + b * ((int64_t)1 << (7 - s->kt)) + s->dr_fit, 24);
  se = (int64_t)s->sl_fit + (int64_t)TRK_SLIP_STEP * s->q;
  s->c_fit = se > TRK_HALF_SAMPLE ? -1 : se < -TRK_HALF_SAMPLE ? 1 : 0;
}

/* Phase and slope of a header or data symbol, and the loops over the data symbols */
void oui_trk_symbol(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_trk_state *s = rx->trk;
  const oui_desc_t *desc = &sym->desc;
  const rx_plan_t *plan = rx_plan(desc->ctx.bw40);
  int hdr = desc->kind == OUI_SYM_HDR;
  int data = desc->kind == OUI_SYM_DATA;
  int n = hdr ? desc->idx : desc->idx + 2;
  int nss = hdr ? 1 : desc->nss_m1 + 1;
  int32_t pp = 0, sp = 0;
  int64_t sr = 0, sk = 0, wa, wb;
  int64_t ch_re = 0, ch_im = 0;
  int32_t a_fit, b_fit;
  int32_t v[5];

  /* a training symbol between two data symbols breaks the loops too */
  if (!hdr && !data) {
    s->in_loop = 0;
    s->prev_valid = 1;
    s->prev_tag = desc->ctx.tag;
    s->prev_kind = desc->kind;
    s->prev_idx = desc->idx;
    return;
  }

  /* decide whether this symbol is in the loops */
  if (data && desc->idx == 0) {
    loop_start(rx);
  } else if (data && s->in_loop && s->prev_valid && s->prev_kind == OUI_SYM_DATA &&
             s->prev_tag == desc->ctx.tag && s->prev_idx + 1 == desc->idx) {
    loop_next(rx, desc);
    pp = wrap16(((int64_t)s->ph + 128) >> 8);
    sp = sat_bits(((int64_t)s->sl + 128) >> 8, 16);
  } else {
    s->in_loop = 0;
  }

  /* correlate every pilot and take the residual angle of a data pilot */
  for (int m = 0; m < plan->n_pilots; m++) {
    int bin = plan->bin[plan->pilot_u[m]];
    int k = plan->tone[plan->pilot_u[m]];
    int64_t c_re = 0, c_im = 0;
    int32_t r;

    for (int a = 0; a < OUI_NUM_ANT; a++) {
      int64_t x_r = 0, x_i = 0;
      const oui_cpx_t *y = &sym->tone[bin][a];

      for (int st = 0; st < nss; st++) {
        const oui_cpx_t *h = hdr ? &s->hl[m][a] : &s->hm[m][st][a];
        int sg = oui_pilot(st, m, n);

        x_r += sg * (int64_t)h->re;
        x_i += sg * (int64_t)h->im;
      }
      c_re += (int64_t)y->re * x_r + (int64_t)y->im * x_i;
      c_im += (int64_t)y->im * x_r - (int64_t)y->re * x_i;
    }

    /* sum the correlations of a header instead */
    if (hdr) {
      ch_re += c_re;
      ch_im += c_im;
      continue;
    }

    r = wrap16((int64_t)pilot_angle(c_re, c_im) - wrap16(pp + (int64_t)sp * k));
    sr += r;
    sk += (int64_t)k * r;
  }

  /* least-squares line through the residuals */
  wa = desc->ctx.bw40 ? 10923 : 16384;
  wb = desc->ctx.bw40 ? 2360 : 17120;
  a_fit = sat_bits((sr * wa + (1 << 15)) >> 16, 16);
  b_fit = sat_bits((sk * wb + (1 << 23)) >> 24, 16);
  if (s->in_loop) loop_fit(s, desc->ctx.gi_short, a_fit, b_fit);

  s->last.tag = desc->ctx.tag;
  s->last.kind = desc->kind;
  s->last.idx = desc->idx;
  s->last.phase = hdr ? pilot_angle(ch_re, ch_im) : wrap16((int64_t)pp + a_fit);
  s->last.slope = hdr ? 0 : sat_bits((int64_t)sp + b_fit, 16);
  s->last.valid = 1;
  s->prev_valid = 1;
  s->prev_tag = desc->ctx.tag;
  s->prev_kind = desc->kind;
  s->prev_idx = desc->idx;

  v[0] = s->last.tag;
  v[1] = s->last.kind;
  v[2] = s->last.idx;
  v[3] = s->last.phase;
  v[4] = s->last.slope;
  oui_rec_add(rx, OUI_REC_CORR, 5, v);
}

/* Correction of the symbol oui_det is about to start */
int rx_trk_corr(oui_rx_t *rx, const oui_desc_t *desc, rx_corr_t *corr) {
  struct oui_trk_state *s = rx->trk;

  if (!s->last.valid || s->last.tag != desc->ctx.tag || s->last.kind != desc->kind ||
      s->last.idx != desc->idx)
    return 0;
  *corr = s->last;
  return 1;
}
