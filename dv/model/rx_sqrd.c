/* Ouidah-RX sorted QR model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

#define SEED_FIRST 16
#define SEED_LAST 63
#define R_MAX ((1 << 18) - 1)
#define SNR_MAX 65535
#define SQRD_ROWS (2 * OUI_NUM_ANT)

struct oui_sqrd_state {
  int seed[SEED_LAST + 1];
  int noise_ready;
  int inv_m;
  int inv_e;
  int32_t sigma;
  uint64_t noise_x;
  int sigma2_expo;
  rx_qr_bank_t bank[2];
};

void oui_sqrd_init(oui_rx_t *rx) {
  struct oui_sqrd_state *s = calloc(1, sizeof(*rx->sqrd));

  for (int i = SEED_FIRST; i <= SEED_LAST; i++)
    s->seed[i] = (int)floor(131072.0 / sqrt(i + 0.5) + 0.5);
  rx->sqrd = s;
}

void oui_sqrd_free(oui_rx_t *rx) {
  free(rx->sqrd);
  rx->sqrd = NULL;
}

/* Reciprocal square root: 1/sqrt(x) = y 2^(-15-j), m the normalized input */
void rx_rsqrt(oui_rx_t *rx, uint64_t x, int64_t *y_out, int *j_out, int64_t *m_out) {
  const struct oui_sqrd_state *s = rx->sqrd;
  int p = 63;
  int j;
  int64_t m, y;

  while (p > 0 && !((x >> p) & 1)) p--;
  j = p >> 1;
  m = 2 * j <= 14 ? (int64_t)(x << (14 - 2 * j)) : (int64_t)(x >> (2 * j - 14));

  y = s->seed[m >> 10];
  for (int step = 0; step < 2; step++) {
    int64_t t = (y * y + (1 << 14)) >> 15;
    int64_t v = 3 * (1 << 14) - ((m * t + (1 << 14)) >> 15);
    int64_t next = (y * (v > 0 ? v : 0) + (1 << 14)) >> 15;

    y = next > 65535 ? 65535 : next;
  }
  *y_out = y;
  *j_out = j;
  *m_out = m;
}

/* Floor the noise variance and form sigma and 1/sigma^2 once per packet */
void rx_sqrd_noise(oui_rx_t *rx, uint32_t sigma2, int sigma2_expo, int floor_field) {
  struct oui_sqrd_state *s = rx->sqrd;
  uint64_t x = sigma2;
  int64_t y, m, w, sigma;
  int j;

  if ((uint64_t)floor_field * 16 > x) x = (uint64_t)floor_field * 16;
  if (x < 1) x = 1;
  s->noise_x = x;
  rx_rsqrt(rx, x, &y, &j, &m);

  sigma = (m * y + ((int64_t)1 << (26 - j))) >> (27 - j);
  s->sigma = (int32_t)(sigma > (1 << 20) - 1 ? (1 << 20) - 1 : sigma);

  w = y * y;
  if (w >= ((int64_t)1 << 29)) {
    int64_t v = (w + (1 << 13)) >> 14;
    s->inv_m = (int)(v > 65535 ? 65535 : v);
    s->inv_e = 12 + 2 * j;
  } else {
    int64_t v = (w + (1 << 12)) >> 13;
    s->inv_m = (int)(v > 65535 ? 65535 : v);
    s->inv_e = 13 + 2 * j;
  }
  s->sigma2_expo = sigma2_expo;
  s->noise_ready = 1;
}

/* Ready order: used tones by the beat number at which they become final */
int rx_ready_order(int bw40, int smooth, int order[OUI_MAX_USED]) {
  const rx_plan_t *plan = rx_plan(bw40);
  int half = plan->n_used / 2;
  int key[OUI_MAX_USED];
  int n = 0;

  for (int u = 0; u < plan->n_used; u++) {
    key[u] = oui_bit_reverse7(plan->bin[u]);
    if (!smooth) continue;
    if (u != 0 && u != half) {
      int k = oui_bit_reverse7(plan->bin[u - 1]);
      if (k > key[u]) key[u] = k;
    }
    if (u != half - 1 && u != plan->n_used - 1) {
      int k = oui_bit_reverse7(plan->bin[u + 1]);
      if (k > key[u]) key[u] = k;
    }
  }
  for (int p = 0; p < OUI_FFT_N; p++)
    for (int u = 0; u < plan->n_used; u++)
      if (key[u] == p) order[n++] = u;
  return n;
}

