/* Ouidah-RX back-end model internals */

#ifndef RX_BACK_H
#define RX_BACK_H

#include "oui_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define RX_TAGS 16
#define RX_REC_ERR OUI_REC_USER0
#define RX_REC_TONE OUI_REC_USER1
#define RX_REC_HREAD OUI_REC_USER2
#define RX_LLR_PER_BEAT 6
#define RX_LLR_MAX 31

/* Tone plan of one bandwidth, every list in ascending tone order */
typedef struct {
  int bw40;
  int n_used;
  int n_pilots;
  int n_data;
  int tone[OUI_MAX_USED];
  int bin[OUI_MAX_USED];
  int pilot_u[OUI_MAX_PILOTS];
  int data_u[OUI_MAX_DATA];
} rx_plan_t;

const rx_plan_t *rx_plan(int bw40);

/* Packet layout */
int rx_n_ltf(int nss);
int rx_n_ltf_log2(int nss);
long rx_win_offset(int kind, int idx, int n_ltf, int gi_short);

/* Header coding */
uint32_t rx_hdr_info(int nss, int mod, int len);
int rx_hdr_coded_bit(uint32_t info, int j);
int rx_hdr_decode(const int *llr, int n_bits, uint32_t *info);
int rx_crc8(uint32_t bits, int n);

/* LLR beat */
void rx_beat_pack(oui_beat_t *beat, int tag, int hdr, int sym, int tone, int stream,
                  const int llr[RX_LLR_PER_BEAT], int last);
void rx_beat_unpack(const oui_beat_t *beat, int *tag, int *hdr, int *sym, int *tone,
                    int *stream, int llr[RX_LLR_PER_BEAT]);

/* Tracking correction of one symbol */
typedef struct {
  int valid;
  int tag;
  int kind;
  int idx;
  int32_t phase;
  int32_t slope;
} rx_corr_t;

/* Estimation pass handed from oui_chest to oui_sqrd */
typedef struct {
  int tag;
  int n_ltf_log2;
  int nss_m1;
  int qr_bank;
  int mtf;
  int expo;
  int bw40;
  int smooth;
  uint32_t sigma2;
  int sigma2_expo;
  int sigma2_floor;
} rx_pass_t;

/* QR store */
#define RX_R_OFF (OUI_MAX_STREAMS * (OUI_MAX_STREAMS - 1) / 2)

typedef struct {
  oui_cpx_t q[OUI_MAX_STREAMS][OUI_NUM_ANT];
  int32_t r_diag[OUI_MAX_STREAMS];
  int32_t r_gain[OUI_MAX_STREAMS];
  oui_cpx_t r_off[RX_R_OFF];
  int32_t order[OUI_MAX_STREAMS];
  int32_t snr[OUI_MAX_STREAMS];
} rx_qr_word_t;

typedef struct {
  int ready;
  int tag;
  int mtf;
  int nss_m1;
  int h_expo;
  int snr_shift;
  int bw40;
  rx_qr_word_t word[OUI_MAX_USED];
} rx_qr_bank_t;

void rx_rsqrt(oui_rx_t *rx, uint64_t x, int64_t *y, int *j, int64_t *m);
void rx_sqrd_noise(oui_rx_t *rx, uint32_t sigma2, int sigma2_expo, int floor_field);
int rx_ready_order(int bw40, int smooth, int order[OUI_MAX_USED]);
const rx_qr_bank_t *rx_sqrd_bank(oui_rx_t *rx, int bank);

/* Shared arithmetic of oui_cordic and oui_sincos */
int32_t rx_cordic_vec(int64_t re, int64_t im, int in_w, int angle_w, int iter);
void rx_sincos(uint32_t phase, int32_t *cs, int32_t *sn);

/* Model warnings, counted for the self-test */
void rx_model_warn(oui_rx_t *rx, const char *what);
long rx_model_warnings(void);

/* Hand-offs inside the back end */
void rx_chest_read(oui_rx_t *rx, int u, int k, int smooth, int bw40,
                   oui_cpx_t h[OUI_MAX_STREAMS][OUI_NUM_ANT]);
void rx_sqrd_pass(oui_rx_t *rx, const rx_pass_t *pass);
void rx_trk_pilot(oui_rx_t *rx, int mtf, int tag, int pilot, const oui_cpx_t h[][OUI_NUM_ANT]);
int rx_trk_corr(oui_rx_t *rx, const oui_desc_t *desc, rx_corr_t *corr);
void rx_ctl_llr(oui_rx_t *rx, const oui_desc_t *desc, int tone, int stream,
                const int llr[RX_LLR_PER_BEAT], int last);

#ifdef __cplusplus
}
#endif

#endif
