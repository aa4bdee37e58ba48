/* Ouidah-RX reference model */

#ifndef OUI_MODEL_H
#define OUI_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes and packet timing, as in oui_pkg.sv */
#define OUI_NUM_ANT 4
#define OUI_FFT_N 128
#define OUI_MAX_STREAMS 4
#define OUI_USED_40 114
#define OUI_USED_20 56
#define OUI_DATA_40 108
#define OUI_DATA_20 52
#define OUI_PILOTS_40 6
#define OUI_PILOTS_20 4
#define OUI_MAX_USED 114
#define OUI_MAX_DATA 108
#define OUI_MAX_PILOTS 6
#define OUI_SMP_W 12
#define OUI_TONE_W 16
#define OUI_NCO_W 24
#define OUI_ANGLE_W 16
#define OUI_LLR_W 6
#define OUI_LTF_LEN 128
#define OUI_HDR_START 256
#define OUI_HDR_LEN 160
#define OUI_MTF_START 576
#define OUI_MTF_LEN 160
#define OUI_TRAIN_START (OUI_MTF_START + OUI_MTF_LEN - 32) /* restart training span */
#define OUI_DOMINANT_RUN 32
#define OUI_GI_LONG 32
#define OUI_GI_SHORT 16
#define OUI_WIN_BACKOFF 4
#define OUI_FINE_CFO_LAND 264
#define OUI_SMP_PERIOD 10
#define OUI_MAX_PKTS 64
#define OUI_MAX_LEN 4095
#define OUI_REC_MAX_VALS 64

/* Modulation, symbol kind and channel profile */
enum oui_mod { OUI_BPSK = 0, OUI_QPSK = 1, OUI_QAM16 = 2, OUI_QAM64 = 3 };

enum oui_sym_kind { OUI_SYM_LTF = 0, OUI_SYM_HDR = 1, OUI_SYM_MTF = 2, OUI_SYM_DATA = 3 };

enum oui_profile {
  OUI_CHAN_FLAT = 0,      /* fixed unitary 4x4 matrix, no multipath */
  OUI_CHAN_RAYLEIGH = 1,  /* exponential power-delay profile per antenna pair */
  OUI_CHAN_SAME_COLS = 2, /* Rayleigh, every transmit antenna sees antenna 0's channel */
  OUI_CHAN_IDENTITY = 3   /* transmit antenna s to receive antenna s only */
};

/* What the external decoder does with the header of a packet */
enum oui_hdr_outcome {
  OUI_HDR_ACCEPT = 0,      /* true header, i_hdr_ok high */
  OUI_HDR_INVALID = 1,     /* i_hdr_ok low */
  OUI_HDR_UNSUPPORTED = 2, /* stream count out of range for the build */
  OUI_HDR_ZERO_LEN = 3,    /* length zero */
  OUI_HDR_TIMEOUT = 4      /* no return */
};

enum oui_strobe { OUI_STROBE_EVEN = 0, OUI_STROBE_RANDOM = 1 };

/* Register configuration, fields as cfg_t */
typedef struct {
  int enable;
  int bw40;
  int gi_short;
  int smooth;
  int det_thr;
  int plateau_len;
  int sigma2_floor;
  int llr_scale;
  int restart_ratio;
  int agc_settle;
  int loop_gain;
} oui_cfg_t;

/* One packet of a scenario */
typedef struct {
  int bw40;
  int gi_short;
  int nss;                 /* 1 to 4 */
  int mod;                 /* enum oui_mod */
  int len;                 /* data symbols, 1 to 4095 */
  double snr_db;           /* per receive antenna, long-training power over noise power */
  double level_dbfs;       /* long-training power per receive antenna at unity AGC gain */
  double cfo_hz;
  double cfo_ltf_hz;       /* extra CFO step from packet sample -64 on */
  double sfo_ppm;
  int profile;             /* enum oui_profile */
  double delay_spread_ns;  /* rms delay spread of the exponential profile */
  uint32_t chan_seed;
  uint32_t data_seed;      /* payload bits */
  long gap;                /* idle sets before the first STF sample */
  long overlap;            /* if > 0, the STF starts this many sets after the previous STF */
  int hdr_outcome;         /* enum oui_hdr_outcome, what the decoder will do */
  double tx_gain_db[OUI_NUM_ANT]; /* gain of each transmit antenna's channel column, 0 keeps it */
  int rx_norm;             /* 1 scales this channel draw so that the long training arrives at level_dbfs */
} oui_pkt_cfg_t;

