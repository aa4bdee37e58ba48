/* Ouidah-RX channel estimation model */

#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

#define ACC_W 18
#define ROT_ITER 14
#define ROT_X0 39797

static const int rot_table[ROT_ITER] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                        81,   41,   20,   10,   5,   3,   1};

struct oui_chest_state {
  int active;
  int tag;
  oui_ctx_t ctx;
  int hdr_bank;
  int have_angle;
  int32_t fine_angle;
  int e1;
  int ltf_expo;
  oui_cpx_t acc[OUI_MAX_USED][OUI_MAX_STREAMS][OUI_NUM_ANT];
  uint32_t sigma2;
  int ltf1_waiting;
  oui_sym_t ltf1;

  /* data pass */
  int mtf_count;
  int mtf_expo;
  int train_seen;
  oui_train_t train;
  int data_pass_done;
};

void oui_chest_init(oui_rx_t *rx) { rx->chest = calloc(1, sizeof(*rx->chest)); }

void oui_chest_free(oui_rx_t *rx) {
  free(rx->chest);
  rx->chest = NULL;
}

static int64_t rs(int64_t x, int d) { return d > 0 ? (x + ((int64_t)1 << (d - 1))) >> d : x; }

/* Rotation factor (c, s) of the fine-CFO angle, Q1.14 */
static void rotation(int32_t theta, int32_t *c, int32_t *s) {
  int32_t t = (int16_t)theta;
  int neg = ((t >> 15) & 1) != ((t >> 14) & 1);
  int32_t x = ROT_X0, y = 0, z;

  if (neg) t = (int16_t)(t - 32768);
  z = t;
  for (int i = 0; i < ROT_ITER; i++) {
    int32_t xs = x >> i, ys = y >> i;

    if (z >= 0) {
      x -= ys;
      y += xs;
      z -= rot_table[i];
    } else {
      x += ys;
      y -= xs;
      z += rot_table[i];
    }
  }
  *c = (int32_t)rs(x, 2);
  *s = (int32_t)rs(y, 2);
  if (neg) {
    *c = -*c;
    *s = -*s;
  }
}

/* Read-port word of one tone without smoothing */
static void read_raw(const struct oui_chest_state *st, int u, int k, int cols,
                     oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT]) {
  int l = oui_ltf(u);

  for (int s = 0; s < OUI_MAX_STREAMS; s++)
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      if (s >= cols) {
        h[s][a].re = h[s][a].im = 0;
        continue;
      }
      h[s][a].re = (int32_t)oui_sat(rs((int64_t)l * st->acc[u][s][a].re, k), 16);
      h[s][a].im = (int32_t)oui_sat(rs((int64_t)l * st->acc[u][s][a].im, k), 16);
    }
}

/* Read-port word of one tone, smoothed across its half of the band when asked */
void rx_chest_read(oui_rx_t *rx, int u, int k, int smooth, int bw40,
                   oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT]) {
  const struct oui_chest_state *st = rx->chest;
  int n_used = oui_used_tones(bw40);
  int half = n_used / 2;
  oui_cpx_t lo[OUI_MAX_STREAMS][OUI_NUM_ANT], hi[OUI_MAX_STREAMS][OUI_NUM_ANT];
  int cols = rx->max_streams;

  read_raw(st, u, k, cols, h);
  if (!smooth) return;

  /* take a neighbour only from the same contiguous half */
  if (u == 0 || u == half)
    memcpy(lo, h, sizeof(lo));
  else
    read_raw(st, u - 1, k, cols, lo);
  if (u == half - 1 || u == n_used - 1)
    memcpy(hi, h, sizeof(hi));
  else
    read_raw(st, u + 1, k, cols, hi);

  for (int s = 0; s < OUI_MAX_STREAMS; s++)
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      h[s][a].re = (lo[s][a].re + 2 * h[s][a].re + hi[s][a].re + 2) >> 2;
      h[s][a].im = (lo[s][a].im + 2 * h[s][a].im + hi[s][a].im + 2) >> 2;
    }
}

