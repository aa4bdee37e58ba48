/* Packet transmitter */

#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "oui_model.h"

/* Random numbers, xoshiro256** seeded by splitmix64 */
void oui_rng_seed(oui_rng_t *rng, uint64_t seed) {
  for (int i = 0; i < 4; i++) {
    uint64_t z = (seed += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    rng->s[i] = z ^ (z >> 31);
  }
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t oui_rng_next(oui_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double oui_rng_uniform(oui_rng_t *rng) { return (double)(oui_rng_next(rng) >> 11) * 0x1p-53; }

void oui_rng_gauss(oui_rng_t *rng, double *re, double *im) {
  double u1 = 1.0 - oui_rng_uniform(rng);
  double u2 = oui_rng_uniform(rng);
  double r = sqrt(-log(u1));
  *re = r * cos(2.0 * M_PI * u2);
  *im = r * sin(2.0 * M_PI * u2);
}

/* Gray mapping of one tone */
static double gray_level(const uint8_t *b, int n) {
  static const double l2[4] = {-3, -1, 3, 1};
  static const double l3[8] = {-7, -5, -1, -3, 7, 5, 1, 3};
  if (n == 1) return 2.0 * b[0] - 1.0;
  if (n == 2) return l2[b[0] * 2 + b[1]];
  return l3[b[0] * 4 + b[1] * 2 + b[2]];
}

void oui_tx_map(int mod, const uint8_t *bits, double *re, double *im) {
  switch (mod) {
    case OUI_BPSK:
      *re = 2.0 * bits[0] - 1.0;
      *im = 0.0;
      break;
    case OUI_QPSK:
      *re = gray_level(bits, 1) / sqrt(2.0);
      *im = gray_level(bits + 1, 1) / sqrt(2.0);
      break;
    case OUI_QAM16:
      *re = gray_level(bits, 2) / sqrt(10.0);
      *im = gray_level(bits + 2, 2) / sqrt(10.0);
      break;
    default:
      *re = gray_level(bits, 3) / sqrt(42.0);
      *im = gray_level(bits + 3, 3) / sqrt(42.0);
      break;
  }
}

uint32_t oui_hdr_info(int nss, int mod, int len) {
  uint32_t low = (uint32_t)((nss - 1) & 3) | ((uint32_t)(mod & 3) << 2) |
                 ((uint32_t)(len & 0xfff) << 4);
  return low | ((uint32_t)oui_crc8(low) << 24);
}

/* Inverse DFT of 128 tones, no scaling */
static void idft128(const double complex *in, double complex *out) {
  static double complex tw[OUI_FFT_N];
  static int ready;
  if (!ready) {
    for (int i = 0; i < OUI_FFT_N; i++) tw[i] = cexp(I * 2.0 * M_PI * i / OUI_FFT_N);
    ready = 1;
  }
  for (int n = 0; n < OUI_FFT_N; n++) {
    double complex acc = 0;
    for (int k = 0; k < OUI_FFT_N; k++) {
      if (in[k] != 0) acc += in[k] * tw[(k * n) % OUI_FFT_N];
    }
    out[n] = acc;
  }
}

/* Append one symbol with guard interval g to antenna a */
static void put_symbol(oui_tx_t *tx, int a, long at, const double complex *tones, int g,
                       double scale) {
  double complex t[OUI_FFT_N];
  idft128(tones, t);
  double complex *x = (double complex *)tx->x[a];
  for (int n = 0; n < g; n++) x[at + n] = scale * t[OUI_FFT_N - g + n];
  for (int n = 0; n < OUI_FFT_N; n++) x[at + g + n] = scale * t[n];
}

int oui_tx_build(oui_tx_t *tx, const oui_pkt_cfg_t *pkt) {
  memset(tx, 0, sizeof(*tx));
  tx->cfg = *pkt;
  int bw40 = pkt->bw40, nss = pkt->nss, mod = pkt->mod, len = pkt->len;
  if (nss < 1 || nss > 4 || len < 1 || len > OUI_MAX_LEN || mod < 0 || mod > 3) return -1;
  int used = oui_used_tones(bw40), ndata = oui_data_tones(bw40), npil = oui_pilot_tones(bw40);
  int g = pkt->gi_short ? OUI_GI_SHORT : OUI_GI_LONG;
  int n_ltf = oui_n_ltf(nss);
  int bpt = oui_bits_per_tone(mod);
  tx->n_smp = 384 + OUI_MTF_START + (long)OUI_MTF_LEN * n_ltf + (long)len * (g + OUI_FFT_N);
  for (int a = 0; a < OUI_NUM_ANT; a++) tx->x[a] = calloc((size_t)tx->n_smp, sizeof(oui_dcpx_t));
  tx->n_bits = ndata * bpt;
  tx->bits = malloc((size_t)len * nss * tx->n_bits);
  tx->hdr_info = oui_hdr_info(nss, mod, len);
  double complex tones[OUI_FFT_N];

  /* STF from antenna 0, ten periods */
  memset(tones, 0, sizeof(tones));
  int kmax = bw40 ? 56 : 28, i = 0;
  for (int k = -kmax; k <= kmax; k += 4) {
    if (k == 0) continue;
    tones[oui_tone_to_bin(k)] = (1.0 + I) * (1 - 2 * oui_pn(i + 32));
    i++;
  }
  {
    double complex t[OUI_FFT_N];
    double scale = 1.0 / sqrt((double)used);
    idft128(tones, t);
    double complex *x = (double complex *)tx->x[0];
    for (int n = 0; n < 320; n++) x[n] = scale * t[n % OUI_FFT_N];
  }

  /* LTF from antenna 0, GI2 then two long symbols */
  memset(tones, 0, sizeof(tones));
  for (int u = 0; u < used; u++) tones[oui_tone_to_bin(oui_used_to_tone(bw40, u))] = oui_ltf(u);
  {
    double complex t[OUI_FFT_N];
    double scale = 1.0 / sqrt((double)used);
    idft128(tones, t);
    double complex *x = (double complex *)tx->x[0] + 320;
    for (int n = 0; n < 64; n++) x[n] = scale * t[64 + n];
    for (int n = 0; n < 256; n++) x[64 + n] = scale * t[n % OUI_FFT_N];
  }

  /* header, BPSK from antenna 0 */
  for (int h = 0; h < 2; h++) {
    memset(tones, 0, sizeof(tones));
    for (int d = 0; d < ndata; d++) {
      int j = h * ndata + d;
      int b = (int)((tx->hdr_info >> (j % 32)) & 1u) ^ oui_pn(j);
      tones[oui_tone_to_bin(oui_data_to_tone(bw40, d))] = 2.0 * b - 1.0;
    }
    for (int m = 0; m < npil; m++)
      tones[oui_tone_to_bin(oui_pilot_to_tone(bw40, m))] = oui_pilot(0, m, h);
    put_symbol(tx, 0, 384 + OUI_HDR_START + (long)h * OUI_HDR_LEN, tones, OUI_GI_LONG,
               1.0 / sqrt((double)used));
  }

  /* MIMO training under the cover, one stream per antenna */
  for (int k = 0; k < n_ltf; k++) {
    for (int s = 0; s < nss; s++) {
      memset(tones, 0, sizeof(tones));
      for (int u = 0; u < used; u++)
        tones[oui_tone_to_bin(oui_used_to_tone(bw40, u))] = oui_cover(s, k) * oui_ltf(u);
      put_symbol(tx, s, 384 + OUI_MTF_START + (long)k * OUI_MTF_LEN, tones, OUI_GI_LONG,
                 1.0 / sqrt((double)used * nss));
    }
  }

  /* data symbols */
  oui_rng_t rng;
  oui_rng_seed(&rng, pkt->data_seed);
  long data0 = 384 + OUI_MTF_START + (long)OUI_MTF_LEN * n_ltf;
  for (int j = 0; j < len; j++) {
    for (int s = 0; s < nss; s++) {
      uint8_t *b = tx->bits + ((size_t)j * nss + s) * tx->n_bits;
      for (int n = 0; n < tx->n_bits; n++) b[n] = (uint8_t)(oui_rng_next(&rng) >> 63);
      memset(tones, 0, sizeof(tones));
      for (int d = 0; d < ndata; d++) {
        double re, im;
        oui_tx_map(mod, b + d * bpt, &re, &im);
        tones[oui_tone_to_bin(oui_data_to_tone(bw40, d))] = re + I * im;
      }
      for (int m = 0; m < npil; m++)
        tones[oui_tone_to_bin(oui_pilot_to_tone(bw40, m))] = oui_pilot(s, m, j + 2);
      put_symbol(tx, s, data0 + (long)j * (g + OUI_FFT_N), tones, g,
                 1.0 / sqrt((double)used * nss));
    }
  }
  return 0;
}

void oui_tx_free(oui_tx_t *tx) {
  for (int a = 0; a < OUI_NUM_ANT; a++) free(tx->x[a]);
  free(tx->bits);
  memset(tx, 0, sizeof(*tx));
}
