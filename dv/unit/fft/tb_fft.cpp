// FFT unit testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_fft_top.h"
#include "verilated.h"

namespace {

constexpr int kN = 128;
constexpr int kAnt = 4;
constexpr int kToneMax = 32767;
constexpr int kSqnrBarDb = 44;
constexpr int kKindLtf = 0;
constexpr int kKindHdr = 1;
constexpr int kKindMtf = 2;
constexpr int kKindData = 3;
constexpr int kBeatLat = 23;
constexpr int kFlushDelay = 8;
constexpr int kDecoyIdx = 0xabc;

int errors = 0;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    if (!(cond)) {                                         \
      if (errors < 20) {                                   \
        std::printf("ERROR cycle %ld: ", (long)g_cycle);   \
        std::printf(__VA_ARGS__);                          \
        std::printf("\n");                                 \
      }                                                    \
      errors++;                                            \
    }                                                      \
  } while (0)

long g_cycle = 0;

struct Cplx {
  int64_t re;
  int64_t im;
};

using SampleSet = std::array<Cplx, kAnt>;

// Reference model written from doc/fft.rst

int bitrev7(int q) {
  int r = 0;
  for (int i = 0; i < 7; i++) r |= ((q >> i) & 1) << (6 - i);
  return r;
}

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

int64_t sat_bits(int64_t v, int w) { return clamp(v, -(int64_t(1) << (w - 1)), (int64_t(1) << (w - 1)) - 1); }

Cplx twiddle(int e) {
  double a = 2.0 * M_PI * e / kN;
  return {std::lround(16384.0 * std::cos(a)), std::lround(-16384.0 * std::sin(a))};
}

// transform one antenna in array form, with A[q] in bit-reversed bin order
void model_transform(const Cplx *x, Cplx *a) {
  for (int q = 0; q < kN; q++) a[q] = x[q];
  for (int s = 1; s <= 7; s++) {
    // butterfly, with the -j turn at even stages
    int h = 1 << (7 - s);
    for (int q = 0; q < kN; q++) {
      if (q & h) continue;
      Cplx u = a[q];
      Cplx v = a[q + h];
      if ((s % 2 == 0) && ((q >> (8 - s)) & 1)) v = {v.im, -v.re};
      a[q] = {u.re + v.re, u.im + v.im};
      a[q + h] = {u.re - v.re, u.im - v.im};
    }
    // rotate by the twiddles after stages 2, 4 and 6
    if (s == 2 || s == 4 || s == 6) {
      int m_log2 = 9 - s;
      int m = 1 << m_log2;
      for (int q = 0; q < kN; q++) {
        int r = q % m;
        int k1 = (r >> (m_log2 - 1)) & 1;
        int k2 = (r >> (m_log2 - 2)) & 1;
        int n3 = r % (m / 4);
        int e = n3 * (k1 + 2 * k2) * (kN / m);
        Cplx t = twiddle(e);
        int64_t pr = a[q].re * t.re - a[q].im * t.im;
        int64_t pi = a[q].re * t.im + a[q].im * t.re;
        a[q] = {sat_bits((pr + 8192) >> 14, 13 + s), sat_bits((pi + 8192) >> 14, 13 + s)};
      }
    }
    // check the stage width
    int64_t bound = int64_t(1) << (12 + s);
    for (int q = 0; q < kN; q++) {
      CHECK(std::llabs(a[q].re) < bound && std::llabs(a[q].im) < bound, "model level %d exceeds its width", s);
    }
  }
}

int model_expo(uint64_t energy) {
  int e = 0;
  for (int t : {26, 28, 30, 32}) e += (energy >= (uint64_t(1) << t)) ? 1 : 0;
  return e;
}

int clamp_hits_hi = 0;
int clamp_hits_lo = 0;

int64_t model_tone(int64_t v, int e) {
  int64_t t = (e == 0) ? v : ((v + (int64_t(1) << (e - 1))) >> e);
  if (t > kToneMax) clamp_hits_hi++;
  if (t < -kToneMax) clamp_hits_lo++;
  return clamp(t, -kToneMax, kToneMax);
}

// Stimulus

enum Content { kQam, kDcFull, kAltFull, kRandFull, kTone, kNoise };

struct SymSpec {
  int kind;
  int gi;
  bool bw40;
  double dbfs;
  Content content;
  int tone_amp;
  int gap_before;
  int desc_late;
};

struct Symbol {
  SymSpec spec;
  int idx;
  long win_k;
  uint16_t win;
  int tag;
  int bank;
  // expectations, filled at the first beat
  bool computed = false;
  int expo = 0;
  std::array<std::array<Cplx, kAnt>, kN> tone{};
  std::array<std::array<std::complex<double>, kAnt>, kN> exact{};
};

