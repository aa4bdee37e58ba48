/* DPI-C entry points of the reference model */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "oui_model.h"
#include "svdpi.h"

#define DELAY_SPREAD_NS 50.0

static oui_scn_t scn;
static int scn_ready;
static long pending_gap;
static long pending_overlap;
static int pending_delay_ns = -1;
static double pending_tx_gain_db[OUI_NUM_ANT];
static oui_stream_t *stream;
static int stream_failed;
static oui_rx_t *rx;
static int max_streams = 4, bw40_en = 1;
static int32_t *popped_vals;
static int popped_n;
static int have_popped;

static oui_scn_t *need_scn(void);

static void drop_stream(void) {
  oui_stream_free(stream);
  stream = NULL;
  stream_failed = 0;
}

/* Build the stream on first use */
static oui_stream_t *need_stream(void) {
  if (stream || stream_failed) return stream;
  need_scn();
  scn.tail = pending_gap;
  scn.max_streams = max_streams;
  scn.bw40_en = bw40_en;
  stream = oui_stream_build(&scn);
  if (!stream) {
    fprintf(stderr, "oui_dpi: stream build failed: %s\n", oui_model_error());
    stream_failed = 1;
  }
  return stream;
}

static void cfg_fill(oui_cfg_t *cfg, int enable, int bw40, int gi_short, int smooth, int det_thr,
                     int plateau_len, int sigma2_floor, int llr_scale, int restart_ratio,
                     int agc_settle, int loop_gain) {
  cfg->enable = enable;
  cfg->bw40 = bw40;
  cfg->gi_short = gi_short;
  cfg->smooth = smooth;
  cfg->det_thr = det_thr;
  cfg->plateau_len = plateau_len;
  cfg->sigma2_floor = sigma2_floor;
  cfg->llr_scale = llr_scale;
  cfg->restart_ratio = restart_ratio;
  cfg->agc_settle = agc_settle;
  cfg->loop_gain = loop_gain;
}

/* Scenario */
void oui_dpi_scn_reset(int seed) {
  drop_stream();
  oui_scn_default(&scn);
  scn.seed = (uint32_t)seed;
  scn.n_pkts = 0;
  scn.tail = 0;
  scn.agc_en = 0;
  pending_gap = 0;
  pending_overlap = 0;
  pending_delay_ns = -1;
  memset(pending_tx_gain_db, 0, sizeof(pending_tx_gain_db));
  scn_ready = 1;
}

/* Start from the defaults if the testbench set up without a reset */
static oui_scn_t *need_scn(void) {
  if (!scn_ready) oui_dpi_scn_reset(1);
  return &scn;
}

void oui_dpi_scn_noise(int level_x100) { need_scn()->noise_dbfs = level_x100 / 100.0; }

void oui_dpi_scn_gap(int n_smp) {
  need_scn();
  pending_gap += n_smp;
}

void oui_dpi_scn_agc(int enable, int target_x100) {
  need_scn();
  scn.agc_en = enable;
  scn.agc_target_dbfs = target_x100 / 100.0;
}

void oui_dpi_scn_strobe(int mode, int extra_max) {
  need_scn();
  scn.strobe_mode = mode;
  scn.strobe_extra_max = extra_max;
}

void oui_dpi_scn_overlap(int n_smp) {
  need_scn();
  pending_overlap = n_smp;
}

void oui_dpi_scn_delay_spread(int ns) {
  need_scn();
  pending_delay_ns = ns;
}

/* Scale one transmit antenna's channel column of the next packet by gain_x1000 / 1000 */
void oui_dpi_scn_tx_gain(int tx, int gain_x1000) {
  need_scn();
  if (tx >= 0 && tx < OUI_NUM_ANT && gain_x1000 > 0)
    pending_tx_gain_db[tx] = 20.0 * log10(gain_x1000 / 1000.0);
}

void oui_dpi_scn_hdr_plan(int pkt, int outcome) {
  if (pkt >= 0 && pkt < scn.n_pkts) scn.pkt[pkt].hdr_outcome = outcome;
}

