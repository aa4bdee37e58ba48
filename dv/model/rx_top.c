/* Receiver model top */

#include <stdlib.h>
#include <string.h>

#include "oui_model.h"

/* strobe to o_in_valid, then o_in_valid of the detection set to o_det_valid */
#define DET_VALID_CYCLES (1 + 20)

typedef struct {
  int pkt;
  uint32_t smp;
  long seq;
  size_t off;
  int n;
} rec_head_t;

typedef struct {
  rec_head_t *head;
  long count, cap, popped;
  int32_t *vals;
  size_t used, room;
} rec_list_t;

struct oui_top {
  rec_list_t list[OUI_REC_KINDS];
  int drop[OUI_REC_KINDS];
  long seq;
  oui_beat_t *beats;
  long n_beats, cap_beats, popped_beats;
  uint32_t next;        /* index of the next set */
  uint64_t cycle;       /* strobe cycle of the last set, auto mode */
  uint64_t cycle_735;   /* strobe cycle of packet sample 735 */
  uint64_t det_cycle;   /* strobe cycle of the detection set, auto mode */
  long p0;              /* full index of p0 of the running packet, -1 when none */
  int hdr_tag;
  int hdr_pkt;
  int hdr_pending;
  int hdr_ret[5];
  int timeout_armed;
  int arm_deferred;     /* arm from a header in the cycle of the next strobe */
  long hdr_acc[32];
  const oui_stream_t *plan; /* strobe plan, NULL for ten cycles a set */
  long plan_base;           /* stream set of model set 0 */
};

static void units_init(oui_rx_t *rx) {
  oui_sync_init(rx);
  oui_cfo_init(rx);
  oui_fft_init(rx);
  oui_ctl_init(rx);
  oui_chest_init(rx);
  oui_sqrd_init(rx);
  oui_trk_init(rx);
  oui_det_init(rx);
}

static void units_free(oui_rx_t *rx) {
  oui_det_free(rx);
  oui_trk_free(rx);
  oui_sqrd_free(rx);
  oui_chest_free(rx);
  oui_ctl_free(rx);
  oui_fft_free(rx);
  oui_cfo_free(rx);
  oui_sync_free(rx);
}

static void top_clear(struct oui_top *top) {
  for (int k = 0; k < OUI_REC_KINDS; k++) {
    free(top->list[k].head);
    free(top->list[k].vals);
  }
  free(top->beats);
  memset(top, 0, sizeof(*top));
  top->p0 = -1;
}

oui_rx_t *oui_rx_new(int max_streams, int bw40_en) {
  oui_rx_t *rx = calloc(1, sizeof(*rx));
  rx->max_streams = max_streams;
  rx->bw40_en = bw40_en;
  rx->top = calloc(1, sizeof(*rx->top));
  rx->top->p0 = -1;
  oui_cfg_default(&rx->cfg);
  rx->cfg.bw40 = bw40_en ? 1 : 0;
  rx->pkt = -1;
  units_init(rx);
  return rx;
}

void oui_rx_free(oui_rx_t *rx) {
  if (!rx) return;
  units_free(rx);
  top_clear(rx->top);
  free(rx->top);
  free(rx);
}

void oui_rx_reset(oui_rx_t *rx) {
  units_free(rx);
  top_clear(rx->top);
  oui_cfg_default(&rx->cfg);
  rx->cfg.bw40 = rx->bw40_en ? 1 : 0;
  rx->n = 0;
  rx->gain_lock = 0;
  rx->arm = 0;
  rx->pkt = -1;
  units_init(rx);
  if (rx->auto_stream) oui_rx_plan(rx, rx->auto_stream, 0);
}

void oui_rx_cfg(oui_rx_t *rx, const oui_cfg_t *cfg) { rx->cfg = *cfg; }

void oui_rx_auto(oui_rx_t *rx, const oui_stream_t *st) {
  rx->auto_stream = st;
  oui_rx_plan(rx, st, (long)rx->top->next);
}