/* A scenario: the whole sample stream from reset */
typedef struct {
  uint32_t seed;           /* idle noise, strobe spacing */
  oui_cfg_t cfg;           /* configuration, bw40 and gi_short follow each packet */
  int max_streams;         /* build parameters */
  int bw40_en;
  int n_pkts;
  oui_pkt_cfg_t pkt[OUI_MAX_PKTS];
  long tail;               /* idle sets after the last packet */
  double noise_dbfs;       /* noise power per antenna at unity AGC gain */
  int agc_en;              /* 0 keeps unity gain */
  double agc_target_dbfs;  /* power per antenna the AGC aims at */
  int strobe_mode;         /* enum oui_strobe */
  int strobe_extra_max;    /* extra cycles per strobe, drawn uniformly in 0..max */
} oui_scn_t;

/* Fixed-point complex value */
typedef struct {
  int32_t re;
  int32_t im;
} oui_cpx_t;

/* Per-packet context captured at detection, fields as pkt_ctx_t */
typedef struct {
  int tag;
  int bw40;
  int gi_short;
  int smooth;
  int sigma2_floor;
  int llr_scale;
} oui_ctx_t;

/* Symbol descriptor, fields as sym_desc_t */
typedef struct {
  oui_ctx_t ctx;
  int kind;      /* enum oui_sym_kind */
  int idx;       /* symbol index within its kind */
  uint32_t win;  /* first window sample, full accepted-set index (the RTL keeps 16 bits) */
  int slip;      /* -1, 0, +1 */
  int nss_m1;
  int mod;
  int last;
  int qr_bank;
} oui_desc_t;

/* Training complete, fields as train_done_t */
typedef struct {
  int tag;
  int n_ltf_log2;
  int nss_m1;
  int qr_bank;
} oui_train_t;

/* Sync results, fields as sync_info_t */
typedef struct {
  uint32_t p0;       /* full accepted-set index of packet sample 0 (the RTL keeps 16 bits) */
  uint32_t power;
  int32_t coarse_freq;
  int32_t fine_freq;
} oui_sync_info_t;

/* FFT output of one symbol: 128 tone beats in output order, the handover to the back end */
typedef struct {
  int bin;
  int first;
  int last;
  oui_cpx_t x[OUI_NUM_ANT];
} oui_tone_beat_t;

typedef struct {
  oui_desc_t desc;
  int expo;
  uint32_t last_smp;                      /* accepted-set index of the last window sample */
  oui_tone_beat_t beat[OUI_FFT_N];        /* output order */
  oui_cpx_t tone[OUI_FFT_N][OUI_NUM_ANT]; /* the same words indexed by bin */
} oui_sym_t;

/* LLR beat at o_llr_* */
typedef struct {
  uint64_t data; /* 36 bits */
  uint32_t user; /* 26 bits, llr_user_t */
  int last;
} oui_beat_t;

/*
 * Records. Every record has a kind, the accepted-set index at which the model made it (smp),
 * the scenario packet it belongs to (pkt, -1 when unknown), its order among all records (seq)
 * and signed values laid out as below. The testbench matches the k-th event on a net of
 * oui_rx.sv with the k-th record of the same kind. Set indices in values are 16 bits.
 *
 * kind        net                             values
 * DET         o_det_valid                     o_info after the event (p0, power, coarse_freq,
 * TIM         o_tim_valid                     fine_freq), fine_angle, then: DET n_d,
 * COARSE      o_nco_load of the coarse CFO    TIM n_x, COARSE the load sample m_c,
 * FINE        o_fine_valid                    FINE the load sample p0 + 264,
 * FAIL        o_fail_valid                    FAIL 0 for no peak, 1 for a late detection,
 * RESTART     o_restart_valid                 RESTART n_e
 * NCO_CLEAR   o_nco_clear                     the sample it goes with
 * GAIN        o_gain_lock                     new level, made at the first set it applies to
 * DESC        o_desc transfer                 OUI_DESC_VALS descriptor fields
 * FLUSH       o_flush_valid                   descriptor fields
 * TONE        o_tone_valid                    bin, first, last, expo, re and im of antennas
 *                                             0 to 3, descriptor fields
 * TB_SYM      o_tb_sym_valid rise             expo, descriptor fields
 * TRAIN       o_train_valid                   tag, n_ltf_log2, nss_m1, qr_bank
 * SYM         header or data descriptor       tag, hdr, idx, last window sample
 * HDR_RET     header transfer or deadline     tag, ok, nss, mod, len, result (enum
 *                                             oui_hdr_result, -1 for a timeout)
 * PKT         packet end                      tag, cause (enum oui_pkt_cause)
 * H_PASS      o_pass_valid                    tag, n_ltf_log2, nss_m1, qr_bank, mtf, expo
 * PIL         o_pil_valid                     mtf, tag, pilot, expo, h[col][ant] re and im
 * SIGMA2      o_sigma2_valid                  sigma2, its exponent, the floor
 * QR          QR store write                  as rx_sqrd.c writes it
 * CORR        o_corr_valid                    tag, kind, idx, phase, slope
 * TRIM        o_trim_valid                    trim_freq, trim_idx
 * SLIP        o_slip_valid                    slip
 * LLR         o_llr_valid into the buffer     data bits 31:0, data bits 35:32, user, last
 * ROT         o_rot_valid of oui_cfo          o_rot_idx, then re and im of antennas 0 to 3
 * USER0..3    none, model-only values         as the back-end files state
 */