struct Config {
  std::string name;
  int period_min = 10;
  int period_max = 10;
  uint16_t idx0 = 0;
  int reader_delay_max = 60;
  bool reader_shuffle = false;
  int reset_at_symbol = -1;
  long max_cycles = 0;
  bool expect_drops = false;
  bool measure_sqnr = false;
  double sqnr_bar_from_dbfs = -1000.0;
  bool reader_edge = false;
  bool expect_clamp = false;
  bool release_early = false;
  int lead_noise = 100;
  bool decoy = false;
};

struct SqnrAcc {
  double sig = 0;
  double err = 0;
  int symbols = 0;
  int expo_min = 99;
  int expo_max = -1;
};

class Bench {
 public:
  Bench(const Config &cfg, uint32_t seed) : cfg_(cfg), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(int(seed));
    dut_ = std::make_unique<Vtb_fft_top>(ctx_.get());
  }

  std::mt19937 &rng() { return rng_; }

  // write coverage when built with it, named after the run
  void write_coverage(const std::string &name) {
#if VM_COVERAGE
    ctx_->coveragep()->write(name.c_str());
#else
    (void)name;
#endif
  }
  int urand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // lay out symbols as samples
  void build(const std::vector<SymSpec> &specs) {
    stream_.clear();
    syms_.clear();
    for (int i = 0; i < cfg_.lead_noise; i++) stream_.push_back(noise_set(8));
    int idx = 0;
    for (const SymSpec &sp : specs) {
      for (int i = 0; i < sp.gap_before; i++) stream_.push_back(noise_set(8));
      std::vector<SampleSet> body = make_body(sp);
      long start = long(stream_.size());
      for (int n = kN - sp.gi; n < kN; n++) stream_.push_back(body[n]);
      for (int n = 0; n < kN; n++) stream_.push_back(body[n]);
      Symbol s;
      s.spec = sp;
      s.idx = idx++;
      s.win_k = start + sp.gi - 4;
      s.win = uint16_t(cfg_.idx0 + s.win_k);
      s.tag = s.idx & 15;
      s.bank = (s.idx >> 2) & 1;
      syms_.push_back(s);
    }
    for (int i = 0; i < 400; i++) stream_.push_back(noise_set(8));
  }

  int run();

  SqnrAcc sqnr_total;
  std::map<int, SqnrAcc> sqnr_by_level;
  int drops = 0;
  int accepted = 0;
  int lat_min = 1 << 30;
  int lat_max = -1;
  int flush_delay_min = 1 << 30;
  int flush_delay_max = -1;
  int edge_releases = 0;
  int decoys = 0;
  int early_releases = 0;
  std::vector<int> dropped;

 private:
  SampleSet noise_set(int amp) {
    SampleSet s;
    for (auto &c : s) c = {urand(-amp, amp), urand(-amp, amp)};
    return s;
  }

  std::vector<SampleSet> make_body(const SymSpec &sp) {
    std::vector<SampleSet> body(kN);
    static const int levels[8] = {-7, -5, -3, -1, 1, 3, 5, 7};
    for (int a = 0; a < kAnt; a++) {
      // synthesize random 64-QAM tones at the requested level
      std::vector<std::complex<double>> x(kN);
      if (sp.content == kQam) {
        std::vector<std::complex<double>> f(kN);
        int used = 0;
        for (int k = -64; k < 64; k++) {
          int ak = std::abs(k);
          bool on = sp.bw40 ? (ak >= 2 && ak <= 58) : (ak >= 1 && ak <= 28);
          if (!on) continue;
          f[(k + kN) % kN] = {double(levels[urand(0, 7)]), double(levels[urand(0, 7)])};
          used++;
        }
        double scale = 2048.0 * std::pow(10.0, sp.dbfs / 20.0) * kN / std::sqrt(42.0 * used);
        for (int n = 0; n < kN; n++) {
          std::complex<double> acc = 0;
          for (int k = 0; k < kN; k++) acc += f[k] * std::polar(1.0, 2.0 * M_PI * n * k / kN);
          x[n] = acc * (scale / kN);
        }
      }

      // quantize the QAM signal or fill in the other contents
      for (int n = 0; n < kN; n++) {
        Cplx c{};
        switch (sp.content) {
          case kQam:
            c = {clamp(std::llround(x[n].real()), -2048, 2047), clamp(std::llround(x[n].imag()), -2048, 2047)};
            break;
          case kDcFull: c = {-2048, -2048}; break;
          case kAltFull: c = (n & 1) ? Cplx{-2048, 2047} : Cplx{2047, -2048}; break;
          case kRandFull: c = {urand(0, 1) ? 2047 : -2048, urand(0, 1) ? 2047 : -2048}; break;
          case kTone: {
            // Start at zero phase four samples into the guard interval (the window start) and
            // turn antenna a by j^a, to drive the clamps on +I, +Q, -I and -Q.
            double ph = 2.0 * M_PI * (5 + 7 * a) * (n + 4) / kN + M_PI / 2.0 * a;
            c = {std::llround(sp.tone_amp * std::cos(ph)), std::llround(sp.tone_amp * std::sin(ph))};
            break;
          }
          case kNoise: c = {urand(-2048, 2047), urand(-2048, 2047)}; break;
        }
        body[n][a] = c;
      }
    }
    return body;
  }

  void compute(Symbol &s) {
    // take the window and its energy
    uint64_t energy = 0;
    std::array<std::array<Cplx, kN>, kAnt> x;
    for (int n = 0; n < kN; n++) {
      for (int a = 0; a < kAnt; a++) {
        x[a][n] = stream_[s.win_k + n][a];
        energy += uint64_t(x[a][n].re * x[a][n].re + x[a][n].im * x[a][n].im);
      }
    }
    s.expo = model_expo(energy);

    // run the model and the exact DFT
    for (int a = 0; a < kAnt; a++) {
      Cplx arr[kN];
      model_transform(x[a].data(), arr);
      for (int q = 0; q < kN; q++) {
        int bin = bitrev7(q);
        s.tone[bin][a] = {model_tone(arr[q].re, s.expo), model_tone(arr[q].im, s.expo)};
      }
      for (int k = 0; k < kN; k++) {
        std::complex<double> acc = 0;
        for (int n = 0; n < kN; n++) {
          acc += std::complex<double>(double(x[a][n].re), double(x[a][n].im)) *
                 std::polar(1.0, -2.0 * M_PI * double(n) * double(k) / kN);
        }
        s.exact[k][a] = acc;
      }
    }
    s.computed = true;
  }

  static void put_set(VlWide<3> &w, const SampleSet &s) {
    uint32_t bits[3] = {0, 0, 0};
    for (int a = 0; a < kAnt; a++) {
      uint32_t v = (uint32_t(s[a].re & 0xfff) << 12) | uint32_t(s[a].im & 0xfff);
      for (int b = 0; b < 24; b++) {
        if ((v >> b) & 1) bits[(a * 24 + b) / 32] |= 1u << ((a * 24 + b) % 32);
      }
    }
    for (int i = 0; i < 3; i++) w[i] = bits[i];
  }

  static Cplx get_tone(const VlWide<4> &w, int a) {
    uint32_t v = w[a];
    return {int16_t(v >> 16), int16_t(v & 0xffff)};
  }

  void tick() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    g_cycle++;
  }

  void reset_state() {
    dut_->i_rst_n = 0;
    dut_->i_rot_valid = 0;
    dut_->i_desc_valid = 0;
    dut_->i_tb_release = 0;
    dut_->i_tb_rd_en = 0;
  }

  Config cfg_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_fft_top> dut_;
  std::vector<SampleSet> stream_;
  std::vector<Symbol> syms_;
};

