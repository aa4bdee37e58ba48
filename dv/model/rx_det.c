/* Ouidah-RX detector model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

#define SINCOS_T 12
#define SINCOS_N (1 << (SINCOS_T - 2))
#define LLR_SAT_W 18
#define ERR_MAX 0xffffffffull

static const int64_t level_scale[4] = {32768, 23170, 10362, 5056};

struct oui_det_state {
  long symbols;
};

void oui_det_init(oui_rx_t *rx) { rx->det = calloc(1, sizeof(*rx->det)); }

void oui_det_free(oui_rx_t *rx) {
  free(rx->det);
  rx->det = NULL;
}

static int32_t sine_table(int j) {
  static int32_t table[SINCOS_N + 1];
  static int ready;

  if (!ready) {
    for (int i = 0; i <= SINCOS_N; i++)
      table[i] = (int32_t)floor(32767.0 * sin(M_PI * i / (2.0 * SINCOS_N)) + 0.5);
    ready = 1;
  }
  return table[j];
}

/* Quarter-wave sine and cosine of a 16-bit phase */
void rx_sincos(uint32_t phase, int32_t *cs, int32_t *sn) {
  int d = 16 - SINCOS_T;
  uint32_t u = ((phase & 0xffff) + (1u << (d - 1))) >> d & ((1u << SINCOS_T) - 1);
  int q = (int)(u >> (SINCOS_T - 2));
  int k = (int)(u & (SINCOS_N - 1));

  switch (q) {
    case 0:
      *cs = sine_table(SINCOS_N - k);
      *sn = sine_table(k);
      break;
    case 1:
      *cs = -sine_table(k);
      *sn = sine_table(SINCOS_N - k);
      break;
    case 2:
      *cs = -sine_table(SINCOS_N - k);
      *sn = -sine_table(k);
      break;
    default:
      *cs = sine_table(k);
      *sn = -sine_table(SINCOS_N - k);
      break;
  }
}

/* Axis functions g of every bit on one axis, sign bit first */
static int axis_g(int mod, int64_t a, int64_t d, int64_t g[3]) {
  switch (mod) {
    case OUI_BPSK:
    case OUI_QPSK:
      g[0] = a;
      return 1;
    case OUI_QAM16:
      g[0] = a <= 2 * d ? a : 2 * a - 2 * d;
      g[1] = 2 * d - a;
      return 2;
    default:
      g[0] = a <= 2 * d   ? a
             : a <= 4 * d ? 2 * a - 2 * d
             : a <= 6 * d ? 3 * a - 6 * d
                          : 4 * a - 12 * d;
      g[1] = a <= 2 * d ? 6 * d - 2 * a : a <= 6 * d ? 4 * d - a : 10 * d - 2 * a;
      g[2] = a <= 4 * d ? a - 2 * d : 6 * d - a;
      return 3;
  }
}

/* Nearest level of one axis for the error energy */
static int64_t axis_level(int mod, int64_t a, int64_t d) {
  switch (mod) {
    case OUI_BPSK:
    case OUI_QPSK:
      return 1;
    case OUI_QAM16:
      return a <= 2 * d ? 1 : 3;
    default:
      return a <= 2 * d ? 1 : a <= 4 * d ? 3 : a <= 6 * d ? 5 : 7;
  }
}

/* Weighted, scaled and saturated LLR of one axis function */
static int llr_of(int64_t g, int64_t c, int snr_shift, int llr_scale) {
  int64_t p = g * c;
  int j = 8 - snr_shift;
  int64_t l, m;

  /* a left shift past 18 saturates every nonzero p alike, so cap it to stay in 64 bits */
  if (j > 20) j = 20;

  if (j >= 0)
    l = oui_sat(p * ((int64_t)1 << j), LLR_SAT_W);
  else
    l = oui_sat((p + ((int64_t)1 << (-j - 1))) >> -j, LLR_SAT_W);

  m = (l * llr_scale + (1 << 10)) >> 11;
  return (int)(m > RX_LLR_MAX ? RX_LLR_MAX : m < -RX_LLR_MAX ? -RX_LLR_MAX : m);
}

