/* FFT and tone buffer model */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "oui_model.h"

#define HIST 256
#define QUEUE 8

struct oui_fft_state {
  oui_cpx_t hist[HIST][OUI_NUM_ANT];
  uint32_t newest;
  int have;
  oui_desc_t queue[QUEUE];
  int count;
  long errors;
  oui_sym_t sym;
};

static int16_t twiddle[94][2];

/* Build the twiddles from the quarter table by exact rotations */
static void twiddle_init(void) {
  static int ready;
  if (ready) return;
  for (int e = 0; e < 32; e++) {
    twiddle[e][0] = (int16_t)lround(16384.0 * cos(2.0 * M_PI * e / 128.0));
    twiddle[e][1] = (int16_t)lround(-16384.0 * sin(2.0 * M_PI * e / 128.0));
  }
  for (int e = 32; e < 94; e++) {
    twiddle[e][0] = twiddle[e - 32][1];
    twiddle[e][1] = (int16_t)-twiddle[e - 32][0];
  }
  ready = 1;
}

void oui_fft_init(oui_rx_t *rx) {
  twiddle_init();
  rx->fft = calloc(1, sizeof(*rx->fft));
}

void oui_fft_free(oui_rx_t *rx) {
  free(rx->fft);
  rx->fft = NULL;
}

long oui_fft_errors(const oui_rx_t *rx) { return rx->fft->errors; }

static int32_t wrap16(uint32_t a, uint32_t b) { return (int16_t)(uint16_t)(a - b); }

void oui_fft_desc(oui_rx_t *rx, const oui_desc_t *desc) {
  struct oui_fft_state *f = rx->fft;
  if (f->count == QUEUE) {
    fprintf(stderr, "oui_fft model: descriptor queue overflow at set %u\n", rx->n);
    f->errors++;
    return;
  }

  /* check the 62-set look-back */
  if (f->count == 0 && f->have && wrap16(f->newest, desc->win) > 62) {
    fprintf(stderr, "oui_fft model: window %u starts before the FIFO at set %u\n",
            desc->win & 0xffffu, rx->n);
    f->errors++;
  }
  f->queue[f->count++] = *desc;
}

void oui_fft_abort(oui_rx_t *rx, int tag) {
  struct oui_fft_state *f = rx->fft;
  int keep = 0;
  for (int i = 0; i < f->count; i++) {
    int started = f->have && wrap16(f->newest, f->queue[i].win) >= 0;
    if (f->queue[i].ctx.tag != tag || started) f->queue[keep++] = f->queue[i];
  }
  f->count = keep;
}

/* Transform one antenna of a window, decimation in frequency in radix-2^2 order */
int oui_fft_transform(const oui_cpx_t *x, int stride, int64_t out[OUI_FFT_N][2], long *errors) {
  int64_t a[OUI_FFT_N][2];
  twiddle_init();
  for (int q = 0; q < OUI_FFT_N; q++) {
    a[q][0] = x[q * stride].re;
    a[q][1] = x[q * stride].im;
  }
  for (int s = 1; s <= 7; s++) {
    int h = 1 << (7 - s);
    for (int q = 0; q < OUI_FFT_N; q++) {
      if (q & h) continue;
      int64_t ur = a[q][0], ui = a[q][1], vr = a[q + h][0], vi = a[q + h][1];
      if ((s % 2) == 0 && ((q >> (8 - s)) & 1)) {
        int64_t t = vr;
        vr = vi;
        vi = -t;
      }
      a[q][0] = ur + vr;
      a[q][1] = ui + vi;
      a[q + h][0] = ur - vr;
      a[q + h][1] = ui - vi;
    }
    int width = 13 + s;
    if (s == 2 || s == 4 || s == 6) {
      int lg = 9 - s, m = 1 << lg;
      for (int q = 0; q < OUI_FFT_N; q++) {
        int r = q % m;
        int k1 = (r >> (lg - 1)) & 1, k2 = (r >> (lg - 2)) & 1, n3 = r % (m / 4);
        int e = n3 * (k1 + 2 * k2) * (OUI_FFT_N / m);
        int64_t pr = a[q][0] * twiddle[e][0] - a[q][1] * twiddle[e][1];
        int64_t pi = a[q][0] * twiddle[e][1] + a[q][1] * twiddle[e][0];
        a[q][0] = oui_sat(oui_round_shift(pr, 14), width);
        a[q][1] = oui_sat(oui_round_shift(pi, 14), width);
      }
    }

    /* check the stage width */
    for (int q = 0; q < OUI_FFT_N; q++)
      if (oui_sat(a[q][0], width) != a[q][0] || oui_sat(a[q][1], width) != a[q][1]) (*errors)++;
  }
  memcpy(out, a, sizeof(a));
  return 0;
}