void oui_dpi_scn_cfg(int enable, int bw40, int gi_short, int smooth, int det_thr, int plateau_len,
                     int sigma2_floor, int llr_scale, int restart_ratio, int agc_settle,
                     int loop_gain) {
  cfg_fill(&need_scn()->cfg, enable, bw40, gi_short, smooth, det_thr, plateau_len, sigma2_floor,
           llr_scale, restart_ratio, agc_settle, loop_gain);
}

int oui_dpi_scn_packet(int bw40, int gi_short, int nss, int modu, int len, int chan,
                       int chan_seed, int snr_x100, int level_x100, int cfo_hz, int cfo_ltf_hz,
                       int sfo_ppm_x100, int data_seed) {
  need_scn();
  if (stream || stream_failed || scn.n_pkts >= OUI_MAX_PKTS) return -1;
  oui_pkt_cfg_t *p = &scn.pkt[scn.n_pkts];
  oui_pkt_default(p);
  p->bw40 = bw40;
  p->gi_short = gi_short;
  p->nss = nss;
  p->mod = modu;
  p->len = len;
  p->snr_db = snr_x100 / 100.0;
  p->level_dbfs = level_x100 / 100.0;
  p->cfo_hz = cfo_hz;
  p->cfo_ltf_hz = cfo_ltf_hz;
  p->sfo_ppm = sfo_ppm_x100 / 100.0;
  p->chan_seed = (uint32_t)chan_seed;
  p->data_seed = (uint32_t)data_seed;
  p->gap = pending_gap;
  p->overlap = pending_overlap;
  p->delay_spread_ns = 0.0;

  /* channel codes: 0 identity, 1 flat Rayleigh, 2 multipath, 3 identical columns, 4 unitary */
  switch (chan) {
    case 0:
      p->profile = OUI_CHAN_IDENTITY;
      break;
    case 1:
      p->profile = OUI_CHAN_RAYLEIGH;
      break;
    case 2:
      p->profile = OUI_CHAN_RAYLEIGH;
      p->delay_spread_ns = DELAY_SPREAD_NS;
      break;
    case 3:
      p->profile = OUI_CHAN_SAME_COLS;
      p->delay_spread_ns = DELAY_SPREAD_NS;
      break;
    default:
      p->profile = OUI_CHAN_FLAT;
      break;
  }

  /* a delay spread set for this packet replaces the 50 ns of the multipath profiles */
  if (pending_delay_ns >= 0 && (chan == 2 || chan == 3)) p->delay_spread_ns = pending_delay_ns;
  memcpy(p->tx_gain_db, pending_tx_gain_db, sizeof(p->tx_gain_db));
  pending_gap = 0;
  pending_overlap = 0;
  pending_delay_ns = -1;
  memset(pending_tx_gain_db, 0, sizeof(pending_tx_gain_db));
  scn.n_pkts++;
  return (int)oui_scn_p0(&scn, scn.n_pkts - 1);
}

/* Stream */
int oui_dpi_scn_len(void) {
  oui_stream_t *st = need_stream();
  return st ? (int)oui_stream_len(st) : -1;
}

void oui_dpi_scn_sample(int n, svBitVecVal *smp) {
  uint32_t word[OUI_NUM_ANT] = {0};
  oui_stream_t *st = need_stream();
  if (st) oui_stream_set(st, n, word);
  memset(smp, 0, 3 * sizeof(svBitVecVal));
  for (int a = 0; a < OUI_NUM_ANT; a++)
    for (int b = 0; b < 24; b++)
      if ((word[a] >> b) & 1u) smp[(24 * a + b) / 32] |= 1u << ((24 * a + b) % 32);
}

int oui_dpi_scn_gap_cycles(int n) {
  oui_stream_t *st = need_stream();
  return st ? oui_stream_gap(st, n) : OUI_SMP_PERIOD;
}

int oui_dpi_scn_info(int pkt, int *hdr_bits) {
  if (pkt < 0 || pkt >= scn.n_pkts) return -1;
  *hdr_bits = (int)oui_hdr_info(scn.pkt[pkt].nss, scn.pkt[pkt].mod, scn.pkt[pkt].len);
  return 0;
}