/* Row of Q1^H y, aligned to the H exponent and rotated by the tracked phase */
static void row(const rx_qr_word_t *word, int l, const oui_cpx_t y[OUI_NUM_ANT], int shift,
                uint32_t theta, int64_t *v_re, int64_t *v_im) {
  int64_t s_re = 0, s_im = 0, z_re, z_im;
  int32_t cs, sn;

  for (int a = 0; a < OUI_NUM_ANT; a++) {
    const oui_cpx_t *q = &word->q[l][a];

    s_re += (int64_t)q->re * y[a].re + (int64_t)q->im * y[a].im;
    s_im += (int64_t)q->re * y[a].im - (int64_t)q->im * y[a].re;
  }
  z_re = oui_sat((s_re + (1 << 13)) >> 14, 18);
  z_im = oui_sat((s_im + (1 << 13)) >> 14, 18);

  if (shift >= 0) {
    z_re = oui_sat(z_re * ((int64_t)1 << shift), 20);
    z_im = oui_sat(z_im * ((int64_t)1 << shift), 20);
  } else {
    z_re = (z_re + ((int64_t)1 << (-shift - 1))) >> -shift;
    z_im = (z_im + ((int64_t)1 << (-shift - 1))) >> -shift;
  }

  rx_sincos(theta, &cs, &sn);
  *v_re = (z_re * cs + z_im * sn + (1 << 14)) >> 15;
  *v_im = (z_im * cs - z_re * sn + (1 << 14)) >> 15;
}

/* Equalized output of one tone and stream, for the accuracy comparison */
static void record_tone(oui_rx_t *rx, const oui_desc_t *desc, int d, int stream, int64_t v_re,
                        int64_t v_im, int32_t r) {
  int32_t v[8] = {desc->ctx.tag, desc->kind == OUI_SYM_HDR, desc->idx, d, stream,
                  (int32_t)v_re, (int32_t)v_im, r};

  oui_rec_add(rx, RX_REC_TONE, 8, v);
}

/* Nearest level of a complex value, BPSK with no Q level */
static void decide(int mod, int64_t x_re, int64_t x_im, int64_t d, int64_t *lev_re,
                   int64_t *lev_im) {
  int64_t n_re = axis_level(mod, x_re < 0 ? -x_re : x_re, d);
  int64_t n_im = mod == OUI_BPSK ? 0 : axis_level(mod, x_im < 0 ? -x_im : x_im, d);

  *lev_re = x_re < 0 ? -n_re : n_re;
  *lev_im = x_im < 0 ? -n_im : n_im;
}

/* LLRs and error energy of one layer from its cancelled row */
static uint64_t layer_llr(const oui_desc_t *desc, int mod, int snr_shift, int64_t v_re,
                          int64_t v_im, int64_t d, int64_t w, int llr[RX_LLR_PER_BEAT]) {
  int64_t c = (w * level_scale[mod] + (1 << 14)) >> 15;
  uint64_t energy = 0;
  int n_out = 0;

  for (int axis = 0; axis < (mod == OUI_BPSK ? 1 : 2); axis++) {
    int64_t x = axis ? v_im : v_re;
    int64_t a = x < 0 ? -x : x;
    int64_t g[3];
    int bits = axis_g(mod, a, d, g);

    for (int b = 0; b < bits; b++) {
      int m = llr_of(g[b], c, snr_shift, desc->ctx.llr_scale);
      llr[n_out++] = b == 0 && x < 0 ? -m : m;
    }
  }

  /* error energy against the nearest level */
  for (int axis = 0; axis < 2; axis++) {
    int64_t x = axis ? v_im : v_re;
    int64_t a = x < 0 ? -x : x;
    int64_t n = mod == OUI_BPSK && axis ? 0 : axis_level(mod, a, d);
    int64_t e = oui_sat((a - n * d + 8) >> 4, 16);

    energy += (uint64_t)(e * e);
  }
  return energy;
}

