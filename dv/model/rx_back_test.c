/* Ouidah-RX back-end model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rx_back.h"

typedef struct {
  int bw40;
  int gi_short;
  int nss;
  int mod;
  int len;
  int profile;
  double snr_db;
} test_case_t;

static int failures;
static int checks;

static void check(int ok, const char *what, const char *name) {
  checks++;
  if (!ok) {
    failures++;
    printf("  FAIL %s: %s\n", name, what);
  }
}

/* Check the header coding against the fields it carries */
static void test_header(void) {
  int llr[2 * OUI_MAX_DATA];
  uint32_t info;
  int n_bits = 2 * OUI_DATA_40;

  printf("header coding\n");
  for (int nss = 1; nss <= 4; nss++)
    for (int mod = 0; mod < 4; mod++) {
      int len = 1 + 37 * (nss * 4 + mod);
      uint32_t sent = rx_hdr_info(nss, mod, len);

      for (int j = 0; j < n_bits; j++) llr[j] = rx_hdr_coded_bit(sent, j) ? 5 : -5;

      /* flip a third of the repetitions of bit 3 with a smaller magnitude */
      for (int j = 3; j < n_bits; j += 96) llr[j] = -llr[j] / 5;

      check(rx_hdr_decode(llr, n_bits, &info) && info == sent, "round trip", "header");
      check((int)(info & 3) + 1 == nss && (int)((info >> 2) & 3) == mod &&
                (int)((info >> 4) & 0xfff) == len,
            "field placement", "header");

      /* a single wrong information bit must fail the CRC */
      for (int j = 7; j < n_bits; j += 32) llr[j] = -llr[j];
      check(!rx_hdr_decode(llr, n_bits, &info), "crc catches one bit", "header");
    }
}

/* Check the tone counts, edges, DC gap and pilots of both plans */
static void test_plan(void) {
  static const int pilots40[] = {-53, -25, -11, 11, 25, 53};
  static const int pilots20[] = {-21, -7, 7, 21};

  printf("tone plans\n");
  for (int bw40 = 0; bw40 < 2; bw40++) {
    const rx_plan_t *plan = rx_plan(bw40);
    const int *pilots = bw40 ? pilots40 : pilots20;
    int ascending = 1;

    check(plan->n_used == (bw40 ? 114 : 56), "used count", "plan");
    check(plan->n_data == (bw40 ? 108 : 52), "data count", "plan");
    check(plan->n_pilots == (bw40 ? 6 : 4), "pilot count", "plan");
    check(plan->tone[0] == (bw40 ? -58 : -28) && plan->tone[plan->n_used - 1] == (bw40 ? 58 : 28),
          "band edges", "plan");
    for (int u = 1; u < plan->n_used; u++) ascending &= plan->tone[u] > plan->tone[u - 1];
    check(ascending, "ascending order", "plan");
    for (int u = 0; u < plan->n_used; u++)
      check(plan->tone[u] != 0 && (!bw40 || (plan->tone[u] != 1 && plan->tone[u] != -1)),
            "DC gap", "plan");
    for (int m = 0; m < plan->n_pilots; m++)
      check(plan->tone[plan->pilot_u[m]] == pilots[m], "pilot tone", "plan");
  }
}