/* Take the strobe gaps from the plan of st, where the next pushed set is its set n */
void oui_rx_plan(oui_rx_t *rx, const oui_stream_t *st, long n) {
  rx->top->plan = st;
  rx->top->plan_base = n - (long)rx->top->next;
}

int oui_rx_gap(const oui_rx_t *rx, uint32_t n) {
  const struct oui_top *top = rx->top;
  return top->plan ? oui_stream_gap(top->plan, (long)n + top->plan_base) : OUI_SMP_PERIOD;
}

/* Records */
void oui_rec_add(oui_rx_t *rx, int kind, int n, const int32_t *v) {
  if (kind < 0 || kind >= OUI_REC_KINDS || n < 0 || rx->top->drop[kind]) return;
  rec_list_t *l = &rx->top->list[kind];
  if (l->count == l->cap) {
    l->cap = l->cap ? 2 * l->cap : 256;
    l->head = realloc(l->head, sizeof(rec_head_t) * (size_t)l->cap);
  }
  if (l->used + (size_t)n > l->room) {
    while (l->used + (size_t)n > l->room) l->room = l->room ? 2 * l->room : 4096;
    l->vals = realloc(l->vals, sizeof(int32_t) * l->room);
  }
  rec_head_t *h = &l->head[l->count++];
  h->pkt = rx->pkt;
  h->smp = rx->n;
  h->seq = rx->top->seq++;
  h->off = l->used;
  h->n = n;
  if (n) memcpy(l->vals + l->used, v, sizeof(int32_t) * (size_t)n);
  l->used += (size_t)n;
}

void oui_rec_desc(int32_t v[OUI_DESC_VALS], const oui_desc_t *d) {
  v[0] = d->ctx.tag;
  v[1] = d->ctx.bw40;
  v[2] = d->ctx.gi_short;
  v[3] = d->ctx.smooth;
  v[4] = d->ctx.sigma2_floor;
  v[5] = d->ctx.llr_scale;
  v[6] = d->kind;
  v[7] = d->idx;
  v[8] = (int32_t)(d->win & 0xffffu);
  v[9] = d->slip;
  v[10] = d->nss_m1;
  v[11] = d->mod;
  v[12] = d->last;
  v[13] = d->qr_bank;
}

long oui_rx_num_recs(const oui_rx_t *rx, int kind) {
  if (kind < 0 || kind >= OUI_REC_KINDS) return 0;
  return rx->top->list[kind].count;
}

int oui_rx_rec(const oui_rx_t *rx, int kind, long i, oui_rec_t *rec) {
  if (kind < 0 || kind >= OUI_REC_KINDS) return -1;
  const rec_list_t *l = &rx->top->list[kind];
  if (i < 0 || i >= l->count) return -1;
  rec->kind = kind;
  rec->pkt = l->head[i].pkt;
  rec->smp = l->head[i].smp;
  rec->seq = l->head[i].seq;
  rec->n = l->head[i].n;
  rec->v = l->vals + l->head[i].off;
  return 0;
}

/* Popping releases a list once it is empty, so a long lockstep run stays small */
int oui_rx_pop_rec(oui_rx_t *rx, int kind, oui_rec_t *rec) {
  if (kind < 0 || kind >= OUI_REC_KINDS) return 0;
  rec_list_t *l = &rx->top->list[kind];
  if (l->popped > 0 && l->popped == l->count) l->popped = l->count = 0, l->used = 0;
  if (oui_rx_rec(rx, kind, l->popped, rec) != 0) return 0;
  l->popped++;
  return 1;
}

void oui_rx_keep(oui_rx_t *rx, int kind, int keep) {
  if (kind >= 0 && kind < OUI_REC_KINDS) rx->top->drop[kind] = !keep;
}

