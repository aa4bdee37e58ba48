/* Ouidah-RX tracking model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

#define TRK_CORR_W 40
#define TRK_CORDIC_IN_W 24
#define TRK_CORDIC_ITER 14

struct oui_trk_state {
  oui_cpx_t hl[OUI_MAX_PILOTS][OUI_NUM_ANT];
  oui_cpx_t hm[OUI_MAX_PILOTS][OUI_MAX_STREAMS][OUI_NUM_ANT];
  int hl_tag[OUI_MAX_PILOTS];
  int hm_tag[OUI_MAX_PILOTS];
  rx_corr_t last;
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

/* Common phase error of a header or data symbol */
void oui_trk_symbol(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_trk_state *s = rx->trk;
  const oui_desc_t *desc = &sym->desc;
  const rx_plan_t *plan = rx_plan(desc->ctx.bw40);
  int hdr = desc->kind == OUI_SYM_HDR;
  int n = hdr ? desc->idx : desc->idx + 2;
  int nss = hdr ? 1 : desc->nss_m1 + 1;
  int64_t c_re = 0, c_im = 0;
  int sh;
  int64_t x_re, x_im;
  int32_t v[5];

  if (desc->kind != OUI_SYM_HDR && desc->kind != OUI_SYM_DATA) return;

  /* correlate received against expected pilots */
  for (int m = 0; m < plan->n_pilots; m++) {
    int bin = plan->bin[plan->pilot_u[m]];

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
  }
  c_re = wrap40(c_re);
  c_im = wrap40(c_im);

  /* normalize to the CORDIC input */
  sh = redundant_signs(c_re);
  if (redundant_signs(c_im) < sh) sh = redundant_signs(c_im);
  x_re = wrap40((int64_t)((uint64_t)c_re << sh)) >> 16;
  x_im = wrap40((int64_t)((uint64_t)c_im << sh)) >> 16;

  s->last.tag = desc->ctx.tag;
  s->last.kind = desc->kind;
  s->last.idx = desc->idx;
  s->last.phase = rx_cordic_vec(x_re, x_im, TRK_CORDIC_IN_W, OUI_ANGLE_W, TRK_CORDIC_ITER);
  s->last.slope = 0;
  s->last.valid = 1;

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