enum oui_rec_kind {
  OUI_REC_DET = 0,
  OUI_REC_TIM,
  OUI_REC_COARSE,
  OUI_REC_FINE,
  OUI_REC_FAIL,
  OUI_REC_NCO_CLEAR,
  OUI_REC_DESC,
  OUI_REC_TONE,
  OUI_REC_FLUSH,
  OUI_REC_TB_SYM,
  OUI_REC_TRAIN,
  OUI_REC_TRIM,
  OUI_REC_SLIP,
  OUI_REC_CORR,
  OUI_REC_H_PASS,
  OUI_REC_SIGMA2,
  OUI_REC_PIL,
  OUI_REC_QR,
  OUI_REC_LLR,
  OUI_REC_HDR_RET,
  OUI_REC_GAIN,
  OUI_REC_SYM,
  OUI_REC_PKT,
  OUI_REC_ROT,
  OUI_REC_RESTART,
  OUI_REC_USER0, /* free for the back end, documented where used */
  OUI_REC_USER1,
  OUI_REC_USER2,
  OUI_REC_USER3,
  OUI_REC_KINDS
};

enum oui_pkt_cause { OUI_PKT_OK = 0, OUI_PKT_FALSE_ALARM, OUI_PKT_PREEMPTED, OUI_PKT_HDR_INVALID,
                     OUI_PKT_UNSUPPORTED, OUI_PKT_HDR_TIMEOUT };

/* Descriptor field order in records */
#define OUI_DESC_VALS 14 /* tag bw40 gi_short smooth sigma2_floor llr_scale kind idx win(16)
                            slip nss_m1 mod last qr_bank */

/* Register reset values, and a scenario of one 40 MHz 4-stream 64-QAM packet at 30 dB */
void oui_cfg_default(oui_cfg_t *cfg);
void oui_pkt_default(oui_pkt_cfg_t *pkt);
void oui_scn_default(oui_scn_t *scn);

/*
 * Sample stream. Building it runs transmitter, channel, AGC and ADC, with a receiver model of
 * its own that drives the AGC's gain freeze and plays each packet's header outcome.
 */
typedef struct oui_stream oui_stream_t;

typedef struct {
  long stf_smp;        /* set index of the first STF sample, before the channel delay */
  long p0_smp;         /* set index of packet sample 0, before the channel delay */
  long end_smp;        /* set index after the last data sample */
  int n_bits;          /* payload bits per stream and symbol */
  const uint8_t *bits; /* [sym][stream][bit], len x nss x n_bits */
  uint32_t hdr_info;   /* the 32 header information bits */
  double agc_gain_db;  /* AGC gain when the packet's gain lock rose, 0 if it never did */
} oui_truth_t;

oui_stream_t *oui_stream_build(const oui_scn_t *scn); /* NULL on a bad scenario */
long oui_scn_p0(const oui_scn_t *scn, int pkt);       /* set index of packet sample 0 */
void oui_stream_free(oui_stream_t *st);
const char *oui_model_error(void);
long oui_stream_len(const oui_stream_t *st);
void oui_stream_set(const oui_stream_t *st, long n, uint32_t word[OUI_NUM_ANT]);
int oui_stream_gap(const oui_stream_t *st, long n); /* cycles from the previous strobe */
int oui_stream_truth(const oui_stream_t *st, int pkt, oui_truth_t *truth);