/* Detect one header or data symbol from the tone buffer */
void oui_det_symbol(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_det_state *s = rx->det;
  const oui_desc_t *desc = &sym->desc;
  const rx_plan_t *plan = rx_plan(desc->ctx.bw40);
  const rx_qr_bank_t *bank = rx_sqrd_bank(rx, desc->qr_bank);
  int hdr = desc->kind == OUI_SYM_HDR;
  int nss = hdr ? 1 : desc->nss_m1 + 1;
  int mod = hdr ? OUI_BPSK : desc->mod;
  rx_corr_t corr;
  uint64_t energy[OUI_MAX_STREAMS] = {0};
  int32_t v[3 + OUI_MAX_STREAMS];

  if (desc->kind != OUI_SYM_HDR && desc->kind != OUI_SYM_DATA) return;

  /* the RTL waits for both, so a miss here is a model sequencing fault */
  if (!rx_trk_corr(rx, desc, &corr)) {
    rx_model_warn(rx, "symbol reached oui_det without its correction");
    memset(&corr, 0, sizeof(corr));
  }
  if (!bank->ready || bank->tag != desc->ctx.tag || bank->mtf != !hdr) {
    rx_model_warn(rx, "symbol reached oui_det before its QR bank");
  }
  if (!hdr && bank->nss_m1 != desc->nss_m1) rx_model_warn(rx, "QR bank stream count differs");

  for (int d = 0; d < plan->n_data; d++) {
    int u = plan->data_u[d];
    int k = plan->tone[u];
    const oui_cpx_t *y = sym->tone[plan->bin[u]];
    const rx_qr_word_t *word = &bank->word[u];
    uint32_t theta = (uint32_t)(corr.phase + corr.slope * k) & 0xffff;
    int llr[OUI_MAX_STREAMS][RX_LLR_PER_BEAT] = {{0}};
    int64_t lev_re[OUI_MAX_STREAMS] = {0}, lev_im[OUI_MAX_STREAMS] = {0};

    /* detect the layers from the strongest down, cancelling the decisions above */
    for (int l = nss - 1; l >= 0; l--) {
      int stream = word->order[l];
      int64_t rg = nss == 1 ? word->r_diag[0] : word->r_gain[l];
      int64_t dd = (rg * level_scale[mod] + (1 << 14)) >> 15;
      int64_t v_re, v_im, t_re = 0, t_im = 0;

      row(word, l, y, sym->expo - bank->h_expo, theta, &v_re, &v_im);
      for (int j = l + 1; j < nss; j++) {
        const oui_cpx_t *r = &word->r_off[l * (2 * rx->max_streams - l - 1) / 2 + j - l - 1];
        int64_t e_re = ((int64_t)r->re * level_scale[mod] + (1 << 14)) >> 15;
        int64_t e_im = ((int64_t)r->im * level_scale[mod] + (1 << 14)) >> 15;

        t_re += e_re * lev_re[j] - e_im * lev_im[j];
        t_im += e_re * lev_im[j] + e_im * lev_re[j];
      }
      v_re = oui_sat(v_re - t_re, 21);
      v_im = oui_sat(v_im - t_im, 21);
      decide(mod, v_re, v_im, dd, &lev_re[l], &lev_im[l]);

      if (stream < 0 || stream >= nss) {
        rx_model_warn(rx, "layer order names a stream past Nss");
        continue;
      }
      record_tone(rx, desc, d, stream, v_re, v_im, (int32_t)rg);
      energy[stream] += layer_llr(desc, mod, bank->snr_shift, v_re, v_im, dd, word->snr[l],
                                  llr[stream]);
    }

    /* beats leave in stream order */
    for (int st = 0; st < nss; st++)
      rx_ctl_llr(rx, desc, k, st, llr[st], d == plan->n_data - 1 && st == nss - 1);
  }

  v[0] = desc->ctx.tag;
  v[1] = hdr;
  v[2] = desc->idx;
  for (int st = 0; st < OUI_MAX_STREAMS; st++)
    v[3 + st] = st < nss ? (int32_t)(uint32_t)(energy[st] > ERR_MAX ? ERR_MAX : energy[st]) : 0;
  oui_rec_add(rx, RX_REC_ERR, 3 + OUI_MAX_STREAMS, v);
  s->symbols++;
}