int Bench::run() {
  // arrival cycle of each stream sample
  std::vector<long> arrival(stream_.size(), -1);
  long next_smp_cycle = 0;
  size_t next_k = 0;
  size_t next_desc = 0;
  size_t out_sym = 0;
  int beat_q = 0;
  long last_beat_cycle = -1;
  std::deque<std::pair<long, int>> flushes;
  int flush_next = 0;

  // tone buffer reference state
  enum { kEmpty, kFilling, kFull } tb_state = kEmpty;
  int tb_sym = -1;
  bool drop_due = false;
  int filling_sym = -1;

  // reader
  enum { kIdle, kWait, kRead, kDrain, kHold } rd_state = kIdle;
  long edge_release = -1;
  bool decoy_idle = false;
  bool desc_waiting = false;
  long rd_start = 0;
  std::vector<int> rd_order;
  int rd_pos = 0;
  struct PendingRead {
    long cycle;
    int bin;
    int sym;
  };
  std::deque<PendingRead> rd_pending;

  // reset the unit
  reset_state();
  for (int i = 0; i < 4; i++) tick();
  dut_->i_rst_n = 1;
  int after_reset = 0;

  long max_cycles = cfg_.max_cycles ? cfg_.max_cycles : long(stream_.size()) * cfg_.period_max + 20000;
  long reset_cycle = -1;
  while (out_sym < syms_.size()) {
    if (g_cycle > max_cycles) {
      std::printf("FAIL %s: time-out at cycle %ld with %zu of %zu symbols out\n", cfg_.name.c_str(), g_cycle,
                  out_sym, syms_.size());
      return 1;
    }

    // check o_desc_ready rises in the second cycle after reset
    if (after_reset < 2) {
      CHECK(bool(dut_->o_desc_ready) == (after_reset == 1), "o_desc_ready %d in cycle %d after reset",
            int(dut_->o_desc_ready), after_reset);
      after_reset++;
    }
    // check a flush against its symbol's last sample
    bool tone_valid = dut_->o_tone_valid;
    if (dut_->o_flush_valid && flush_next >= int(syms_.size())) {
      CHECK(false, "flush with no symbol left");
    } else if (dut_->o_flush_valid) {
      flushes.push_back({g_cycle, int(dut_->o_flush_idx)});
      CHECK(int(dut_->o_flush_idx) == syms_[flush_next].idx, "flush of symbol %d, expected %d",
            int(dut_->o_flush_idx), syms_[flush_next].idx);
      long last_arr = arrival[syms_[flush_next].win_k + kN - 1];
      CHECK(last_arr >= 0 && g_cycle > last_arr, "flush of symbol %d before its last sample", flush_next);
      if (last_arr >= 0) {
        int d = int(g_cycle - last_arr);
        flush_delay_min = std::min(flush_delay_min, d);
        flush_delay_max = std::max(flush_delay_max, d);
      }
      const Symbol &fs = syms_[flush_next];
      if (cfg_.reader_edge && rd_state == kHold && edge_release < 0 &&
          (fs.spec.kind == kKindHdr || fs.spec.kind == kKindData)) {
        // Release one cycle before the first beat or in its cycle, which must drop the symbol.
        edge_release = g_cycle + kBeatLat - ((edge_releases & 1) ? 0 : 1);
      }
      flush_next++;
    }

    // check the tone buffer outputs against the reference state
    CHECK(bool(dut_->o_tb_drop) == drop_due, "o_tb_drop %d, expected %d", int(dut_->o_tb_drop), int(drop_due));
    drop_due = false;
    CHECK(bool(dut_->o_tb_sym_valid) == (tb_state == kFull), "o_tb_sym_valid %d in state %d",
          int(dut_->o_tb_sym_valid), int(tb_state));
    {
      int busy = (tb_state == kEmpty) ? 0 : (1 << syms_[tb_sym].bank);
      CHECK(int(dut_->o_tb_bank_busy) == busy, "o_tb_bank_busy %d, expected %d", int(dut_->o_tb_bank_busy), busy);
    }
    if (tb_state == kFull) {
      CHECK(int(dut_->o_tb_sym_idx) == syms_[tb_sym].idx, "o_tb_sym_desc.idx %d, expected %d",
            int(dut_->o_tb_sym_idx), syms_[tb_sym].idx);
      CHECK(int(dut_->o_tb_sym_expo) == syms_[tb_sym].expo, "o_tb_sym_expo %d, expected %d",
            int(dut_->o_tb_sym_expo), syms_[tb_sym].expo);
    }

    // check read data two cycles after the request
    while (!rd_pending.empty() && rd_pending.front().cycle + 2 == g_cycle) {
      int bin = rd_pending.front().bin;
      int rsym = rd_pending.front().sym;
      rd_pending.pop_front();
      for (int a = 0; a < kAnt; a++) {
        Cplx got = get_tone(dut_->o_tb_rd_data, a);
        Cplx exp = syms_[rsym].tone[bin][a];
        CHECK(got.re == exp.re && got.im == exp.im, "tone buffer symbol %d bin %d ant %d: got (%ld,%ld) expected (%ld,%ld)",
              rsym, bin, a, long(got.re), long(got.im), long(exp.re), long(exp.im));
      }
    }

    // check the tone beats and the latency
    if (tone_valid) {
      Symbol &s = syms_[out_sym];
      if (beat_q == 0) {
        CHECK(!flushes.empty() && flushes.back().second == s.idx, "first beat of symbol %d without its flush", s.idx);
        if (!flushes.empty()) {
          int lat = int(g_cycle - flushes.back().first);
          lat_min = std::min(lat_min, lat);
          lat_max = std::max(lat_max, lat);
        }
        long last_arr = arrival[s.win_k + kN - 1];
        CHECK(last_arr >= 0 && g_cycle > last_arr, "first beat of symbol %d before its last sample", s.idx);
        compute(s);
      } else {
        CHECK(g_cycle - last_beat_cycle == 4, "beat %d of symbol %d %ld cycles after the previous one", beat_q, s.idx,
              g_cycle - last_beat_cycle);
      }
      last_beat_cycle = g_cycle;

      // check the descriptor fields and the tones, and sum the SQNR
      CHECK(int(dut_->o_tone_idx) == s.idx, "beat idx %d, expected %d", int(dut_->o_tone_idx), s.idx);
      CHECK(int(dut_->o_tone_kind) == s.spec.kind, "beat kind %d, expected %d", int(dut_->o_tone_kind), s.spec.kind);
      CHECK(int(dut_->o_tone_win) == s.win, "beat win %d, expected %d", int(dut_->o_tone_win), s.win);
      CHECK(int(dut_->o_tone_tag) == s.tag && int(dut_->o_tone_bank) == s.bank, "beat tag or bank of symbol %d", s.idx);
      CHECK(int(dut_->o_tone_expo) == s.expo, "symbol %d expo %d, expected %d", s.idx, int(dut_->o_tone_expo), s.expo);
      int bin = bitrev7(beat_q);
      CHECK(int(dut_->o_tone_bin) == bin, "symbol %d beat %d bin %d, expected %d", s.idx, beat_q, int(dut_->o_tone_bin), bin);
      CHECK(bool(dut_->o_tone_first) == (beat_q == 0) && bool(dut_->o_tone_last) == (beat_q == kN - 1),
            "symbol %d beat %d first/last flags", s.idx, beat_q);
      for (int a = 0; a < kAnt; a++) {
        Cplx got = get_tone(dut_->o_tone_data, a);
        Cplx exp = s.tone[bin][a];
        CHECK(got.re == exp.re && got.im == exp.im, "symbol %d bin %d ant %d: got (%ld,%ld) expected (%ld,%ld)", s.idx,
              bin, a, long(got.re), long(got.im), long(exp.re), long(exp.im));
        if (s.spec.content == kQam && s.spec.dbfs <= -3.0) {
          std::complex<double> t(double(got.re) * std::ldexp(1.0, s.expo), double(got.im) * std::ldexp(1.0, s.expo));
          double sig = std::norm(s.exact[bin][a]);
          double err = std::norm(t - s.exact[bin][a]);
          sqnr_total.sig += sig;
          sqnr_total.err += err;
          SqnrAcc &lv = sqnr_by_level[int(std::lround(s.spec.dbfs))];
          lv.sig += sig;
          lv.err += err;
        }
      }

      // follow the tone buffer rule
      bool buffered = (s.spec.kind == kKindHdr || s.spec.kind == kKindData);
      if (beat_q == 0 && buffered) {
        if (tb_state == kEmpty) {
          tb_state = kFilling;
          tb_sym = int(out_sym);
          filling_sym = int(out_sym);
          accepted++;
        } else {
          drop_due = true;
          drops++;
          dropped.push_back(s.idx);
        }
      }
      if (beat_q == kN - 1) {
        if (tb_state == kFilling && filling_sym == int(out_sym)) tb_state = kFull;
        if (s.spec.content == kQam && s.spec.dbfs <= -3.0) {
          sqnr_total.symbols++;
          SqnrAcc &lv = sqnr_by_level[int(std::lround(s.spec.dbfs))];
          lv.symbols++;
          lv.expo_min = std::min(lv.expo_min, s.expo);
          lv.expo_max = std::max(lv.expo_max, s.expo);
        }
        out_sym++;
        beat_q = 0;
        if (out_sym % 8 == 0 || out_sym == syms_.size()) {
          std::printf("  %s: %zu of %zu symbols checked at cycle %ld\n", cfg_.name.c_str(), out_sym, syms_.size(),
                      g_cycle);
        }
      } else {
        beat_q++;
      }
    }

    // drive the reader for this cycle
    dut_->i_tb_rd_en = 0;
    dut_->i_tb_release = 0;
    if (rd_state == kIdle && dut_->o_tb_sym_valid) {
      rd_state = kWait;
      rd_start = g_cycle + urand(0, cfg_.reader_delay_max);
      rd_order.resize(kN);
      for (int i = 0; i < kN; i++) rd_order[i] = i;
      if (cfg_.reader_shuffle) std::shuffle(rd_order.begin(), rd_order.end(), rng_);
      rd_pos = 0;
    }
    if (rd_state == kWait && g_cycle >= rd_start) rd_state = kRead;
    if (rd_state == kRead && (!cfg_.reader_shuffle || urand(0, 3) != 0)) {
      dut_->i_tb_rd_en = 1;
      dut_->i_tb_rd_bin = rd_order[rd_pos];
      rd_pending.push_back({g_cycle, rd_order[rd_pos], tb_sym});
      if (++rd_pos == kN) rd_state = kDrain;
      if (rd_state == kDrain && cfg_.release_early) {
        // release with the last request while its data is in flight
        dut_->i_tb_release = 1;
        tb_state = kEmpty;
        rd_state = kIdle;
        early_releases++;
      }
    } else if (rd_state == kDrain && rd_pending.empty()) {
      rd_state = cfg_.reader_edge ? kHold : kIdle;
      if (!cfg_.reader_edge) {
        dut_->i_tb_release = 1;
        tb_state = kEmpty;
      }
    } else if (rd_state == kHold && edge_release >= 0 && g_cycle >= edge_release - 7) {
      // re-read up to the release with bin 0 last, which the next symbol writes first
      dut_->i_tb_rd_en = 1;
      dut_->i_tb_rd_bin = (g_cycle == edge_release) ? 0 : urand(1, kN - 1);
      rd_pending.push_back({g_cycle, int(dut_->i_tb_rd_bin), tb_sym});
    }
    if (rd_state == kHold && g_cycle == edge_release) {
      dut_->i_tb_release = 1;
      tb_state = kEmpty;
      rd_state = kIdle;
      edge_release = -1;
      edge_releases++;
    }

    // drive the samples
    dut_->i_rot_valid = 0;
    if (g_cycle >= next_smp_cycle && next_k < stream_.size()) {
      dut_->i_rot_valid = 1;
      put_set(dut_->i_rot_data, stream_[next_k]);
      dut_->i_rot_idx = uint16_t(cfg_.idx0 + next_k);
      arrival[next_k] = g_cycle;
      next_k++;
      next_smp_cycle = g_cycle + urand(cfg_.period_min, cfg_.period_max);
    }

    // send each descriptor once its late offset has passed
    bool offered = false;
    if (decoy_idle) {
      decoy_idle = false;
    } else if (cfg_.decoy && !desc_waiting && next_desc < syms_.size() && !dut_->o_desc_ready && urand(0, 3) == 0) {
      // offer a descriptor while the queue is full and withdraw it next cycle
      offered = true;
      decoy_idle = true;
      decoys++;
      dut_->i_desc_valid = 1;
      dut_->i_desc_kind = kKindData;
      dut_->i_desc_idx = kDecoyIdx;
      dut_->i_desc_win = uint16_t(urand(0, 65535));
    } else if (next_desc < syms_.size()) {
      const Symbol &s = syms_[next_desc];
      long gate_k = s.win_k + s.spec.desc_late;
      if (s.spec.desc_late == 0 || (gate_k < long(stream_.size()) && arrival[gate_k] >= 0)) {
        offered = true;
        dut_->i_desc_valid = 1;
        dut_->i_desc_kind = s.spec.kind;
        dut_->i_desc_idx = s.idx;
        dut_->i_desc_win = s.win;
        dut_->i_desc_tag = s.tag;
        dut_->i_desc_bank = s.bank;
        if (dut_->o_desc_ready) next_desc++;
      }
    }
    if (!offered) dut_->i_desc_valid = 0;
    desc_waiting = offered && !decoy_idle && !dut_->o_desc_ready;

    // reset in mid-traffic and start the run over
    if (cfg_.reset_at_symbol >= 0 && reset_cycle < 0 && flush_next > cfg_.reset_at_symbol) {
      reset_cycle = g_cycle + urand(20, 400);
    }
    if (g_cycle == reset_cycle) {
      reset_state();
      tick();
      for (int i = 0; i < 3; i++) {
        CHECK(!dut_->o_desc_ready && !dut_->o_tone_valid && !dut_->o_flush_valid && !dut_->o_tb_sym_valid &&
                  !dut_->o_tb_drop && dut_->o_tb_bank_busy == 0,
              "outputs active during reset");
        tick();
      }
      dut_->i_rst_n = 1;
      after_reset = 0;
      std::printf("  %s: reset in mid-traffic at cycle %ld, restarting the stream\n", cfg_.name.c_str(), g_cycle);
      cfg_.reset_at_symbol = -1;
      reset_cycle = -1;
      cfg_.idx0 = uint16_t(cfg_.idx0 + 12345);
      // start the new stream with a window on the first sample after reset
      std::vector<SymSpec> specs;
      for (const Symbol &sym : syms_) specs.push_back(sym.spec);
      specs[0].gi = 4;
      specs[0].desc_late = 0;
      cfg_.lead_noise = 0;
      build(specs);
      CHECK(syms_[0].win_k == 0, "first window after reset does not start on the first sample");
      // restart the reference state
      arrival.assign(stream_.size(), -1);
      next_smp_cycle = g_cycle;
      next_k = 0;
      next_desc = 0;
      out_sym = 0;
      beat_q = 0;
      flushes.clear();
      flush_next = 0;
      tb_state = kEmpty;
      tb_sym = -1;
      drop_due = false;
      rd_state = kIdle;
      rd_pending.clear();
      accepted = 0;
      drops = 0;
      dropped.clear();
      sqnr_total = SqnrAcc{};
      sqnr_by_level.clear();
      max_cycles = g_cycle + long(stream_.size()) * cfg_.period_max + 20000;
      continue;
    }

    tick();
    if (Verilated::gotError()) {
      std::printf("FAIL %s: assertion or simulation error\n", cfg_.name.c_str());
      return 1;
    }
  }
  return 0;
}