/* One-stream decomposition of one tone into layer 0 */
static void one_stream(oui_rx_t *rx, const oui_cpx_t h[OUI_NUM_ANT], rx_qr_word_t *word) {
  const struct oui_sqrd_state *s = rx->sqrd;
  uint64_t n2 = 0;
  int64_t y, m, r;
  int j;

  for (int a = 0; a < OUI_NUM_ANT; a++)
    n2 += (uint64_t)((int64_t)h[a].re * h[a].re) + (uint64_t)((int64_t)h[a].im * h[a].im);
  rx_rsqrt(rx, n2 > 0 ? n2 : 1, &y, &j, &m);

  for (int a = 0; a < OUI_NUM_ANT; a++) {
    word->q[0][a].re = (int32_t)oui_sat(((int64_t)h[a].re * y + ((int64_t)1 << j)) >> (j + 1), 16);
    word->q[0][a].im = (int32_t)oui_sat(((int64_t)h[a].im * y + ((int64_t)1 << j)) >> (j + 1), 16);
  }

  r = (m * y + ((int64_t)1 << (28 - j))) >> (29 - j);
  r = r > R_MAX ? R_MAX : r;
  r = r < 1 ? 1 : r;
  word->r_diag[0] = (int32_t)r;
  word->r_gain[0] = (int32_t)r;

  r = (r * s->inv_m + (1 << 16)) >> 17;
  word->snr[0] = (int32_t)(r > SNR_MAX ? SNR_MAX : r);
}

static int64_t rs(int64_t x, int d) { return d > 0 ? (x + ((int64_t)1 << (d - 1))) >> d : x; }

