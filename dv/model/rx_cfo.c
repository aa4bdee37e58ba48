/* Derotator model */

#include <stdlib.h>

#include "oui_model.h"

struct oui_cfo_state {
  uint32_t theta;
  int32_t freq;
  int clear;
  int load;
  int32_t load_freq;
  int load_fine;
  int fine;
  int trim_pending;
  int32_t trim_freq;
  uint32_t trim_idx;
};

void oui_cfo_init(oui_rx_t *rx) { rx->cfo = calloc(1, sizeof(*rx->cfo)); }

void oui_cfo_free(oui_rx_t *rx) {
  free(rx->cfo);
  rx->cfo = NULL;
}

/* Clear and load apply to the set being processed */
void oui_cfo_clear(oui_rx_t *rx, uint32_t smp) {
  int32_t v[1] = {(int32_t)(smp & 0xffffu)};
  rx->cfo->clear = 1;
  oui_rec_add(rx, OUI_REC_NCO_CLEAR, 1, v);
}

void oui_cfo_load(oui_rx_t *rx, int32_t freq, int fine, uint32_t smp) {
  (void)smp;
  rx->cfo->load = 1;
  rx->cfo->load_fine = fine;
  rx->cfo->load_freq = freq;
}

/* A trim is pending from the next set on, and only for a packet whose fine load is in the NCO */
void oui_cfo_trim(oui_rx_t *rx, int32_t freq, uint32_t smp) {
  struct oui_cfo_state *c = rx->cfo;

  /* drop a trim that comes after a clear and before the next fine load */
  if (!c->fine) return;
  c->trim_pending = 1;
  c->trim_freq = freq;
  c->trim_idx = smp & 0xffffu;
}

static int32_t wrap24(int64_t v) {
  v &= 0xffffff;
  return (int32_t)(v >= 0x800000 ? v - 0x1000000 : v);
}

void oui_cfo_sample(oui_rx_t *rx, const oui_cpx_t raw[OUI_NUM_ANT], oui_cpx_t rot[OUI_NUM_ANT]) {
  struct oui_cfo_state *c = rx->cfo;

  /* step the NCO */
  if (c->clear) {
    c->freq = 0;
    c->theta = 0;
    c->fine = 0;
    c->trim_pending = 0;
  } else {
    if (c->load) {
      c->freq = c->load_freq;
      if (c->load_fine) c->fine = 1;
    }
    if (c->trim_pending && ((rx->n - c->trim_idx) & 0xffffu) < 0x8000u) {
      c->freq = wrap24((int64_t)c->freq + c->trim_freq);
      c->trim_pending = 0;
    }
    c->theta = (c->theta + (uint32_t)c->freq) & 0xffffffu;
  }
  c->clear = 0;
  c->load = 0;
  c->load_fine = 0;

  /* derotate every antenna */
  int32_t cs, sn, v[1 + 2 * OUI_NUM_ANT];
  oui_sincos(c->theta, OUI_NCO_W, 16, &cs, &sn);
  v[0] = (int32_t)(rx->n & 0xffffu);
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    int64_t re = (int64_t)raw[a].re * cs + (int64_t)raw[a].im * sn;
    int64_t im = (int64_t)raw[a].im * cs - (int64_t)raw[a].re * sn;
    rot[a].re = (int32_t)oui_sat(oui_round_shift(re, 15), OUI_SMP_W);
    rot[a].im = (int32_t)oui_sat(oui_round_shift(im, 15), OUI_SMP_W);
    v[1 + 2 * a] = rot[a].re;
    v[2 + 2 * a] = rot[a].im;
  }
  oui_rec_add(rx, OUI_REC_ROT, 1 + 2 * OUI_NUM_ANT, v);
}