/* Start a pass: record it, hand the pilots to oui_trk and run oui_sqrd */
static void start_pass(oui_rx_t *rx, int mtf) {
  struct oui_chest_state *st = rx->chest;
  const rx_plan_t *plan = rx_plan(st->ctx.bw40);
  rx_pass_t pass;
  int32_t v[4 + 2 * OUI_MAX_STREAMS * OUI_NUM_ANT];

  memset(&pass, 0, sizeof(pass));
  pass.tag = mtf ? st->train.tag : st->tag;
  pass.n_ltf_log2 = mtf ? st->train.n_ltf_log2 : 1;
  pass.nss_m1 = mtf ? st->train.nss_m1 : 0;
  pass.qr_bank = mtf ? st->train.qr_bank : st->hdr_bank;
  pass.mtf = mtf;
  pass.expo = mtf ? st->mtf_expo : st->ltf_expo;
  pass.bw40 = st->ctx.bw40;
  pass.smooth = st->ctx.smooth;
  pass.sigma2 = st->sigma2;
  pass.sigma2_expo = st->ltf_expo;
  pass.sigma2_floor = st->ctx.sigma2_floor;

  v[0] = pass.tag;
  v[1] = pass.n_ltf_log2;
  v[2] = pass.nss_m1;
  v[3] = pass.qr_bank;
  v[4] = pass.mtf;
  v[5] = pass.expo;
  oui_rec_add(rx, OUI_REC_H_PASS, 6, v);

  /* pilot channel, read without smoothing */
  for (int m = 0; m < plan->n_pilots; m++) {
    oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT];

    read_raw(st, plan->pilot_u[m], pass.n_ltf_log2, mtf ? rx->max_streams : 1, h);
    v[0] = mtf;
    v[1] = pass.tag;
    v[2] = m;
    v[3] = pass.expo;
    for (int s = 0; s < rx->max_streams; s++)
      for (int a = 0; a < OUI_NUM_ANT; a++) {
        v[4 + 2 * (s * OUI_NUM_ANT + a)] = h[s][a].re;
        v[5 + 2 * (s * OUI_NUM_ANT + a)] = h[s][a].im;
      }
    oui_rec_add(rx, OUI_REC_PIL, 4 + 2 * rx->max_streams * OUI_NUM_ANT, v);
    rx_trk_pilot(rx, mtf, pass.tag, m, (const oui_cpx_t(*)[OUI_NUM_ANT])h);
  }

  rx_sqrd_pass(rx, &pass);
}

/* Long symbol 0 opens the packet */
static void ltf0(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_chest_state *st = rx->chest;
  const rx_plan_t *plan = rx_plan(sym->desc.ctx.bw40);
  memset(st, 0, sizeof(*st));
  st->active = 1;
  st->tag = sym->desc.ctx.tag;
  st->ctx = sym->desc.ctx;
  st->hdr_bank = sym->desc.qr_bank;
  st->e1 = sym->expo;

  for (int u = 0; u < plan->n_used; u++)
    for (int a = 0; a < OUI_NUM_ANT; a++) st->acc[u][0][a] = sym->tone[plan->bin[u]][a];
}

/* Long symbol 1: align, sum, difference and noise variance */
static void ltf1(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_chest_state *st = rx->chest;
  const rx_plan_t *plan = rx_plan(st->ctx.bw40);
  int e2 = sym->expo;
  int e = st->e1 > e2 ? st->e1 : e2;
  int32_t c, s;
  uint64_t noise = 0;
  uint64_t norm = st->ctx.bw40 ? 18396 : 37449;
  uint64_t sigma2;
  int32_t v[3];

  rotation(st->fine_angle, &c, &s);

  for (int u = 0; u < plan->n_used; u++)
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      const oui_cpx_t *y2 = &sym->tone[plan->bin[u]][a];
      int64_t z_re = rs((int64_t)y2->re * c + (int64_t)y2->im * s, 14);
      int64_t z_im = rs((int64_t)y2->im * c - (int64_t)y2->re * s, 14);
      int64_t a_re = rs(st->acc[u][0][a].re, e - st->e1);
      int64_t a_im = rs(st->acc[u][0][a].im, e - st->e1);
      int64_t b_re = rs(z_re, e - e2);
      int64_t b_im = rs(z_im, e - e2);
      int64_t d_re = a_re - b_re, d_im = a_im - b_im;

      st->acc[u][0][a].re = (int32_t)oui_sat(a_re + b_re, ACC_W);
      st->acc[u][0][a].im = (int32_t)oui_sat(a_im + b_im, ACC_W);
      noise += (uint64_t)(d_re * d_re) + (uint64_t)(d_im * d_im);
    }
  st->ltf_expo = e;

  sigma2 = (noise * norm + (1ull << 19)) >> 20;
  st->sigma2 = sigma2 > 0xffffffffull ? 0xffffffffu : (uint32_t)sigma2;
  v[0] = (int32_t)st->sigma2;
  v[1] = e;
  v[2] = st->ctx.sigma2_floor;
  oui_rec_add(rx, OUI_REC_SIGMA2, 3, v);

  start_pass(rx, 0);
}