/* Beats, with the header collected for the scenario's decoder */
static void hdr_collect(oui_rx_t *rx, const oui_beat_t *b) {
  struct oui_top *top = rx->top;
  int sym = (int)((b->user >> 9) & 0xfff);
  int tone = (int)((b->user >> 2) & 0x7f);
  if (tone >= 64) tone -= 128;
  int llr = (int)(b->data & 0x3f);
  if (llr >= 32) llr -= 64;
  const oui_scn_t *scn = oui_stream_scn(rx->auto_stream);
  int bw40 = (rx->pkt >= 0) ? scn->pkt[rx->pkt].bw40 : rx->cfg.bw40;
  int ndata = oui_data_tones(bw40), d = -1;
  for (int i = 0; i < ndata; i++)
    if (oui_data_to_tone(bw40, i) == tone) d = i;
  if (d < 0) return;
  if (sym == 0 && d == 0) memset(top->hdr_acc, 0, sizeof(top->hdr_acc));
  int j = sym * ndata + d;
  top->hdr_acc[j % 32] += oui_pn(j) ? -llr : llr;
  if (sym != 1 || !b->last) return;

  /* decode, then play the planned outcome */
  uint32_t info = 0;
  for (int i = 0; i < 32; i++)
    if (top->hdr_acc[i] > 0) info |= 1u << i;
  int ok = oui_crc8(info & 0xffffffu) == (info >> 24);
  int nss = (int)(info & 3) + 1, mod = (int)((info >> 2) & 3), len = (int)((info >> 4) & 0xfff);
  int outcome = (rx->pkt >= 0) ? scn->pkt[rx->pkt].hdr_outcome : OUI_HDR_ACCEPT;
  if (outcome == OUI_HDR_INVALID) ok = 0;
  if (outcome == OUI_HDR_UNSUPPORTED) nss = rx->max_streams + 1;
  if (outcome == OUI_HDR_ZERO_LEN) len = 0;
  if (outcome == OUI_HDR_TIMEOUT) {
    top->timeout_armed = 1;
    return;
  }
  top->hdr_ret[0] = (int)((b->user >> 22) & 0xf);
  top->hdr_ret[1] = ok;
  top->hdr_ret[2] = nss;
  top->hdr_ret[3] = mod;
  top->hdr_ret[4] = len;
  top->hdr_pending = 1;
}

void oui_beat_add(oui_rx_t *rx, const oui_beat_t *beat) {
  struct oui_top *top = rx->top;
  if (top->n_beats == top->cap_beats) {
    top->cap_beats = top->cap_beats ? 2 * top->cap_beats : 4096;
    top->beats = realloc(top->beats, sizeof(oui_beat_t) * (size_t)top->cap_beats);
  }
  top->beats[top->n_beats++] = *beat;
  if (rx->auto_stream && ((beat->user >> 21) & 1)) hdr_collect(rx, beat);
}

long oui_rx_num_beats(const oui_rx_t *rx) { return rx->top->n_beats; }

const oui_beat_t *oui_rx_beat(const oui_rx_t *rx, long i) {
  if (i < 0 || i >= rx->top->n_beats) return NULL;
  return &rx->top->beats[i];
}

int oui_rx_pop_beat(oui_rx_t *rx, oui_beat_t *beat) {
  struct oui_top *top = rx->top;
  if (top->popped_beats > 0 && top->popped_beats == top->n_beats)
    top->popped_beats = top->n_beats = 0;
  if (top->popped_beats >= top->n_beats) return 0;
  *beat = top->beats[top->popped_beats++];
  return 1;
}

/* Header return from outside */
int oui_rx_hdr(oui_rx_t *rx, int tag, int ok, int nss, int mod, int len) {
  return oui_ctl_hdr(rx, tag, ok, nss, mod, len);
}

/* A header in the cycle of the next strobe: that set sees the header, a re-arm skips it */
int oui_rx_hdr_strobe(oui_rx_t *rx, int tag, int ok, int nss, int mod, int len) {
  int arm = rx->arm;
  rx->arm = 0;
  rx->hdr_strobe = 1;
  int result = oui_ctl_hdr(rx, tag, ok, nss, mod, len);
  rx->hdr_strobe = 0;
  if (rx->arm) rx->top->arm_deferred = 1;
  rx->arm = arm;
  return result;
}