/* Register writes the generator made, in order; the testbench makes the same before set smp */
int oui_stream_num_cfg(const oui_stream_t *st);
int oui_stream_cfg(const oui_stream_t *st, int i, long *smp, oui_cfg_t *cfg);
const oui_scn_t *oui_stream_scn(const oui_stream_t *st);
int oui_stream_pkt_at(const oui_stream_t *st, long n); /* packet whose STF began last by set n */

/*
 * Receiver model, run sample by sample. The testbench pushes every accepted set, writes the
 * configuration when it writes the registers, and reports header transfers and deadlines,
 * so the model sees them at the same sample as the RTL. It also reports the cycle of
 * o_det_valid, 21 cycles after the strobe of the detection set det_smp (16 bits are
 * compared), after every register write that took effect before that cycle and before any
 * that takes effect in it. The packet context is copied from the configuration then, and
 * oui_rx_det_edge returns 1, or 0 when no context awaits the edge, or -1 when the awaiting
 * detection was on another set. With a stream from oui_rx_auto the model finds that cycle
 * from the strobe plan itself. Records and beats are kept and can
 * be read by index or popped in order, but not both: a pop frees a list once it has been
 * read to the end. The values of a record are valid until the next record of its kind is
 * made.
 *
 * A training-complete event can race a restart by a few cycles, and the model settles it
 * from the strobe gaps of the sets ahead. Call oui_rx_plan before a push to name the stream
 * set being pushed. oui_rx_auto does this for you, and without a plan every gap is ten cycles.
 */
typedef struct oui_rx oui_rx_t;

typedef struct {
  int kind;
  int pkt;          /* scenario packet when known, else -1 */
  uint32_t smp;     /* accepted-set index when the record was made */
  long seq;         /* order of the record among all kinds */
  int n;
  const int32_t *v;
} oui_rec_t;

oui_rx_t *oui_rx_new(int max_streams, int bw40_en);
void oui_rx_free(oui_rx_t *rx);
void oui_rx_reset(oui_rx_t *rx);
void oui_rx_cfg(oui_rx_t *rx, const oui_cfg_t *cfg);
void oui_rx_push(oui_rx_t *rx, const uint32_t word[OUI_NUM_ANT]);
int oui_rx_hdr(oui_rx_t *rx, int tag, int ok, int nss, int mod, int len); /* outcome, below */
int oui_rx_hdr_strobe(oui_rx_t *rx, int tag, int ok, int nss, int mod, int len);
void oui_rx_hdr_timeout(oui_rx_t *rx);
void oui_rx_auto(oui_rx_t *rx, const oui_stream_t *st); /* play headers from the scenario */
void oui_rx_plan(oui_rx_t *rx, const oui_stream_t *st, long n); /* next push is set n of st */
int oui_rx_gap(const oui_rx_t *rx, uint32_t n); /* cycles from the strobe of set n - 1 to n */
int oui_rx_det_edge(oui_rx_t *rx, int det_smp); /* o_det_valid of set det_smp, result below */

enum oui_hdr_result { OUI_HDR_R_ACCEPT = 0, OUI_HDR_R_INVALID, OUI_HDR_R_UNSUPPORTED,
                      OUI_HDR_R_DISCARD };

long oui_rx_num_beats(const oui_rx_t *rx);
const oui_beat_t *oui_rx_beat(const oui_rx_t *rx, long i);
int oui_rx_pop_beat(oui_rx_t *rx, oui_beat_t *beat);
long oui_rx_num_recs(const oui_rx_t *rx, int kind);
int oui_rx_rec(const oui_rx_t *rx, int kind, long i, oui_rec_t *rec);
int oui_rx_pop_rec(oui_rx_t *rx, int kind, oui_rec_t *rec);
void oui_rx_keep(oui_rx_t *rx, int kind, int keep); /* 0 stops recording a kind until reset */

/* Whole run: build the stream and run a receiver on it with headers from the scenario */
typedef struct {
  oui_stream_t *stream;
  oui_rx_t *rx;
} oui_run_t;

