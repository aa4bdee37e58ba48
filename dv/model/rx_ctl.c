/* Ouidah-RX control model */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

static rx_plan_t plans[2];
static int plans_ready;

static long warnings;

void rx_model_warn(oui_rx_t *rx, const char *what) {
  warnings++;
  if (warnings <= 20) fprintf(stderr, "oui model warning at set %u: %s\n", rx->n, what);
}

long rx_model_warnings(void) { return warnings; }

/* Build both tone plans */
static void build_plan(rx_plan_t *plan, int bw40) {
  int half = (bw40 ? OUI_USED_40 : OUI_USED_20) / 2;
  int edge = bw40 ? 58 : 28;
  int inner = bw40 ? 2 : 1;

  memset(plan, 0, sizeof(*plan));
  plan->bw40 = bw40;

  for (int u = 0; u < 2 * half; u++) {
    int k = (u < half) ? u - edge : u - half + inner;
    int a = k < 0 ? -k : k;
    int pilot = bw40 ? (a == 11 || a == 25 || a == 53) : (a == 7 || a == 21);

    plan->tone[u] = k;
    plan->bin[u] = k < 0 ? k + OUI_FFT_N : k;
    if (pilot)
      plan->pilot_u[plan->n_pilots++] = u;
    else
      plan->data_u[plan->n_data++] = u;
  }
  plan->n_used = 2 * half;
}

const rx_plan_t *rx_plan(int bw40) {
  if (!plans_ready) {
    build_plan(&plans[0], 0);
    build_plan(&plans[1], 1);
    plans_ready = 1;
  }
  return &plans[bw40 ? 1 : 0];
}

int rx_n_ltf(int nss) { return nss <= 1 ? 1 : nss == 2 ? 2 : 4; }

int rx_n_ltf_log2(int nss) { return nss <= 1 ? 0 : nss == 2 ? 1 : 2; }

/* First window sample of a symbol in packet samples, slips not included */
long rx_win_offset(int kind, int idx, int n_ltf, int gi_short) {
  int gi = gi_short ? OUI_GI_SHORT : OUI_GI_LONG;

  switch (kind) {
    case OUI_SYM_LTF:
      return (long)OUI_LTF_LEN * idx - OUI_WIN_BACKOFF;
    case OUI_SYM_HDR:
      return OUI_HDR_START + (long)OUI_HDR_LEN * idx + OUI_GI_LONG - OUI_WIN_BACKOFF;
    case OUI_SYM_MTF:
      return OUI_MTF_START + (long)OUI_MTF_LEN * idx + OUI_GI_LONG - OUI_WIN_BACKOFF;
    default:
      return OUI_MTF_START + (long)OUI_MTF_LEN * n_ltf + (long)idx * (gi + OUI_FFT_N) + gi -
             OUI_WIN_BACKOFF;
  }
}