/* Run one packet through the whole model and check the beats against the sent bits */
static void test_packet(const test_case_t *tc, unsigned seed) {
  oui_scn_t scn;
  oui_pkt_cfg_t *pkt;
  oui_run_t run;
  oui_truth_t truth;
  int tag = -1;
  const rx_plan_t *plan = rx_plan(tc->bw40);
  int bits_per_tone = oui_bits_per_tone(tc->mod);
  long n_beats;
  long bit_errors = 0;
  long bits = 0;
  int hdr_llr[2 * OUI_MAX_DATA];
  int hdr_bits = 0;
  int expect_sym = 0;
  int expect_hdr = 1;
  int expect_d = 0;
  int expect_stream = 0;
  int order_ok = 1;
  int range_ok = 1;
  int blocks = 0;
  char name[96];
  uint32_t info;

  snprintf(name, sizeof(name), "bw40=%d gi_short=%d nss=%d mod=%d chan=%d snr=%.0f", tc->bw40,
           tc->gi_short, tc->nss, tc->mod, tc->profile, tc->snr_db);

  oui_scn_default(&scn);
  scn.seed = seed;
  scn.n_pkts = 1;
  pkt = &scn.pkt[0];
  oui_pkt_default(pkt);
  pkt->bw40 = tc->bw40;
  pkt->gi_short = tc->gi_short;
  pkt->nss = tc->nss;
  pkt->mod = tc->mod;
  pkt->len = tc->len;
  pkt->snr_db = tc->snr_db;
  pkt->cfo_hz = 0.0;
  pkt->sfo_ppm = 0.0;
  pkt->profile = tc->profile;
  pkt->chan_seed = seed * 7 + 1;
  pkt->data_seed = seed * 13 + 5;

  if (oui_run(&scn, &run) != 0) {
    check(0, oui_model_error(), name);
    return;
  }
  if (oui_stream_truth(run.stream, 0, &truth) != 0) {
    check(0, "no transmit truth", name);
    oui_run_free(&run);
    return;
  }
  check(truth.hdr_info == rx_hdr_info(tc->nss, tc->mod, tc->len), "sent header coding", name);

  /* walk the beats in order */
  n_beats = oui_rx_num_beats(run.rx);
  check(n_beats > 0, "no beats", name);
  for (long i = 0; i < n_beats; i++) {
    const oui_beat_t *beat = oui_rx_beat(run.rx, i);
    int beat_tag, hdr, sym, tone, stream, llr[RX_LLR_PER_BEAT];
    int nss = expect_hdr ? 1 : tc->nss;
    int n_data = plan->n_data;
    int k_expect = plan->tone[plan->data_u[expect_d < n_data ? expect_d : 0]];
    int width = expect_hdr ? 1 : bits_per_tone;
    int last_expect = expect_d == n_data - 1 && expect_stream == nss - 1;

    rx_beat_unpack(beat, &beat_tag, &hdr, &sym, &tone, &stream, llr);
    if (tag < 0) tag = beat_tag;
    if (beat_tag != tag || hdr != expect_hdr || sym != expect_sym || tone != k_expect ||
        stream != expect_stream || beat->last != last_expect) {
      if (order_ok)
        printf("  beat %ld: tag %d hdr %d sym %d tone %d stream %d last %d, expected tag %d "
               "hdr %d sym %d tone %d stream %d last %d\n",
               i, beat_tag, hdr, sym, tone, stream, beat->last, tag, expect_hdr, expect_sym,
               k_expect, expect_stream, last_expect);
      order_ok = 0;
      break;
    }

    for (int b = 0; b < RX_LLR_PER_BEAT; b++) {
      if (llr[b] < -RX_LLR_MAX || llr[b] > RX_LLR_MAX) range_ok = 0;
      if (b >= width && llr[b] != 0) range_ok = 0;
    }

    if (hdr) {
      hdr_llr[hdr_bits++] = llr[0];
    } else {
      for (int b = 0; b < bits_per_tone; b++) {
        int sent = truth.bits[((long)sym * tc->nss + stream) * truth.n_bits +
                              (long)expect_d * bits_per_tone + b];
        bit_errors += (llr[b] > 0) != (sent == 1) || llr[b] == 0;
        bits++;
      }
    }

    /* advance the expected position */
    if (++expect_stream == nss) {
      expect_stream = 0;
      if (++expect_d == n_data) {
        expect_d = 0;
        blocks++;
        if (++expect_sym == (expect_hdr ? 2 : tc->len) && expect_hdr) {
          expect_hdr = 0;
          expect_sym = 0;
        }
      }
    }
  }

  check(order_ok, "beat order, TUSER or TLAST", name);
  check(range_ok, "LLR range or unused LLRs not zero", name);
  check(blocks == 2 + tc->len, "one block per header and data symbol", name);
  check(hdr_bits == 2 * plan->n_data && rx_hdr_decode(hdr_llr, hdr_bits, &info) &&
            (int)(info & 3) + 1 == tc->nss && (int)((info >> 2) & 3) == tc->mod &&
            (int)((info >> 4) & 0xfff) == tc->len,
        "header decodes to the sent fields", name);
  check(bits == (long)tc->len * tc->nss * plan->n_data * bits_per_tone && bit_errors == 0,
        "zero bit errors from the LLR signs", name);
  printf("  %s: %d blocks, %ld bits, %ld errors\n", name, blocks, bits, bit_errors);
  oui_run_free(&run);
}

/* Count the LLR blocks of one tag, header and data apart */
static void count_blocks(const oui_rx_t *rx, int tag, int *hdr_blocks, int *data_blocks) {
  *hdr_blocks = *data_blocks = 0;
  for (long i = 0; i < oui_rx_num_beats(rx); i++) {
    const oui_beat_t *beat = oui_rx_beat(rx, i);
    int beat_tag, hdr, sym, tone, stream, llr[RX_LLR_PER_BEAT];

    rx_beat_unpack(beat, &beat_tag, &hdr, &sym, &tone, &stream, llr);
    if (beat_tag != tag || !beat->last) continue;
    if (hdr)
      (*hdr_blocks)++;
    else
      (*data_blocks)++;
  }
}