int oui_run(const oui_scn_t *scn, oui_run_t *run);
void oui_run_free(oui_run_t *run);

/*
 * Receiver state passed from unit to unit. Each unit keeps its own state behind its pointer,
 * and the calls below follow the nets of oui_rx.sv. Per accepted set the order is ctl, sync,
 * cfo, sync again with the derotated set, fft. A symbol that leaves the FFT goes to chest,
 * trk and, when the tone buffer takes it, det, before the next set.
 */
struct oui_sync_state;
struct oui_cfo_state;
struct oui_fft_state;
struct oui_ctl_state;
struct oui_chest_state;
struct oui_sqrd_state;
struct oui_trk_state;
struct oui_det_state;
struct oui_top;

struct oui_rx {
  int max_streams;
  int bw40_en;
  oui_cfg_t cfg;          /* live registers */
  uint32_t n;             /* accepted-set index being processed */
  int gain_lock;          /* o_gain_lock after set n */
  int arm;                /* i_arm from oui_ctl, reaches the next set (see oui_rx_push) */
  int arm_now;            /* i_arm that reaches set n */
  int hdr_strobe;         /* the header call is in the strobe cycle of set n + 1 */
  int pkt;                /* scenario packet being received, -1 when unknown */
  const oui_stream_t *auto_stream;

  struct oui_sync_state *sync;
  struct oui_cfo_state *cfo;
  struct oui_fft_state *fft;
  struct oui_ctl_state *ctl;
  struct oui_chest_state *chest;
  struct oui_sqrd_state *sqrd;
  struct oui_trk_state *trk;
  struct oui_det_state *det;
  struct oui_top *top;    /* records, beats, header play */
};

/* Records and beats from the units */
void oui_rec_add(oui_rx_t *rx, int kind, int n, const int32_t *v);
void oui_rec_desc(int32_t v[OUI_DESC_VALS], const oui_desc_t *desc);
void oui_beat_add(oui_rx_t *rx, const oui_beat_t *beat);
void oui_rx_timing(oui_rx_t *rx, uint32_t p0); /* full index of p0, from oui_sync */

/* oui_sync */
void oui_sync_init(oui_rx_t *rx);
void oui_sync_free(oui_rx_t *rx);
void oui_sync_sample(oui_rx_t *rx, const oui_cpx_t raw[OUI_NUM_ANT]);
void oui_sync_rot(oui_rx_t *rx, const oui_cpx_t rot[OUI_NUM_ANT]);
int oui_sync_restart_due(const oui_rx_t *rx); /* the restart lands on the set being pushed */
int oui_sync_restart_set(const oui_rx_t *rx, uint32_t *n_e); /* a restart awaits set n_e */
void oui_sync_arm(oui_rx_t *rx);               /* gain lock falls at once, search at the next set */

/* oui_cfo */
void oui_cfo_init(oui_rx_t *rx);
void oui_cfo_free(oui_rx_t *rx);
void oui_cfo_clear(oui_rx_t *rx, uint32_t smp);
void oui_cfo_load(oui_rx_t *rx, int32_t freq, int fine, uint32_t smp); /* fine: o_nco_fine */
void oui_cfo_trim(oui_rx_t *rx, int32_t freq, uint32_t smp);
void oui_cfo_sample(oui_rx_t *rx, const oui_cpx_t raw[OUI_NUM_ANT], oui_cpx_t rot[OUI_NUM_ANT]);

/* oui_fft with the tone buffer */
void oui_fft_init(oui_rx_t *rx);
void oui_fft_free(oui_rx_t *rx);
void oui_fft_desc(oui_rx_t *rx, const oui_desc_t *desc);
void oui_fft_abort(oui_rx_t *rx, int tag); /* drop descriptors whose window has not begun */
void oui_fft_sample(oui_rx_t *rx, const oui_cpx_t rot[OUI_NUM_ANT]);
long oui_fft_errors(const oui_rx_t *rx); /* window or width rule broken */
int oui_fft_transform(const oui_cpx_t *x, int stride, int64_t out[OUI_FFT_N][2], long *errors);
int oui_fft_expo(const oui_cpx_t (*x)[OUI_NUM_ANT]);
int32_t oui_fft_tone(int64_t value, int expo);