/* CRC-8, x^8 + x^2 + x + 1, zero start, bits fed from bit 0 up */
int rx_crc8(uint32_t bits, int n) {
  int crc = 0;

  for (int i = 0; i < n; i++) {
    int feedback = ((crc >> 7) & 1) ^ (int)((bits >> i) & 1);
    crc = (crc << 1) & 0xff;
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

uint32_t rx_hdr_info(int nss, int mod, int len) {
  uint32_t word =
      (uint32_t)((nss - 1) & 3) | (uint32_t)(mod & 3) << 2 | (uint32_t)(len & 0xfff) << 4;

  return word | (uint32_t)rx_crc8(word, 24) << 24;
}

int rx_hdr_coded_bit(uint32_t info, int j) { return (int)((info >> (j % 32)) & 1) ^ oui_pn(j); }

/* Soft-combine the repetitions of each information bit, then check the CRC */
int rx_hdr_decode(const int *llr, int n_bits, uint32_t *info) {
  long sum[32] = {0};
  uint32_t word = 0;

  for (int j = 0; j < n_bits; j++) sum[j % 32] += oui_pn(j) ? -llr[j] : llr[j];

  for (int i = 0; i < 32; i++)
    if (sum[i] > 0) word |= 1u << i;

  *info = word;
  return rx_crc8(word, 24) == (int)(word >> 24) && ((word >> 16) & 0xff) == 0;
}

/* Pack one beat as on o_llr_tdata and o_llr_tuser */
void rx_beat_pack(oui_beat_t *beat, int tag, int hdr, int sym, int tone, int stream,
                  const int llr[RX_LLR_PER_BEAT], int last) {
  beat->data = 0;
  for (int i = 0; i < RX_LLR_PER_BEAT; i++) beat->data |= (uint64_t)(llr[i] & 0x3f) << (6 * i);

  beat->user = (uint32_t)(tag & 0xf) << 22 | (uint32_t)(hdr & 1) << 21 |
               (uint32_t)(sym & 0xfff) << 9 | (uint32_t)(tone & 0x7f) << 2 |
               (uint32_t)(stream & 3);
  beat->last = last;
}

void rx_beat_unpack(const oui_beat_t *beat, int *tag, int *hdr, int *sym, int *tone,
                    int *stream, int llr[RX_LLR_PER_BEAT]) {
  int t = (int)((beat->user >> 2) & 0x7f);

  *tag = (int)((beat->user >> 22) & 0xf);
  *hdr = (int)((beat->user >> 21) & 1);
  *sym = (int)((beat->user >> 9) & 0xfff);
  *tone = t >= 64 ? t - 128 : t;
  *stream = (int)(beat->user & 3);
  for (int i = 0; i < RX_LLR_PER_BEAT; i++) {
    int v = (int)((beat->data >> (6 * i)) & 0x3f);
    llr[i] = v >= 32 ? v - 64 : v;
  }
}

/* Packet sequencer */

#define CTL_DESC_LEAD 8
#define CTL_LAST_OFFSET 131

/* cycles from a strobe to o_in_valid, to the flush start of its window and to o_train_valid */
#define CTL_IN_CYCLES 1
#define CTL_FLUSH_CYCLES (CTL_IN_CYCLES + 12 + 8)
#define CTL_TRAIN_CYCLES 2

enum { SEQ_IDLE, SEQ_DETECTED, SEQ_RUNNING };

struct oui_ctl_state {
  int next_tag;
  int next_bank;
  int state;
  oui_ctx_t ctx;
  uint32_t p0;
  int hdr_wait;
  int hdr_accepted;
  int nss;
  int mod;
  int len;
  int hdr_bank;
  int data_bank;
  int next_kind;
  int next_idx;
  int slips;
  int slip_held;
  int slip_value;
  int mtf_flushes;
  int train_sent;
  int train_lost;
  int fail_seen;
  int prev_gain_lock;
  int ctx_open;
  uint32_t det_smp;
};

/* End the running packet with a cause of the end table */
static void end_packet(oui_rx_t *rx, int cause) {
  struct oui_ctl_state *s = rx->ctl;
  int32_t v[2] = {s->ctx.tag, cause};

  oui_rec_add(rx, OUI_REC_PKT, 2, v);

  /* The gain lock falls in the cycle after o_arm, before any further set, so drop it now and
     leave the search to the set the arm reaches. */
  if (cause != OUI_PKT_FALSE_ALARM && cause != OUI_PKT_PREEMPTED) {
    rx->arm = 1;
    oui_sync_arm(rx);
  }
  s->state = SEQ_IDLE;
  s->ctx_open = 0;
  s->hdr_wait = 0;
  s->slip_held = 0;
}

/* Window start of the next symbol in packet samples, slips so far included */
static long next_window(const struct oui_ctl_state *s) {
  int n_ltf = rx_n_ltf(s->nss);

  return rx_win_offset(s->next_kind, s->next_idx, n_ltf, s->ctx.gi_short) +
         (s->next_kind == OUI_SYM_DATA ? s->slips : 0);
}

static void next_desc(oui_rx_t *rx, oui_desc_t *desc) {
  struct oui_ctl_state *s = rx->ctl;
  int data = s->next_kind == OUI_SYM_DATA;
  int slip = data && s->slip_held ? s->slip_value : 0;

  memset(desc, 0, sizeof(*desc));
  desc->ctx = s->ctx;
  desc->kind = s->next_kind;
  desc->idx = s->next_idx;
  desc->win = s->p0 + (uint32_t)(next_window(s) + slip);
  desc->slip = slip;
  desc->nss_m1 = data ? s->nss - 1 : 0;
  desc->mod = data ? s->mod : OUI_BPSK;
  desc->last = data && s->next_idx == s->len - 1;
  desc->qr_bank =
      (s->next_kind == OUI_SYM_LTF || s->next_kind == OUI_SYM_HDR) ? s->hdr_bank : s->data_bank;
}

/* Step to the symbol after the one just issued */
static void advance(struct oui_ctl_state *s) {
  s->next_idx++;
  if (s->next_kind == OUI_SYM_LTF && s->next_idx == 2) {
    s->next_kind = OUI_SYM_HDR;
    s->next_idx = 0;
  } else if (s->next_kind == OUI_SYM_HDR && s->next_idx == 2) {
    s->next_kind = OUI_SYM_MTF;
    s->next_idx = 0;
  }
}

/* Issue every descriptor whose issue sample has been accepted and whose condition holds */
static void issue_due(oui_rx_t *rx) {
  struct oui_ctl_state *s = rx->ctl;

  while (s->state == SEQ_RUNNING) {
    oui_desc_t desc;
    int32_t v[OUI_DESC_VALS];
    long issue;

    if (s->next_kind == OUI_SYM_MTF && s->hdr_accepted && s->next_idx == rx_n_ltf(s->nss)) {
      s->next_kind = OUI_SYM_DATA;
      s->next_idx = 0;
    }
    if (s->next_kind == OUI_SYM_DATA && s->next_idx >= s->len) return;
    if (!s->hdr_accepted && (s->next_kind == OUI_SYM_DATA ||
                             (s->next_kind == OUI_SYM_MTF && s->next_idx > 0)))
      return;

    issue = next_window(s) - CTL_DESC_LEAD;
    if ((int32_t)(rx->n - (s->p0 + (uint32_t)issue)) < 0) return;

    next_desc(rx, &desc);
    oui_rec_desc(v, &desc);
    oui_rec_add(rx, OUI_REC_DESC, OUI_DESC_VALS, v);
    oui_fft_desc(rx, &desc);

    if (desc.kind == OUI_SYM_HDR || desc.kind == OUI_SYM_DATA) {
      int32_t sym[4] = {desc.ctx.tag, desc.kind == OUI_SYM_HDR, desc.idx,
                        (int32_t)((desc.win + OUI_FFT_N - 1) & 0xffff)};

      oui_rec_add(rx, OUI_REC_SYM, 4, sym);
    }
    if (desc.kind == OUI_SYM_DATA && s->slip_held) {
      s->slips += desc.slip;
      s->slip_held = 0;
    }
    advance(s);
  }
}

/* Last data sample E of the running packet, once its header is known */
static uint32_t last_sample(const struct oui_ctl_state *s) {
  long w_last = rx_win_offset(OUI_SYM_DATA, s->len - 1, rx_n_ltf(s->nss), s->ctx.gi_short);

  return s->p0 + (uint32_t)(w_last + s->slips + CTL_LAST_OFFSET);
}

/* Check whether a restart ends the packet before an event due this many cycles after the
   strobe of the set being pushed */
static int restart_first(const oui_rx_t *rx, long event) {
  uint32_t n_e;
  long cycles = 0;

  if (!oui_sync_restart_set(rx, &n_e)) return 0;
  for (uint32_t n = rx->n + 1; (int32_t)(n_e - n) >= 0; n++) cycles += oui_rx_gap(rx, n);
  return cycles + CTL_IN_CYCLES < event;
}

/* Send the training-complete event once the header is in and the last MTF flush began */
static void train_if_ready(oui_rx_t *rx) {
  struct oui_ctl_state *s = rx->ctl;
  oui_train_t train;
  int32_t v[4];

  if (s->state != SEQ_RUNNING || s->train_sent || s->train_lost || !s->hdr_accepted ||
      s->mtf_flushes < rx_n_ltf(s->nss))
    return;

  /* A header in the strobe cycle of n_e puts the event one cycle after the restart */
  if (rx->hdr_strobe && restart_first(rx, oui_rx_gap(rx, rx->n + 1) + CTL_TRAIN_CYCLES)) {
    s->train_lost = 1;
    return;
  }

  s->data_bank = s->next_bank;
  s->next_bank ^= 1;
  train.tag = s->ctx.tag;
  train.n_ltf_log2 = rx_n_ltf_log2(s->nss);
  train.nss_m1 = s->nss - 1;
  train.qr_bank = s->data_bank;
  v[0] = train.tag;
  v[1] = train.n_ltf_log2;
  v[2] = train.nss_m1;
  v[3] = train.qr_bank;
  oui_rec_add(rx, OUI_REC_TRAIN, 4, v);
  oui_chest_train(rx, &train);
  s->train_sent = 1;
}

void oui_ctl_init(oui_rx_t *rx) {
  rx->ctl = calloc(1, sizeof(*rx->ctl));
  rx->arm = 0;
}

void oui_ctl_free(oui_rx_t *rx) {
  free(rx->ctl);
  rx->ctl = NULL;
}

void oui_ctl_sample(oui_rx_t *rx) {
  struct oui_ctl_state *s = rx->ctl;

  /* a gain-lock fall without a failure ends the packet as pre-empted */
  if (s->prev_gain_lock && !rx->gain_lock && s->state != SEQ_IDLE && !s->fail_seen)
    end_packet(rx, OUI_PKT_PREEMPTED);
  s->prev_gain_lock = rx->gain_lock;

  issue_due(rx);

  /* a restart on sample E wins, and oui_sync ends the packet as pre-empted */
  if (s->state == SEQ_RUNNING && s->hdr_accepted && s->next_kind == OUI_SYM_DATA &&
      s->next_idx >= s->len && rx->n == last_sample(s) && !oui_sync_restart_due(rx))
    end_packet(rx, OUI_PKT_OK);
}

void oui_ctl_detect(oui_rx_t *rx, const oui_sync_info_t *info) {
  struct oui_ctl_state *s = rx->ctl;

  (void)info;
  if (s->state != SEQ_IDLE) end_packet(rx, OUI_PKT_PREEMPTED);

  /* assign the tag now, and copy the context at o_det_valid */
  memset(&s->ctx, 0, sizeof(s->ctx));
  s->ctx.tag = s->next_tag;
  s->next_tag = (s->next_tag + 1) % RX_TAGS;
  s->ctx_open = 1;
  s->det_smp = rx->n;

  s->state = SEQ_DETECTED;
  s->hdr_wait = 0;
  s->hdr_accepted = 0;
  s->nss = 1;
  s->mod = OUI_BPSK;
  s->len = 0;
  s->next_kind = OUI_SYM_LTF;
  s->next_idx = 0;
  s->slips = 0;
  s->slip_held = 0;
  s->mtf_flushes = 0;
  s->train_sent = 0;
  s->train_lost = 0;
  s->fail_seen = 0;
  s->prev_gain_lock = 1;
}

int oui_ctl_ctx_open(const oui_rx_t *rx, uint32_t *det_smp) {
  if (det_smp) *det_smp = rx->ctl->det_smp;
  return rx->ctl->ctx_open;
}

/* Copy the packet context from the registers as they stand at o_det_valid */
void oui_ctl_ctx_copy(oui_rx_t *rx) {
  struct oui_ctl_state *s = rx->ctl;

  if (!s->ctx_open) return;
  s->ctx.bw40 = rx->cfg.bw40;
  s->ctx.gi_short = rx->cfg.gi_short;
  s->ctx.smooth = rx->cfg.smooth;
  s->ctx.sigma2_floor = rx->cfg.sigma2_floor;
  s->ctx.llr_scale = rx->cfg.llr_scale;
  s->ctx_open = 0;
}

void oui_ctl_timing(oui_rx_t *rx, const oui_sync_info_t *info) {
  struct oui_ctl_state *s = rx->ctl;

  if (s->state != SEQ_DETECTED) return;

  /* The caller reports o_det_valid long before fine timing, so a context still open here
     means the edge was never reported. Copy it so the packet can run, and warn. */
  if (s->ctx_open) {
    rx_model_warn(rx, "o_det_valid not reported before fine timing, context copied late");
    oui_ctl_ctx_copy(rx);
  }
  s->p0 = info->p0;
  s->state = SEQ_RUNNING;
  s->hdr_wait = 1;

  /* the header pass takes its bank when long symbol 0 is issued, which is at once */
  s->hdr_bank = s->next_bank;
  s->data_bank = s->next_bank ^ 1;
  s->next_bank ^= 1;
  issue_due(rx);
}

void oui_ctl_fine(oui_rx_t *rx, const oui_sync_info_t *info, int32_t fine_angle) {
  (void)info;
  oui_chest_fine(rx, fine_angle);
}

void oui_ctl_fail(oui_rx_t *rx, int cause) {
  struct oui_ctl_state *s = rx->ctl;

  (void)cause;
  if (s->state == SEQ_IDLE) return;
  s->fail_seen = 1;
  end_packet(rx, OUI_PKT_FALSE_ALARM);
}

/* A stronger packet pre-empts the running one */
void oui_ctl_restart(oui_rx_t *rx) {
  if (rx->ctl->state != SEQ_IDLE) end_packet(rx, OUI_PKT_PREEMPTED);
}

void oui_ctl_flush(oui_rx_t *rx, const oui_desc_t *desc) {
  struct oui_ctl_state *s = rx->ctl;

  if (s->state != SEQ_RUNNING || desc->ctx.tag != s->ctx.tag) return;
  if (desc->kind == OUI_SYM_MTF) s->mtf_flushes++;

  /* The flush starts 21 cycles after the strobe of the window's last set, so a restart on one
     of the next sets can end the packet first. A header accepted later only delays the event. */
  if (desc->kind == OUI_SYM_MTF && s->mtf_flushes == rx_n_ltf(s->nss) &&
      restart_first(rx, CTL_FLUSH_CYCLES + CTL_TRAIN_CYCLES))
    s->train_lost = 1;
  train_if_ready(rx);
}

void oui_ctl_drop(oui_rx_t *rx, const oui_desc_t *desc) {
  (void)rx;
  (void)desc;
}

/* Ignore a slip unless a packet is running and its header is accepted */
void oui_ctl_slip(oui_rx_t *rx, int slip) {
  struct oui_ctl_state *s = rx->ctl;

  if (s->state != SEQ_RUNNING || !s->hdr_accepted) return;
  s->slip_held = 1;
  s->slip_value = slip;
}

/* Header state of the running packet as oui_sync sees it on the set being processed */
int oui_ctl_hdr_accepted(const oui_rx_t *rx, int *streams) {
  const struct oui_ctl_state *s = rx->ctl;
  int accepted = s->state == SEQ_RUNNING && s->hdr_accepted;

  *streams = accepted ? s->nss - 1 : 0;
  return accepted;
}

int oui_ctl_hdr(oui_rx_t *rx, int tag, int ok, int nss, int mod, int len) {
  struct oui_ctl_state *s = rx->ctl;
  int result;
  int32_t v[6] = {tag, ok, nss, mod, len, 0};

  if (!s->hdr_wait || tag != s->ctx.tag)
    result = OUI_HDR_R_DISCARD;
  else if (!ok)
    result = OUI_HDR_R_INVALID;
  else if (nss < 1 || nss > rx->max_streams)
    result = OUI_HDR_R_UNSUPPORTED;
  else if (len == 0)
    result = OUI_HDR_R_INVALID;
  else
    result = OUI_HDR_R_ACCEPT;

  v[5] = result;
  oui_rec_add(rx, OUI_REC_HDR_RET, 6, v);
  if (result == OUI_HDR_R_DISCARD) return result;

  s->hdr_wait = 0;
  if (result == OUI_HDR_R_INVALID) end_packet(rx, OUI_PKT_HDR_INVALID);
  if (result == OUI_HDR_R_UNSUPPORTED) end_packet(rx, OUI_PKT_UNSUPPORTED);
  if (result != OUI_HDR_R_ACCEPT) return result;

  s->nss = nss;
  s->mod = mod;
  s->len = len;
  s->hdr_accepted = 1;
  train_if_ready(rx);
  issue_due(rx);
  return result;
}

void oui_ctl_hdr_timeout(oui_rx_t *rx) {
  struct oui_ctl_state *s = rx->ctl;
  int32_t v[6] = {s->ctx.tag, 0, 0, 0, 0, -1};

  if (!s->hdr_wait) return;
  oui_rec_add(rx, OUI_REC_HDR_RET, 6, v);
  end_packet(rx, OUI_PKT_HDR_TIMEOUT);
}

/* LLR beats from oui_det, in output order */
void rx_ctl_llr(oui_rx_t *rx, const oui_desc_t *desc, int tone, int stream,
                const int llr[RX_LLR_PER_BEAT], int last) {
  oui_beat_t beat;
  int32_t v[4];

  rx_beat_pack(&beat, desc->ctx.tag, desc->kind == OUI_SYM_HDR, desc->idx, tone, stream, llr,
               last);
  v[0] = (int32_t)(beat.data & 0xffffffffu);
  v[1] = (int32_t)(beat.data >> 32);
  v[2] = (int32_t)beat.user;
  v[3] = beat.last;
  oui_rec_add(rx, OUI_REC_LLR, 4, v);
  oui_beat_add(rx, &beat);
}