/* MMSE sorted QR of [H; sigma I] by modified Gram-Schmidt, in quarter H-word units */
static void sorted_qr(oui_rx_t *rx, const oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT], int nss,
                      int shift, rx_qr_word_t *word) {
  const struct oui_sqrd_state *st = rx->sqrd;
  int64_t a_re[SQRD_ROWS][OUI_MAX_STREAMS] = {{0}}, a_im[SQRD_ROWS][OUI_MAX_STREAMS] = {{0}};
  int64_t norm[OUI_MAX_STREAMS] = {0};
  int64_t rv_re[OUI_MAX_STREAMS][OUI_MAX_STREAMS] = {{0}};
  int64_t rv_im[OUI_MAX_STREAMS][OUI_MAX_STREAMS] = {{0}};
  int done[OUI_MAX_STREAMS] = {0};
  int64_t sigma_v;
  uint64_t floor_v;

  /* scale sigma and its square to the entry units of this pass */
  if (shift >= 2) {
    sigma_v = (int64_t)st->sigma << (shift - 2);
    if (sigma_v > (1 << 19) - 1) sigma_v = (1 << 19) - 1;
  } else {
    sigma_v = rs(st->sigma, 2 - shift);
  }
  if (shift >= 0) {
    floor_v = st->noise_x << (2 * shift);
    if (floor_v > (1ull << 44) - 1) floor_v = (1ull << 44) - 1;
  } else {
    floor_v = (uint64_t)rs((int64_t)st->noise_x, -2 * shift);
  }

  /* build the eight rows and the starting norms */
  for (int s = 0; s < OUI_MAX_STREAMS; s++) {
    if (s >= nss) {
      done[s] = 1;
      continue;
    }
    for (int r = 0; r < OUI_NUM_ANT; r++) {
      a_re[r][s] = 4 * (int64_t)h[s][r].re;
      a_im[r][s] = 4 * (int64_t)h[s][r].im;
    }
    a_re[OUI_NUM_ANT + s][s] = sigma_v;
    for (int r = 0; r < SQRD_ROWS; r++)
      norm[s] += a_re[r][s] * a_re[r][s] + a_im[r][s] * a_im[r][s];
  }

  for (int l = 0; l < OUI_MAX_STREAMS; l++) word->order[l] = l;

  for (int k = 0; k < nss; k++) {
    int p = -1;
    int64_t pr[OUI_MAX_STREAMS], pi[OUI_MAX_STREAMS];
    int64_t y, m, r, gain, g_re[SQRD_ROWS], g_im[SQRD_ROWS];
    uint64_t x;
    int j;

    /* pick the weakest remaining slot */
    for (int s = 0; s < OUI_MAX_STREAMS; s++)
      if (!done[s] && (p < 0 || norm[s] < norm[p])) p = s;
    word->order[k] = p;

    /* correlate every slot with the pivot */
    for (int s = 0; s < OUI_MAX_STREAMS; s++) {
      pr[s] = pi[s] = 0;
      for (int row = 0; row < SQRD_ROWS; row++) {
        pr[s] += a_re[row][p] * a_re[row][s] + a_im[row][p] * a_im[row][s];
        pi[s] += a_re[row][p] * a_im[row][s] - a_im[row][p] * a_re[row][s];
      }
    }

    /* diagonal and weight from the fresh pivot norm */
    x = (uint64_t)pr[p];
    if (x < floor_v) x = floor_v;
    if (x < 1) x = 1;
    rx_rsqrt(rx, x, &y, &j, &m);
    r = (m * y + ((int64_t)1 << (30 - j))) >> (31 - j);
    r = r > R_MAX ? R_MAX : r;
    r = r < 1 ? 1 : r;
    word->r_diag[k] = (int32_t)r;
    gain = r - rs(rs((int64_t)floor_v, j) * y, 17);
    word->r_gain[k] = (int32_t)(gain > 0 ? gain : 0);
    r = (r * st->inv_m + (1 << 16)) >> 17;
    word->snr[k] = (int32_t)(r > SNR_MAX ? SNR_MAX : r);

    /* row k of R and the downdated norms */
    for (int s = 0; s < OUI_MAX_STREAMS; s++) {
      if (done[s] || s == p) continue;
      rv_re[k][s] = oui_sat(rs(rs(pr[s], j) * y, 15), 23);
      rv_im[k][s] = oui_sat(rs(rs(pi[s], j) * y, 15), 23);
      norm[s] -= rv_re[k][s] * rv_re[k][s] + rv_im[k][s] * rv_im[k][s];
      if (norm[s] < 0) norm[s] = 0;
    }
    done[p] = 1;

    /* normalize the pivot and take it out of the remaining slots */
    for (int row = 0; row < SQRD_ROWS; row++) {
      g_re[row] = oui_sat(rs(2 * a_re[row][p] * y, j), 18);
      g_im[row] = oui_sat(rs(2 * a_im[row][p] * y, j), 18);
      for (int s = 0; s < OUI_MAX_STREAMS; s++) {
        if (done[s]) continue;
        a_re[row][s] = oui_sat(
            a_re[row][s] - rs(rv_re[k][s] * g_re[row] - rv_im[k][s] * g_im[row], 16), 20);
        a_im[row][s] = oui_sat(
            a_im[row][s] - rs(rv_re[k][s] * g_im[row] + rv_im[k][s] * g_re[row], 16), 20);
      }
      a_re[row][p] = a_im[row][p] = 0;
    }
    for (int ant = 0; ant < OUI_NUM_ANT; ant++) {
      word->q[k][ant].re = (int32_t)oui_sat(rs(g_re[ant], 2), 16);
      word->q[k][ant].im = (int32_t)oui_sat(rs(g_im[ant], 2), 16);
    }
  }

  /* entries above the diagonal in H-word units, in layer order */
  for (int l = 0; l < nss; l++)
    for (int k = l + 1; k < nss; k++) {
      int idx = l * (2 * rx->max_streams - l - 1) / 2 + k - l - 1;

      word->r_off[idx].re = (int32_t)oui_sat(rs(rv_re[l][word->order[k]], 2), 18);
      word->r_off[idx].im = (int32_t)oui_sat(rs(rv_im[l][word->order[k]], 2), 18);
    }
}