/* oui_ctl */
void oui_ctl_init(oui_rx_t *rx);
void oui_ctl_free(oui_rx_t *rx);
void oui_ctl_sample(oui_rx_t *rx);
void oui_ctl_detect(oui_rx_t *rx, const oui_sync_info_t *info);
void oui_ctl_timing(oui_rx_t *rx, const oui_sync_info_t *info);
void oui_ctl_fine(oui_rx_t *rx, const oui_sync_info_t *info, int32_t fine_angle);
void oui_ctl_fail(oui_rx_t *rx, int cause);
void oui_ctl_restart(oui_rx_t *rx);
void oui_ctl_flush(oui_rx_t *rx, const oui_desc_t *desc);
void oui_ctl_drop(oui_rx_t *rx, const oui_desc_t *desc);
void oui_ctl_slip(oui_rx_t *rx, int slip);
int oui_ctl_hdr(oui_rx_t *rx, int tag, int ok, int nss, int mod, int len);
void oui_ctl_hdr_timeout(oui_rx_t *rx);
int oui_ctl_hdr_accepted(const oui_rx_t *rx, int *streams); /* streams is Nss - 1 */
int oui_ctl_ctx_open(const oui_rx_t *rx, uint32_t *det_smp); /* context awaits o_det_valid */
void oui_ctl_ctx_copy(oui_rx_t *rx);

/* oui_chest and oui_sqrd */
void oui_chest_init(oui_rx_t *rx);
void oui_chest_free(oui_rx_t *rx);
void oui_chest_fine(oui_rx_t *rx, int32_t fine_angle);
void oui_chest_symbol(oui_rx_t *rx, const oui_sym_t *sym);
void oui_chest_train(oui_rx_t *rx, const oui_train_t *train);
void oui_sqrd_init(oui_rx_t *rx);
void oui_sqrd_free(oui_rx_t *rx);

/* oui_trk and oui_det */
void oui_trk_init(oui_rx_t *rx);
void oui_trk_free(oui_rx_t *rx);
void oui_trk_symbol(oui_rx_t *rx, const oui_sym_t *sym);
void oui_det_init(oui_rx_t *rx);
void oui_det_free(oui_rx_t *rx);
void oui_det_symbol(oui_rx_t *rx, const oui_sym_t *sym);

/* Transmitter, double precision, sample 0 is packet sample -384 */
typedef struct {
  double re;
  double im;
} oui_dcpx_t;

typedef struct {
  oui_pkt_cfg_t cfg;
  long n_smp;                 /* STF to the last data sample */
  oui_dcpx_t *x[OUI_NUM_ANT]; /* per transmit antenna, total power 1 from the LTF on */
  int n_bits;                 /* payload bits per stream and symbol */
  uint8_t *bits;              /* [sym][stream][bit] */
  uint32_t hdr_info;
} oui_tx_t;

int oui_tx_build(oui_tx_t *tx, const oui_pkt_cfg_t *pkt);
void oui_tx_free(oui_tx_t *tx);
void oui_tx_map(int mod, const uint8_t *bits, double *re, double *im);
uint32_t oui_hdr_info(int nss, int mod, int len);

/* Random numbers for transmitter and channel */
typedef struct {
  uint64_t s[4];
} oui_rng_t;

void oui_rng_seed(oui_rng_t *rng, uint64_t seed);
uint64_t oui_rng_next(oui_rng_t *rng);
double oui_rng_uniform(oui_rng_t *rng);  /* [0, 1) */
void oui_rng_gauss(oui_rng_t *rng, double *re, double *im); /* complex, unit power */

/* Tables shared by transmitter and receiver */
int oui_pn(int n);                       /* c[n mod 127] */
int oui_used_tones(int bw40);
int oui_data_tones(int bw40);
int oui_pilot_tones(int bw40);
int oui_used_to_tone(int bw40, int u);
int oui_data_to_tone(int bw40, int d);
int oui_pilot_to_tone(int bw40, int m);
int oui_tone_to_bin(int k);
int oui_is_pilot(int bw40, int k);
int oui_cover(int stream, int sym);      /* P[stream][sym] */
int oui_ltf(int u);                      /* L[u] */
int oui_pilot(int stream, int m, int n); /* psi[stream][m] pol[n] */
int oui_bits_per_tone(int mod);
int oui_n_ltf(int nss);
int oui_bit_reverse7(int x);
uint8_t oui_crc8(uint32_t bits24);