/* Long symbol 1 waits for the first angle after long symbol 0 */
void oui_chest_fine(oui_rx_t *rx, int32_t fine_angle) {
  struct oui_chest_state *st = rx->chest;

  if (!st->active || st->have_angle) return;
  st->fine_angle = fine_angle;
  st->have_angle = 1;
  if (st->ltf1_waiting) {
    st->ltf1_waiting = 0;
    ltf1(rx, &st->ltf1);
  }
}

/* MTF symbol i adds under the cover into every column */
static void mtf(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_chest_state *st = rx->chest;
  const rx_plan_t *plan = rx_plan(st->ctx.bw40);
  int i = sym->desc.idx;
  int e = sym->expo;
  int f = i == 0 ? e : st->mtf_expo;
  int f_new = f > e ? f : e;

  for (int u = 0; u < plan->n_used; u++)
    for (int col = 0; col < rx->max_streams; col++)
      for (int a = 0; a < OUI_NUM_ANT; a++) {
        const oui_cpx_t *y = &sym->tone[plan->bin[u]][a];
        oui_cpx_t *acc = &st->acc[u][col][a];
        int p = oui_cover(col, i);

        if (i == 0) {
          acc->re = p * y->re;
          acc->im = p * y->im;
          continue;
        }
        acc->re = (int32_t)oui_sat(rs(acc->re, f_new - f) + p * rs(y->re, f_new - e), ACC_W);
        acc->im = (int32_t)oui_sat(rs(acc->im, f_new - f) + p * rs(y->im, f_new - e), ACC_W);
      }
  for (int u = 0; u < plan->n_used; u++)
    for (int col = rx->max_streams; col < OUI_MAX_STREAMS; col++)
      for (int a = 0; a < OUI_NUM_ANT; a++) st->acc[u][col][a].re = st->acc[u][col][a].im = 0;

  st->mtf_expo = f_new;
  st->mtf_count = i + 1;
}

/* The data pass begins once the event is in and the last MTF symbol is written */
static void data_pass_if_ready(oui_rx_t *rx) {
  struct oui_chest_state *st = rx->chest;

  if (!st->active || st->data_pass_done || !st->train_seen) return;
  if (st->mtf_count < (1 << st->train.n_ltf_log2)) return;
  st->data_pass_done = 1;
  start_pass(rx, 1);
}

void oui_chest_symbol(oui_rx_t *rx, const oui_sym_t *sym) {
  struct oui_chest_state *st = rx->chest;
  const oui_desc_t *desc = &sym->desc;

  if (desc->kind == OUI_SYM_LTF && desc->idx == 0) {
    ltf0(rx, sym);
    return;
  }
  if (!st->active || desc->ctx.tag != st->tag) return;
  if (desc->kind == OUI_SYM_LTF && desc->idx == 1) {
    if (st->have_angle) {
      ltf1(rx, sym);
    } else {
      st->ltf1 = *sym;
      st->ltf1_waiting = 1;
    }
  }
  if (desc->kind == OUI_SYM_MTF) {
    mtf(rx, sym);
    data_pass_if_ready(rx);
  }
}

void oui_chest_train(oui_rx_t *rx, const oui_train_t *train) {
  struct oui_chest_state *st = rx->chest;

  if (!st->active || train->tag != st->tag) return;
  st->train = *train;
  st->train_seen = 1;
  data_pass_if_ready(rx);
}