/* Record one QR store write: bank, tone, q, r_diag, r_off, order, snr, then r_gain */
static void record_word(oui_rx_t *rx, int bank, int u, const rx_qr_word_t *word) {
  int32_t v[2 + 2 * OUI_MAX_STREAMS * OUI_NUM_ANT + OUI_MAX_STREAMS + 2 * RX_R_OFF +
            3 * OUI_MAX_STREAMS];
  int n = 0;

  v[n++] = bank;
  v[n++] = u;
  for (int l = 0; l < rx->max_streams; l++)
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      v[n++] = word->q[l][a].re;
      v[n++] = word->q[l][a].im;
    }
  for (int l = 0; l < rx->max_streams; l++) v[n++] = word->r_diag[l];
  for (int k = 0; k < rx->max_streams * (rx->max_streams - 1) / 2; k++) {
    v[n++] = word->r_off[k].re;
    v[n++] = word->r_off[k].im;
  }
  for (int l = 0; l < rx->max_streams; l++) v[n++] = word->order[l];
  for (int l = 0; l < rx->max_streams; l++) v[n++] = word->snr[l];
  for (int l = 0; l < rx->max_streams; l++) v[n++] = word->r_gain[l];
  oui_rec_add(rx, OUI_REC_QR, n, v);
}

/* Record the H word a pass reads, for the float comparison of the decomposition */
static void record_h(oui_rx_t *rx, const rx_pass_t *pass, int u,
                     const oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT]) {
  int32_t v[3 + 2 * OUI_MAX_STREAMS * OUI_NUM_ANT];
  int n = 0;

  v[n++] = pass->qr_bank & 1;
  v[n++] = u;
  v[n++] = pass->mtf;
  for (int s = 0; s < rx->max_streams; s++)
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      v[n++] = h[s][a].re;
      v[n++] = h[s][a].im;
    }
  oui_rec_add(rx, RX_REC_HREAD, n, v);
}

/* A pass over the H store into one QR bank */
void rx_sqrd_pass(oui_rx_t *rx, const rx_pass_t *pass) {
  struct oui_sqrd_state *s = rx->sqrd;
  rx_qr_bank_t *bank = &s->bank[pass->qr_bank & 1];
  int order[OUI_MAX_USED];
  int n;

  /* the noise terms come with the header pass of every packet */
  if (!pass->mtf) rx_sqrd_noise(rx, pass->sigma2, pass->sigma2_expo, pass->sigma2_floor);

  memset(bank->word, 0, sizeof(bank->word));
  bank->ready = 0;
  bank->tag = pass->tag;
  bank->mtf = pass->mtf;
  bank->nss_m1 = pass->nss_m1;
  bank->h_expo = pass->expo;
  bank->snr_shift = s->inv_e - 17 + 2 * (s->sigma2_expo - pass->expo);
  if (bank->snr_shift < -35 || bank->snr_shift > 56)
    rx_model_warn(rx, "snr_shift out of -35..56");
  bank->bw40 = pass->bw40;

  n = rx_ready_order(pass->bw40, pass->smooth, order);
  for (int i = 0; i < n; i++) {
    int u = order[i];
    oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT];
    rx_qr_word_t *word = &bank->word[u];

    rx_chest_read(rx, u, pass->n_ltf_log2, pass->smooth, pass->bw40, h);
    record_h(rx, pass, u, h);
    for (int l = 0; l < OUI_MAX_STREAMS; l++) word->order[l] = l;
    if (pass->nss_m1 == 0)
      one_stream(rx, h[0], word);
    else
      sorted_qr(rx, (const oui_cpx_t(*)[OUI_NUM_ANT])h, pass->nss_m1 + 1,
                s->sigma2_expo - pass->expo, word);
    record_word(rx, pass->qr_bank & 1, u, word);
  }
  bank->ready = 1;
}

const rx_qr_bank_t *rx_sqrd_bank(oui_rx_t *rx, int bank) { return &rx->sqrd->bank[bank & 1]; }