/* Check the packet end cause and the blocks of each header outcome */
static void test_outcomes(void) {
  static const int expect_cause[] = {OUI_PKT_OK, OUI_PKT_HDR_INVALID, OUI_PKT_UNSUPPORTED,
                                     OUI_PKT_HDR_INVALID, OUI_PKT_HDR_TIMEOUT};

  printf("header outcomes and packet ends\n");
  for (int outcome = OUI_HDR_ACCEPT; outcome <= OUI_HDR_TIMEOUT; outcome++) {
    oui_scn_t scn;
    oui_run_t run;
    oui_rec_t rec;
    int hdr_blocks, data_blocks;
    char name[64];

    snprintf(name, sizeof(name), "outcome %d", outcome);
    oui_scn_default(&scn);
    scn.seed = 100 + outcome;
    oui_pkt_default(&scn.pkt[0]);
    scn.pkt[0].nss = 1;
    scn.pkt[0].mod = OUI_QPSK;
    scn.pkt[0].len = 3;
    scn.pkt[0].snr_db = 35.0;
    scn.pkt[0].hdr_outcome = outcome;
    if (oui_run(&scn, &run) != 0) {
      check(0, oui_model_error(), name);
      continue;
    }

    count_blocks(run.rx, 0, &hdr_blocks, &data_blocks);
    check(oui_rx_num_recs(run.rx, OUI_REC_PKT) == 1, "one packet end", name);
    check(oui_rx_rec(run.rx, OUI_REC_PKT, 0, &rec) == 0 && rec.n >= 2 && rec.v[0] == 0 &&
              rec.v[1] == expect_cause[outcome],
          "end cause", name);
    check(hdr_blocks == 2, "two header blocks", name);
    check(data_blocks == (outcome == OUI_HDR_ACCEPT ? 3 : 0), "data blocks", name);
    check(oui_rx_num_recs(run.rx, OUI_REC_TRAIN) == (outcome == OUI_HDR_ACCEPT),
          "training-complete only after an accepted header", name);
    printf("  %s: cause %d, %d header and %d data blocks\n", name,
           rec.n >= 2 ? rec.v[1] : -1, hdr_blocks, data_blocks);
    oui_run_free(&run);
  }
}

/* Two packets: tags count up and each pass takes the bank the previous pass left */
static void test_two_packets(int first_outcome) {
  oui_scn_t scn;
  oui_run_t run;
  int accepted = first_outcome == OUI_HDR_ACCEPT;
  int expect_bank[2][2] = {{0, 1}, {accepted ? 0 : 1, accepted ? 1 : 0}};
  int bad_bank = 0;
  int hdr_blocks, data_blocks;

  printf("two packets, first header outcome %d\n", first_outcome);
  oui_scn_default(&scn);
  scn.seed = 200;
  scn.n_pkts = 2;
  for (int p = 0; p < 2; p++) {
    oui_pkt_default(&scn.pkt[p]);
    scn.pkt[p].nss = 1;
    scn.pkt[p].mod = p ? OUI_QAM16 : OUI_QPSK;
    scn.pkt[p].len = 2 + p;
    scn.pkt[p].snr_db = 35.0;
    scn.pkt[p].gap = 400;
    scn.pkt[p].chan_seed = 31 + (uint32_t)p;
    scn.pkt[p].data_seed = 47 + (uint32_t)p;
  }
  scn.pkt[0].hdr_outcome = first_outcome;
  if (oui_run(&scn, &run) != 0) {
    check(0, oui_model_error(), "two packets");
    return;
  }

  for (long i = 0; i < oui_rx_num_recs(run.rx, OUI_REC_DESC); i++) {
    oui_rec_t rec;
    int tag, kind, bank;

    oui_rx_rec(run.rx, OUI_REC_DESC, i, &rec);
    tag = rec.v[0];
    kind = rec.v[6];
    bank = rec.v[13];
    if (tag > 1 || bank != expect_bank[tag][kind == OUI_SYM_MTF || kind == OUI_SYM_DATA])
      bad_bank = 1;
  }
  check(!bad_bank, "descriptor QR banks", "two packets");
  for (int tag = 0; tag < 2; tag++) {
    count_blocks(run.rx, tag, &hdr_blocks, &data_blocks);
    check(hdr_blocks == 2 && data_blocks == (tag || accepted ? 2 + tag : 0), "blocks per tag",
          "two packets");
    printf("  tag %d: %d header and %d data blocks\n", tag, hdr_blocks, data_blocks);
  }
  oui_run_free(&run);
}

int main(int argc, char **argv) {
  int max_nss = argc > 1 ? atoi(argv[1]) : 1;
  unsigned seed = 1;

  setvbuf(stdout, NULL, _IOLBF, 0);

  test_plan();
  test_header();
  test_outcomes();
  test_two_packets(OUI_HDR_ACCEPT);
  test_two_packets(OUI_HDR_INVALID);

  printf("packets at 40 dB without CFO, up to %d streams\n", max_nss);
  for (int bw40 = 1; bw40 >= 0; bw40--)
    for (int nss = 1; nss <= max_nss; nss++)
      for (int mod = 0; mod < 4; mod++)
        for (int profile = 0; profile < (nss == 1 ? 2 : 1); profile++) {
          test_case_t tc = {bw40, (mod + nss) & 1, nss, mod, 4, profile ? OUI_CHAN_RAYLEIGH
                                                                        : OUI_CHAN_FLAT,
                            40.0};
          test_packet(&tc, seed++);
        }

  check(rx_model_warnings() == 0, "model warnings", "all packets");
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