SymSpec qam(int kind, int gi, bool bw40, double dbfs) {
  return SymSpec{kind, gi, bw40, dbfs, kQam, 0, 0, 0};
}

}  // namespace

int main(int argc, char **argv) {
  std::string scenario = argc > 1 ? argv[1] : "qam";
  uint32_t seed = argc > 2 ? uint32_t(std::strtoul(argv[2], nullptr, 0)) : 1;
  Config cfg;
  cfg.name = scenario;
  std::vector<SymSpec> specs;
  std::printf("tb_fft: scenario %s seed %u\n", scenario.c_str(), seed);

  // set up the scenario
  if (scenario == "qam" || scenario == "reset") {
    // send a preamble-like order of long symbols, then header, training and data
    cfg.measure_sqnr = true;
    specs.push_back(qam(kKindLtf, 64, true, -12));
    specs.push_back(qam(kKindLtf, 0, true, -12));
    specs.push_back(qam(kKindHdr, 32, true, -12));
    specs.push_back(qam(kKindHdr, 32, true, -12));
    for (int i = 0; i < 4; i++) specs.push_back(qam(kKindMtf, 32, true, -12));
    for (int i = 0; i < 16; i++) specs.push_back(qam(kKindData, 32, true, -12));
    for (int i = 0; i < 8; i++) specs.push_back(qam(kKindData, 16, false, -12));
    specs[0].desc_late = 40;
    if (scenario == "reset") cfg.reset_at_symbol = 6;
  } else if (scenario == "levels") {
    cfg.measure_sqnr = true;
    for (double lv : {-3.0, -6.0, -9.0, -12.0, -18.0, -24.0, -30.0}) {
      for (int i = 0; i < 6; i++) specs.push_back(qam(kKindData, 16, i < 4, lv));
    }
  } else if (scenario == "sweep") {
    // Hold the bar from -36 dBFS up and only report the levels below, where it is not met.
    cfg.measure_sqnr = true;
    cfg.sqnr_bar_from_dbfs = -36.0;
    for (double lv : {-30.0, -33.0, -36.0, -39.0, -42.0}) {
      for (int i = 0; i < 6; i++) specs.push_back(qam(kKindData, 16, true, lv));
    }
  } else if (scenario == "late") {
    cfg.expect_drops = true;
    cfg.release_early = true;
    cfg.reader_delay_max = 2600;
    cfg.reader_shuffle = true;
    for (int i = 0; i < 40; i++) specs.push_back(qam(i % 5 == 4 ? kKindMtf : (i % 7 == 0 ? kKindHdr : kKindData), 16, true, -12));
  } else if (scenario == "edge") {
    cfg.reader_edge = true;
    cfg.expect_drops = true;
    for (int i = 0; i < 16; i++) specs.push_back(qam(kKindData, 16, true, -12));
  } else if (scenario == "lookback") {
    cfg.decoy = true;
    cfg.period_min = 10;
    cfg.period_max = 13;
    cfg.idx0 = 65000;
    cfg.reader_shuffle = true;
    for (int i = 0; i < 24; i++) {
      SymSpec sp = qam(kKindData, (i % 3) ? 16 : 32, true, -12);
      if (i % 6 == 0) {
        // Put the last one on the look-back limit, its window start 62 sets before the newest
        // held set.
        sp.gap_before = 300;
        sp.desc_late = (i == 18) ? 63 : 20 + (i % 5) * 9;
      }
      specs.push_back(sp);
    }
  } else if (scenario == "full") {
    cfg.expect_clamp = true;
    Content contents[] = {kDcFull, kAltFull, kRandFull, kNoise, kQam};
    for (int i = 0; i < 5; i++) {
      SymSpec sp = qam(kKindData, 32, true, 0.0);
      sp.content = contents[i];
      specs.push_back(sp);
    }
    for (int amp : {200, 300, 700, 1400}) {
      SymSpec sp = qam(kKindData, 32, true, 0.0);
      sp.content = kTone;
      sp.tone_amp = amp;
      specs.push_back(sp);
    }
  } else {
    std::printf("FAIL: unknown scenario %s\n", scenario.c_str());
    return 1;
  }

  // run and report
  Bench bench(cfg, seed);
  bench.build(specs);
  int rc = bench.run();
  bench.write_coverage("coverage-" + scenario + "-" + std::to_string(seed) + ".dat");
  if (rc == 0 && errors == 0) {
    std::printf("  %s: %zu symbols, %d accepted and %d dropped by the tone buffer\n", scenario.c_str(), specs.size(),
                bench.accepted, bench.drops);
    std::printf("  %s: flush %d to %d cycles after the last window sample, first beat %d to %d cycles after the flush\n",
                scenario.c_str(), bench.flush_delay_min, bench.flush_delay_max, bench.lat_min, bench.lat_max);
    if (bench.lat_min != kBeatLat || bench.lat_max != kBeatLat) {
      std::printf("ERROR: first beat not %d cycles after the flush\n", kBeatLat);
      errors++;
    }
    // Expect a fixed flush delay, because every window here ends with the FIFO otherwise empty.
    if (bench.flush_delay_min != kFlushDelay || bench.flush_delay_max != kFlushDelay) {
      std::printf("ERROR: flush not %d cycles after the last window sample\n", kFlushDelay);
      errors++;
    }
    if (!bench.dropped.empty()) {
      std::printf("  %s: dropped symbols", scenario.c_str());
      for (int i : bench.dropped) std::printf(" %d", i);
      std::printf("\n");
    }
    if (cfg.expect_clamp) {
      std::printf("  %s: %d tone values clamped high and %d low\n", scenario.c_str(), clamp_hits_hi, clamp_hits_lo);
      if (clamp_hits_hi == 0 || clamp_hits_lo == 0) {
        std::printf("ERROR: the tone clamp was not reached\n");
        errors++;
      }
    }
    if (cfg.release_early) {
      std::printf("  %s: %d releases in the cycle of the last read request\n", scenario.c_str(), bench.early_releases);
      if (bench.early_releases == 0) {
        std::printf("ERROR: no early release\n");
        errors++;
      }
    }
    if (cfg.reader_edge) {
      std::printf("  %s: %d releases on the accept edge\n", scenario.c_str(), bench.edge_releases);
      if (bench.edge_releases < 4 || bench.accepted < 3) {
        std::printf("ERROR: too few releases on the accept edge\n");
        errors++;
      }
    }
    if (cfg.decoy) {
      std::printf("  %s: %d descriptors withdrawn while the queue was full\n", scenario.c_str(), bench.decoys);
      if (bench.decoys == 0) {
        std::printf("ERROR: no descriptor was withdrawn\n");
        errors++;
      }
    }
    if (cfg.expect_drops && bench.drops == 0) {
      std::printf("ERROR: the late reader caused no drop\n");
      errors++;
    }
    if (cfg.measure_sqnr) {
      // count the symbols sent at each level
      std::map<int, int> sent;
      for (const SymSpec &sp : specs) {
        if (sp.content == kQam && sp.dbfs <= -3.0) sent[int(std::lround(sp.dbfs))]++;
      }
      for (const auto &kv : sent) {
        int got = bench.sqnr_by_level.count(kv.first) ? bench.sqnr_by_level[kv.first].symbols : 0;
        if (got != kv.second) {
          std::printf("ERROR: %d of %d 64-QAM symbols measured at %d dBFS\n", got, kv.second, kv.first);
          errors++;
        }
      }

      // compare each level with the bar
      for (const auto &kv : bench.sqnr_by_level) {
        double db = 10.0 * std::log10(kv.second.sig / kv.second.err);
        bool held = kv.first >= cfg.sqnr_bar_from_dbfs;
        std::printf("  %s: SQNR %.1f dB over %d 64-QAM symbols at %d dBFS, exponent %d to %d%s\n", scenario.c_str(), db,
                    kv.second.symbols, kv.first, kv.second.expo_min, kv.second.expo_max,
                    held ? "" : ", below the required range, not checked");
        if (held && !(db >= kSqnrBarDb)) {
          std::printf("ERROR: SQNR %.1f dB below %d dB at %d dBFS\n", db, kSqnrBarDb, kv.first);
          errors++;
        }
      }
      if (bench.sqnr_total.symbols == 0) {
        std::printf("ERROR: no 64-QAM symbol was measured\n");
        errors++;
      }
    }
  }
  if (rc != 0 || errors != 0) {
    std::printf("FAIL tb_fft %s seed %u (%d errors)\n", scenario.c_str(), seed, errors);
    return 1;
  }
  std::printf("PASS tb_fft %s seed %u\n", scenario.c_str(), seed);
  return 0;
}