int oui_fft_expo(const oui_cpx_t (*x)[OUI_NUM_ANT]) {
  int64_t energy = 0;
  for (int n = 0; n < OUI_FFT_N; n++)
    for (int a = 0; a < OUI_NUM_ANT; a++)
      energy += (int64_t)x[n][a].re * x[n][a].re + (int64_t)x[n][a].im * x[n][a].im;
  int expo = 0;
  for (int t = 26; t <= 32; t += 2)
    if (energy >= ((int64_t)1 << t)) expo++;
  return expo;
}

int32_t oui_fft_tone(int64_t value, int expo) {
  int64_t t = expo > 0 ? oui_round_shift(value, expo) : value;
  if (t > 32767) t = 32767;
  if (t < -32767) t = -32767;
  return (int32_t)t;
}

/* Run one complete window and hand the symbol on */
static void run_window(oui_rx_t *rx, const oui_desc_t *desc) {
  struct oui_fft_state *f = rx->fft;
  oui_sym_t *sym = &f->sym;
  oui_cpx_t win[OUI_FFT_N][OUI_NUM_ANT];
  for (int n = 0; n < OUI_FFT_N; n++)
    memcpy(win[n], f->hist[(desc->win + (uint32_t)n) % HIST], sizeof(win[n]));
  memset(sym, 0, sizeof(*sym));
  sym->desc = *desc;
  sym->last_smp = rx->n;
  sym->expo = oui_fft_expo((const oui_cpx_t(*)[OUI_NUM_ANT])win);
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    int64_t out[OUI_FFT_N][2];
    oui_fft_transform(&win[0][a], OUI_NUM_ANT, out, &f->errors);
    for (int q = 0; q < OUI_FFT_N; q++) {
      int bin = oui_bit_reverse7(q);
      oui_cpx_t t = {oui_fft_tone(out[q][0], sym->expo), oui_fft_tone(out[q][1], sym->expo)};
      sym->beat[q].x[a] = t;
      sym->tone[bin][a] = t;
    }
  }
  for (int q = 0; q < OUI_FFT_N; q++) {
    sym->beat[q].bin = oui_bit_reverse7(q);
    sym->beat[q].first = q == 0;
    sym->beat[q].last = q == OUI_FFT_N - 1;
  }

  /* send the flush, then the beats */
  int32_t v[OUI_REC_MAX_VALS];
  oui_rec_desc(v, desc);
  oui_rec_add(rx, OUI_REC_FLUSH, OUI_DESC_VALS, v);
  oui_ctl_flush(rx, desc);
  for (int q = 0; q < OUI_FFT_N; q++) {
    const oui_tone_beat_t *b = &sym->beat[q];
    v[0] = b->bin;
    v[1] = b->first;
    v[2] = b->last;
    v[3] = sym->expo;
    for (int a = 0; a < OUI_NUM_ANT; a++) {
      v[4 + 2 * a] = b->x[a].re;
      v[5 + 2 * a] = b->x[a].im;
    }
    oui_rec_desc(v + 12, desc);
    oui_rec_add(rx, OUI_REC_TONE, 12 + OUI_DESC_VALS, v);
  }
  oui_chest_symbol(rx, sym);
  oui_trk_symbol(rx, sym);

  /* pass header and data symbols through the tone buffer, which never overflows here */
  if (desc->kind == OUI_SYM_HDR || desc->kind == OUI_SYM_DATA) {
    v[0] = sym->expo;
    oui_rec_desc(v + 1, desc);
    oui_rec_add(rx, OUI_REC_TB_SYM, 1 + OUI_DESC_VALS, v);
    oui_det_symbol(rx, sym);
  }
}

void oui_fft_sample(oui_rx_t *rx, const oui_cpx_t rot[OUI_NUM_ANT]) {
  struct oui_fft_state *f = rx->fft;
  memcpy(f->hist[rx->n % HIST], rot, sizeof(f->hist[0]));
  f->newest = rx->n;
  f->have = 1;
  while (f->count > 0) {
    oui_desc_t head = f->queue[0];
    int32_t d = wrap16(rx->n, head.win);
    if (d != OUI_FFT_N - 1) {
      if (d >= OUI_FFT_N) {
        fprintf(stderr, "oui_fft model: window %u passed unseen at set %u\n",
                head.win & 0xffffu, rx->n);
        f->errors++;
        memmove(f->queue, f->queue + 1, sizeof(f->queue[0]) * (size_t)--f->count);
        continue;
      }
      break;
    }
    memmove(f->queue, f->queue + 1, sizeof(f->queue[0]) * (size_t)--f->count);
    run_window(rx, &head);
  }
}