void oui_rx_hdr_timeout(oui_rx_t *rx) { oui_ctl_hdr_timeout(rx); }

/* The caller reports o_det_valid after every register write that took effect before it */
int oui_rx_det_edge(oui_rx_t *rx, int det_smp) {
  uint32_t open_smp;

  if (!oui_ctl_ctx_open(rx, &open_smp)) return 0;
  if ((open_smp & 0xffffu) != ((uint32_t)det_smp & 0xffffu)) return -1;
  oui_ctl_ctx_copy(rx);
  return 1;
}

void oui_rx_timing(oui_rx_t *rx, uint32_t p0) {
  rx->top->p0 = (long)p0;
  rx->top->timeout_armed = 0;
  rx->top->hdr_pending = 0;
}

/* One accepted sample set */
void oui_rx_push(oui_rx_t *rx, const uint32_t word[OUI_NUM_ANT]) {
  struct oui_top *top = rx->top;
  uint32_t n = top->next;

  /* play the planned header or deadline */
  if (rx->auto_stream) {
    top->cycle += (uint64_t)oui_stream_gap(rx->auto_stream, (long)n);
    if (top->hdr_pending) {
      top->hdr_pending = 0;
      oui_ctl_hdr(rx, top->hdr_ret[0], top->hdr_ret[1], top->hdr_ret[2], top->hdr_ret[3],
                  top->hdr_ret[4]);
    }
    if (top->timeout_armed && top->cycle > top->cycle_735 + 160) {
      top->timeout_armed = 0;
      oui_ctl_hdr_timeout(rx);
    }
  }

  /* take an arm made before this set */
  rx->n = n;
  rx->arm_now = rx->arm;
  rx->arm = top->arm_deferred;
  top->arm_deferred = 0;
  oui_ctl_sample(rx);
  oui_cpx_t raw[OUI_NUM_ANT], rot[OUI_NUM_ANT];
  oui_unpack_set(word, raw);
  oui_sync_sample(rx, raw);
  oui_cfo_sample(rx, raw, rot);
  oui_sync_rot(rx, rot);
  oui_fft_sample(rx, rot);

  if (rx->auto_stream && top->p0 >= 0 && (long)n == top->p0 + 735) top->cycle_735 = top->cycle;

  /* Copy the context after the last set strobed by the cycle of o_det_valid, because the
     register writes planned for the next set land after that cycle. */
  uint32_t det_smp;
  if (rx->auto_stream && oui_ctl_ctx_open(rx, &det_smp)) {
    if (det_smp == n) top->det_cycle = top->cycle;
    if (top->cycle + (uint64_t)oui_stream_gap(rx->auto_stream, (long)n + 1) >
        top->det_cycle + DET_VALID_CYCLES)
      oui_ctl_ctx_copy(rx);
  }
  top->next = n + 1;
}

/* Whole run */
int oui_run(const oui_scn_t *scn, oui_run_t *run) {
  run->stream = oui_stream_build(scn);
  run->rx = NULL;
  if (!run->stream) return -1;
  run->rx = oui_rx_new(scn->max_streams, scn->bw40_en);
  oui_rx_auto(run->rx, run->stream);
  int n_cfg = oui_stream_num_cfg(run->stream), next = 0;
  long len = oui_stream_len(run->stream);
  for (long n = 0; n < len; n++) {
    long smp;
    oui_cfg_t cfg;
    while (next < n_cfg && oui_stream_cfg(run->stream, next, &smp, &cfg) == 0 && smp <= n) {
      oui_rx_cfg(run->rx, &cfg);
      next++;
    }
    uint32_t word[OUI_NUM_ANT];
    oui_stream_set(run->stream, n, word);
    oui_rx_push(run->rx, word);
  }
  return 0;
}

void oui_run_free(oui_run_t *run) {
  oui_rx_free(run->rx);
  oui_stream_free(run->stream);
  run->rx = NULL;
  run->stream = NULL;
}