int oui_dpi_scn_cfg_write(int i, int *smp, int *bw40, int *gi_short) {
  oui_stream_t *st = need_stream();
  long at;
  oui_cfg_t cfg;
  if (!st || oui_stream_cfg(st, i, &at, &cfg) != 0) return 0;
  *smp = (int)at;
  *bw40 = cfg.bw40;
  *gi_short = cfg.gi_short;
  return 1;
}

/* Receiver in lockstep */
void oui_dpi_rx_reset(int max_streams_in, int bw40_en_in) {
  max_streams = max_streams_in;
  bw40_en = bw40_en_in;
  oui_rx_free(rx);
  rx = oui_rx_new(max_streams, bw40_en);
  have_popped = 0;
}

static oui_rx_t *need_rx(void) {
  if (!rx) rx = oui_rx_new(max_streams, bw40_en);
  return rx;
}

void oui_dpi_rx_cfg(int enable, int bw40, int gi_short, int smooth, int det_thr, int plateau_len,
                    int sigma2_floor, int llr_scale, int restart_ratio, int agc_settle,
                    int loop_gain) {
  oui_cfg_t cfg;
  cfg_fill(&cfg, enable, bw40, gi_short, smooth, det_thr, plateau_len, sigma2_floor, llr_scale,
           restart_ratio, agc_settle, loop_gain);
  oui_rx_cfg(need_rx(), &cfg);
}

void oui_dpi_rx_push(int n, const svBitVecVal *smp) {
  uint32_t word[OUI_NUM_ANT] = {0};
  for (int a = 0; a < OUI_NUM_ANT; a++)
    for (int b = 0; b < 24; b++)
      if ((smp[(24 * a + b) / 32] >> ((24 * a + b) % 32)) & 1u) word[a] |= 1u << b;
  oui_rx_plan(need_rx(), need_stream(), n);
  oui_rx_push(rx, word);
}

int oui_dpi_rx_hdr(int tag, int ok, int nss, int modu, int len) {
  return oui_rx_hdr(need_rx(), tag, ok, nss, modu, len);
}

int oui_dpi_rx_hdr_strobe(int tag, int ok, int nss, int modu, int len) {
  return oui_rx_hdr_strobe(need_rx(), tag, ok, nss, modu, len);
}

void oui_dpi_rx_hdr_timeout(void) { oui_rx_hdr_timeout(need_rx()); }

int oui_dpi_rx_det_edge(int det_smp) { return oui_rx_det_edge(need_rx(), det_smp); }

int oui_dpi_rx_beat(svBitVecVal *data, svBitVecVal *user, svBit *last) {
  oui_beat_t beat;
  if (!oui_rx_pop_beat(need_rx(), &beat)) return 0;
  data[0] = (svBitVecVal)(beat.data & 0xffffffffu);
  data[1] = (svBitVecVal)((beat.data >> 32) & 0xfu);
  user[0] = beat.user & 0x3ffffffu;
  *last = (svBit)(beat.last ? 1 : 0);
  return 1;
}

/* Copy the values out, because the record store moves as the model runs on */
int oui_dpi_rx_rec(int kind, int *smp, int *n) {
  oui_rec_t rec;
  if (!oui_rx_pop_rec(need_rx(), kind, &rec)) return 0;
  popped_vals = realloc(popped_vals, sizeof(int32_t) * (size_t)(rec.n > 0 ? rec.n : 1));
  if (rec.n > 0) memcpy(popped_vals, rec.v, sizeof(int32_t) * (size_t)rec.n);
  popped_n = rec.n;
  have_popped = 1;
  *smp = (int)(rec.smp & 0xffffu);
  *n = rec.n;
  return 1;
}

void oui_dpi_rx_keep(int kind, int keep) { oui_rx_keep(need_rx(), kind, keep); }

int oui_dpi_rx_rec_val(int j) {
  if (!have_popped || j < 0 || j >= popped_n) return 0;
  return popped_vals[j];
}
