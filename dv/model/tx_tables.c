/* Sequences, tone plans and helpers */

#include "oui_model.h"

/* PN sequence c[n], x^7 + x^4 + 1 from the all-ones state */
int oui_pn(int n) {
  static int table[127];
  static int ready;
  if (!ready) {
    unsigned s = 0x7f;
    for (int i = 0; i < 127; i++) {
      unsigned b = ((s >> 6) ^ (s >> 3)) & 1u;
      s = ((s << 1) | b) & 0x7fu;
      table[i] = (int)b;
    }
    ready = 1;
  }
  n %= 127;
  if (n < 0) n += 127;
  return table[n];
}

int oui_used_tones(int bw40) { return bw40 ? OUI_USED_40 : OUI_USED_20; }
int oui_data_tones(int bw40) { return bw40 ? OUI_DATA_40 : OUI_DATA_20; }
int oui_pilot_tones(int bw40) { return bw40 ? OUI_PILOTS_40 : OUI_PILOTS_20; }

int oui_used_to_tone(int bw40, int u) {
  int half = oui_used_tones(bw40) / 2;
  if (bw40) return (u < half) ? u - 58 : u - half + 2;
  return (u < half) ? u - 28 : u - half + 1;
}

int oui_tone_to_bin(int k) { return (k < 0) ? k + OUI_FFT_N : k; }

int oui_is_pilot(int bw40, int k) {
  int a = (k < 0) ? -k : k;
  if (bw40) return a == 11 || a == 25 || a == 53;
  return a == 7 || a == 21;
}

int oui_pilot_to_tone(int bw40, int m) {
  static const int p40[OUI_PILOTS_40] = {-53, -25, -11, 11, 25, 53};
  static const int p20[OUI_PILOTS_20] = {-21, -7, 7, 21};
  return bw40 ? p40[m] : p20[m];
}

int oui_data_to_tone(int bw40, int d) {
  int used = oui_used_tones(bw40);
  for (int u = 0; u < used; u++) {
    int k = oui_used_to_tone(bw40, u);
    if (oui_is_pilot(bw40, k)) continue;
    if (d-- == 0) return k;
  }
  return 0;
}

/* MIMO training cover, row stream, column symbol */
int oui_cover(int stream, int sym) {
  static const int p[4][4] = {{1, -1, 1, 1}, {1, 1, -1, 1}, {1, 1, 1, -1}, {-1, 1, 1, 1}};
  return p[stream][sym];
}

int oui_ltf(int u) { return 1 - 2 * oui_pn(u); }

int oui_pilot(int stream, int m, int n) {
  return (1 - 2 * oui_pn(16 * stream + 3 * m + 64)) * (1 - 2 * oui_pn(n));
}

int oui_bits_per_tone(int mod) {
  static const int bits[4] = {1, 2, 4, 6};
  return bits[mod & 3];
}

int oui_n_ltf(int nss) { return nss == 1 ? 1 : nss == 2 ? 2 : 4; }

int oui_bit_reverse7(int x) {
  int r = 0;
  for (int i = 0; i < 7; i++) r |= ((x >> i) & 1) << (6 - i);
  return r;
}

/* CRC-8, x^8 + x^2 + x + 1, zero start, bit 0 of the input first */
uint8_t oui_crc8(uint32_t bits24) {
  unsigned crc = 0;
  for (int i = 0; i < 24; i++) {
    unsigned fb = ((crc >> 7) ^ (bits24 >> i)) & 1u;
    crc = (crc << 1) & 0xffu;
    if (fb) crc ^= 0x07u;
  }
  return (uint8_t)crc;
}

int64_t oui_round_shift(int64_t x, int s) {
  if (s <= 0) return x << -s;
  return (x + ((int64_t)1 << (s - 1))) >> s;
}

int64_t oui_sat(int64_t x, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -hi - 1;
  return x > hi ? hi : x < lo ? lo : x;
}

uint32_t oui_pack_smp(const oui_cpx_t x[OUI_NUM_ANT], int a) {
  return ((uint32_t)(x[a].re & 0xfff) << 12) | (uint32_t)(x[a].im & 0xfff);
}

void oui_unpack_set(const uint32_t word[OUI_NUM_ANT], oui_cpx_t x[OUI_NUM_ANT]) {
  for (int a = 0; a < OUI_NUM_ANT; a++) {
    int32_t re = (int32_t)((word[a] >> 12) & 0xfff);
    int32_t im = (int32_t)(word[a] & 0xfff);
    x[a].re = re >= 2048 ? re - 4096 : re;
    x[a].im = im >= 2048 ? im - 4096 : im;
  }
}