/* Shared arithmetic of oui_sync and oui_cfo: vectoring CORDIC and quarter-wave sine table */
int32_t oui_cordic(int64_t re, int64_t im, int in_w, int angle_w, int iter, int64_t *mag);
int32_t oui_cordic_vec(int64_t re, int64_t im, int in_w, int angle_w, int iter);
void oui_sincos(uint32_t phase, int phase_w, int out_w, int32_t *cs, int32_t *sn);

/* Fixed-point helpers. House rounding adds 2^(s-1), then shifts right arithmetically by s */
int64_t oui_round_shift(int64_t x, int s);
int64_t oui_sat(int64_t x, int bits);
uint32_t oui_pack_smp(const oui_cpx_t x[OUI_NUM_ANT], int a);
void oui_unpack_set(const uint32_t word[OUI_NUM_ANT], oui_cpx_t x[OUI_NUM_ANT]);

/*
 * DPI-C entry points, in oui_dpi.c, imported by dv/tb/oui_dpi_pkg.sv. One scenario and one
 * receiver exist at a time. Every argument is a 2-state int or bit vector.
 *
 * Scenario (the stream is built by the first of scn_len, scn_sample, scn_gap_cycles and
 * scn_cfg_write, after which scn_packet returns -1). Without scn_reset the first call starts
 * from seed 1. The defaults are noise at -45 dBFS, the AGC off and strobes every ten cycles.
 *   void oui_dpi_scn_reset(int seed)
 *   void oui_dpi_scn_noise(int level_x100)          noise dBFS before the first packet
 *   void oui_dpi_scn_gap(int n_smp)                 idle sets before the next packet or at the end
 *   void oui_dpi_scn_agc(int enable, int target_x100)
 *   void oui_dpi_scn_strobe(int mode, int extra_max)
 *   void oui_dpi_scn_overlap(int n_smp)             next STF starts n_smp sets after the last STF
 *   void oui_dpi_scn_delay_spread(int ns)           rms delay spread of the next packet, chan 2 and 3
 *   void oui_dpi_scn_hdr_plan(int pkt, int outcome) enum oui_hdr_outcome
 *   void oui_dpi_scn_cfg(11 x int)                  oui_cfg_t order, for the generator's receiver
 *   int  oui_dpi_scn_packet(bw40, gi_short, nss, modu, len, chan, chan_seed, snr_x100,
 *                           level_x100, cfo_hz, cfo_ltf_hz, sfo_ppm_x100, data_seed)
 *        returns the set index of packet sample 0; chan 0 identity, 1 flat Rayleigh,
 *        2 Rayleigh with 50 ns delay spread, 3 identical columns, 4 unitary
 *   int  oui_dpi_scn_len()
 *   void oui_dpi_scn_sample(int n, output bit [95:0] smp)   antenna a in bits 24a+23:24a
 *   int  oui_dpi_scn_gap_cycles(int n)              cycles from the previous strobe
 *   int  oui_dpi_scn_info(int pkt, output int hdr_bits)
 *   int  oui_dpi_scn_cfg_write(int i, output int smp, output int bw40, output int gi_short)
 *
 * Receiver in lockstep:
 *   void oui_dpi_rx_reset(int max_streams, int bw40_en)
 *   void oui_dpi_rx_cfg(11 x int)
 *   void oui_dpi_rx_push(int n, input bit [95:0] smp)   set n of the stream
 *   int  oui_dpi_rx_hdr(int tag, int ok, int nss, int modu, int len)   enum oui_hdr_result
 *   int  oui_dpi_rx_hdr_strobe(int tag, int ok, int nss, int modu, int len)
 *        the same for a transfer in the cycle of the next pushed set's strobe: that set sees
 *        the header, and a re-arm reaches the set after it
 *   void oui_dpi_rx_hdr_timeout()
 *   int  oui_dpi_rx_det_edge(int det_smp)          oui_rx_det_edge in the cycle of o_det_valid
 *   int  oui_dpi_rx_beat(output bit [35:0] data, output bit [25:0] user, output bit last)
 *   int  oui_dpi_rx_rec(int kind, output int smp, output int n)  pops one, smp is 16 bits
 *   int  oui_dpi_rx_rec_val(int j)                  value j of the record popped last
 *   void oui_dpi_rx_keep(int kind, int keep)        0 stops recording a kind you never pop
 */

#ifdef __cplusplus
}
#endif

#endif
