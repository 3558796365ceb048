// ============================================================================
// tb_thp_pair.cpp : precoder pair netlist against the recursion
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vdk_thp_pair.h"
#include "thp_model.h"
#include "verilated.h"

#ifndef TB_LANES
#error "TB_LANES must give the Lanes parameter"
#endif
#ifndef TB_TAPS
#error "TB_TAPS must give the Taps parameter"
#endif

namespace {

// ============================================================================
// Sizes and latencies
// ============================================================================

constexpr int kLanes    = TB_LANES;
constexpr int kTaps     = TB_TAPS;
constexpr int kLookTaps = kTaps + 2;
constexpr int kCWidth   = 21;
constexpr int kN2Width  = 13;
constexpr int kDacWidth = 10;

// The recursion runs in the clock after valid_i and both codes leave from
// registers, so they are due two clocks after the vector. The late DAC stage
// adds the 4 clocks by which the 2.5G DAC delay exceeds the other rates.
constexpr int kHistLatency    = 2;
constexpr int kDacLatency     = 2;
constexpr int kDacLateLatency = 6;

constexpr int64_t kWatchdog  = 60000;
constexpr int     kShowFirst = 12;

static_assert(kTaps <= 48, "the model holds 48 taps");

// ============================================================================
// Bit access on Verilator signals
// ============================================================================

template <typename T>
void set_bits(T& value, int lo, int width, uint64_t field) {
  const uint64_t mask = ((uint64_t(1) << width) - 1) << lo;
  value = T((uint64_t(value) & ~mask) | ((field << lo) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& value, int lo, int width, uint64_t field) {
  for (int i = 0; i < width; ++i) {
    const int bit = lo + i;
    const uint32_t mask = uint32_t(1) << (bit % 32);
    if ((field >> i) & 1) value[bit / 32] |= mask;
    else value[bit / 32] &= ~mask;
  }
}

template <typename T>
uint64_t get_bits(const T& value, int lo, int width) {
  return (uint64_t(value) >> lo) & ((uint64_t(1) << width) - 1);
}

// ============================================================================
// Reference recursion at Taps taps
// ============================================================================

int64_t floor_shift(int64_t value, int shift) {
  const int64_t div = int64_t(1) << shift;
  int64_t q = value / div;
  if (value % div != 0 && value < 0) q -= 1;
  return q;
}

int64_t wrap(int64_t value, int bits) {
  const int64_t mod = int64_t(1) << bits;
  int64_t v = value & (mod - 1);
  if (v >= mod / 2) v -= mod;
  return v;
}

struct LookSet {
  int64_t b1 = 0;
  int64_t n2 = 0;
  int64_t c[kLookTaps + 1] = {};   // c[2 .. LookTaps]
};

// B0 = 8192 and Bk = 0 beyond the last tap, as for the 48-tap set
LookSet prepare(const int16_t taps[kTaps + 1]) {
  int64_t big[kLookTaps + 1] = {};
  big[0] = 8192;
  for (int k = 1; k <= kTaps; ++k) big[k] = taps[k];
  LookSet set;
  set.b1 = big[1];
  set.n2 = (set.b1 * set.b1 + (int64_t(1) << 14)) >> 15;
  for (int k = 2; k <= kLookTaps; ++k)
    set.c[k] = floor_shift(big[k] * 8192 - set.b1 * big[k - 1] + set.n2 * big[k - 2] + 512, 10);
  return set;
}

struct Step {
  int64_t u, r, w, xf;
  int     x;
};

class Reference {
 public:
  void clear() {
    for (auto& v : xf_) v = 0;
    e_[1] = e_[2] = 0;
  }

  Step step(int level, const LookSet& set) {
    int64_t u = int64_t(level) * (int64_t(1) << 27);
    u -= set.b1 * e_[1] * 16384;
    u += set.n2 * e_[2] * 16384;
    for (int k = 2; k <= kLookTaps; ++k) u -= set.c[k] * xf_[k];
    u = wrap(u, 36);

    Step s;
    s.u = u;
    s.r = wrap(floor_shift(u + (int64_t(1) << 21), 22), 14);
    const int64_t bits = s.r & 0x3FFF;
    s.x = int(wrap(bits, 10));
    s.w = wrap(((bits >> 10) & 0xF) + ((bits >> 9) & 1), 4);
    const int64_t rf = wrap(floor_shift(u + (int64_t(1) << 15), 16), 20);
    s.xf = wrap(rf - s.w * 65536, 17);

    for (int k = kLookTaps; k > 1; --k) xf_[k] = xf_[k - 1];
    xf_[1] = s.xf;
    e_[2] = e_[1];
    e_[1] = level - 32 * s.w;
    return s;
  }

 private:
  int64_t xf_[kLookTaps + 1] = {};
  int64_t e_[3] = {};
};

// ============================================================================
// Bench
// ============================================================================

struct Expect {
  int64_t due;
  bool    dac;
  int64_t vector;
  int     level[kLanes];
  int     code[kLanes];
};

class Bench {
 public:
  Bench() : top_(new Vdk_thp_pair), rng_(20260121) {}

  int run();

 private:
  void tick();
  void check_outputs();
  void idle(int cycles);
  void vector(bool data);
  void segment_gap(int cycles);
  void set_prep(const int16_t taps[kTaps + 1], bool cross_check);
  void load(bool ready);
  void random_taps(int16_t taps[kTaps + 1], int b1_span, int span);
  int  random_level();

  std::unique_ptr<Vdk_thp_pair> top_;
  std::mt19937_64 rng_;
  int64_t now_ = 0;
  int     period_ = 1;
  bool    late_ = false;

  LookSet prep_;
  LookSet live_;
  bool    have_prep_ = false;
  Reference ref_;
  dk::ThpSet model_prep_ = dk::thp_zero_set();
  dk::ThpSet model_live_ = dk::thp_zero_set();
  dk::ThpPrecoder model_;

  std::deque<Expect> pending_;
  int64_t vectors_ = 0;
  int64_t checks_ = 0;
  int64_t errors_ = 0;
  int64_t ref_errors_ = 0;
  int64_t folds_ = 0;
  int64_t edges_ = 0;
};

void Bench::tick() {
  top_->clk_i = 0;
  top_->eval();
  check_outputs();
  top_->clk_i = 1;
  top_->eval();
  ++now_;
  if (now_ > kWatchdog) {
    std::printf("FAIL gl-unit dk_thp_pair: cycle watchdog at %lld\n", (long long)now_);
    std::exit(1);
  }
}

void Bench::check_outputs() {
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->due > now_) {
      ++it;
      continue;
    }
    if (it->due < now_) {
      std::printf("FAIL gl-unit dk_thp_pair: vector %lld not checked\n", (long long)it->vector);
      ++errors_;
      it = pending_.erase(it);
      continue;
    }
    const auto& port = it->dac ? top_->dac_code_o : top_->hist_code_o;
    for (int l = 0; l < kLanes; ++l) {
      const int seen = int(wrap(int64_t(get_bits(port, l * kDacWidth, kDacWidth)), kDacWidth));
      ++checks_;
      if (seen != it->code[l]) {
        if (errors_ < kShowFirst)
          std::printf("MISMATCH cycle %lld vector %lld lane %d %s: level %d expected %d seen %d\n",
                      (long long)now_, (long long)it->vector, l,
                      it->dac ? "dac_code_o" : "hist_code_o", it->level[l], it->code[l], seen);
        ++errors_;
      }
    }
    it = pending_.erase(it);
  }
}

int Bench::random_level() {
  // an underrun symbol now and then
  if (rng_() % 50 == 0) return 0;
  return 2 * int(rng_() % 16) - 15;
}

// ----------------------------------------------------------------------------
// Stimulus steps
// ----------------------------------------------------------------------------

// Cycles without a vector carry random levels and bypass codes, which the
// pair must ignore.
void Bench::idle(int cycles) {
  for (int i = 0; i < cycles; ++i) {
    top_->valid_i = 0;
    top_->load_i = 0;
    top_->flush_i = 0;
    for (int l = 0; l < kLanes; ++l) {
      set_bits(top_->level_i, l * 5, 5, rng_());
      set_bits(top_->bypass_i, l * kDacWidth, kDacWidth, rng_());
    }
    tick();
  }
}

void Bench::vector(bool data) {
  Expect hist;
  hist.due = now_ + kHistLatency;
  hist.dac = false;
  hist.vector = vectors_++;

  top_->valid_i = 1;
  top_->data_i = data;
  top_->load_i = 0;
  top_->flush_i = 0;
  for (int l = 0; l < kLanes; ++l) {
    const int level = data ? random_level() : 0;
    const int bypass = int(wrap(int64_t(rng_()), kDacWidth));
    set_bits(top_->level_i, l * 5, 5, uint64_t(level));
    set_bits(top_->bypass_i, l * kDacWidth, kDacWidth, uint64_t(bypass));
    hist.level[l] = level;
    if (data) {
      const Step s = ref_.step(level, live_);
      const int model = model_.step(level, model_live_);
      if (model != s.x) {
        if (ref_errors_ < kShowFirst)
          std::printf("REFERENCE vector %lld lane %d: bench %d, C++ model %d\n",
                      (long long)hist.vector, l, s.x, model);
        ++ref_errors_;
      }
      hist.code[l] = s.x;
      if (s.w != 0) ++folds_;
      if (s.x == -512 || s.x == 511) ++edges_;
    } else {
      hist.code[l] = bypass;
    }
  }
  if (!data) {
    ref_.clear();
    model_.clear();
  }

  Expect dac = hist;
  dac.due = now_ + (late_ ? kDacLateLatency : kDacLatency);
  dac.dac = true;
  pending_.push_back(hist);
  pending_.push_back(dac);
  tick();
  idle(period_ - 1);
}

// Lets every vector in flight leave, then flushes.
void Bench::segment_gap(int cycles) {
  idle(cycles);
  top_->flush_i = 1;
  tick();
  top_->flush_i = 0;
  ref_.clear();
  model_.clear();
  idle(2);
}

void Bench::random_taps(int16_t taps[kTaps + 1], int b1_span, int span) {
  taps[0] = 0;
  taps[1] = int16_t(int(rng_() % (2 * b1_span + 1)) - b1_span);
  for (int k = 2; k <= kTaps; ++k) taps[k] = int16_t(int(rng_() % (2 * span + 1)) - span);
}

void Bench::set_prep(const int16_t taps[kTaps + 1], bool cross_check) {
  prep_ = prepare(taps);
  top_->prep_b1_i = uint16_t(prep_.b1);
  top_->prep_n2_i = uint16_t(prep_.n2);
  for (int k = 2; k <= kLookTaps; ++k)
    set_bits(top_->prep_c_i, (k - 2) * kCWidth, kCWidth, uint64_t(prep_.c[k]));

  // the same set through the 48-tap model, taps beyond Taps zero
  int16_t padded[48] = {};
  for (int k = 1; k <= kTaps; ++k) padded[k - 1] = taps[k];
  model_prep_ = dk::thp_prepare(padded);
  if (cross_check) {
    bool same = model_prep_.n2 == prep_.n2 && model_prep_.b[1] == prep_.b1;
    for (int k = 2; k <= 50; ++k) same = same && model_prep_.c[k] == (k <= kLookTaps ? prep_.c[k] : 0);
    if (!same) {
      std::printf("REFERENCE look-ahead set differs from the C++ model\n");
      ++ref_errors_;
    }
  }
  std::printf("set B1..B%d =", kTaps);
  for (int k = 1; k <= kTaps; ++k) std::printf(" %d", taps[k]);
  std::printf(", N2 %lld, C2..C%d =", (long long)prep_.n2, kLookTaps);
  for (int k = 2; k <= kLookTaps; ++k) std::printf(" %lld", (long long)prep_.c[k]);
  std::printf("\n");
  if (prep_.n2 >= (1 << kN2Width)) {
    std::printf("REFERENCE N2 %lld does not fit %d bits\n", (long long)prep_.n2, kN2Width);
    ++ref_errors_;
  }
}

// A pair whose set is not ready takes the all-zero set.
void Bench::load(bool ready) {
  top_->valid_i = 0;
  top_->load_i = 1;
  top_->load_ready_i = ready;
  tick();
  top_->load_i = 0;
  top_->load_ready_i = 0;
  live_ = ready ? prep_ : LookSet();
  model_live_ = ready ? model_prep_ : dk::thp_zero_set();
  ref_.clear();
  model_.clear();
}

// ----------------------------------------------------------------------------
// The test
// ----------------------------------------------------------------------------

int Bench::run() {
  int16_t taps[kTaps + 1];

  // reset
  top_->rst_ni = 0;
  top_->flush_i = 0;
  top_->load_i = 0;
  top_->load_ready_i = 0;
  top_->valid_i = 0;
  top_->data_i = 0;
  top_->dac_load_i = 1;
  top_->dac_late_i = 0;
  for (int i = 0; i < 4; ++i) tick();
  top_->rst_ni = 1;
  idle(4);

  // 10G, a vector every clock
  period_ = 1;
  for (int i = 0; i < 64; ++i) vector(false);
  random_taps(taps, 12000, 4096);
  set_prep(taps, true);
  idle(3);
  load(true);
  idle(2);
  top_->data_i = 1;
  for (int i = 0; i < 4000; ++i) vector(true);
  for (int i = 0; i < 16; ++i) vector(false);
  segment_gap(12);

  // 5G, full-range taps, the preparation moving on after the load
  period_ = 2;
  top_->data_i = 0;
  for (int i = 0; i < 16; ++i) vector(false);
  random_taps(taps, 16383, 32767);
  set_prep(taps, true);
  load(true);
  top_->data_i = 1;
  idle(1);
  random_taps(taps, 16383, 32767);
  set_prep(taps, false);
  for (int i = 0; i < 2000; ++i) vector(true);

  // set not ready at the entry, B = 1
  period_ = 1;
  idle(4);
  top_->data_i = 0;
  for (int i = 0; i < 8; ++i) vector(false);
  load(false);
  top_->data_i = 1;
  for (int i = 0; i < 500; ++i) vector(true);
  segment_gap(12);

  // 2.5G, late DAC stage, tap 1 at its limit
  period_ = 4;
  top_->dac_late_i = 1;
  late_ = true;
  top_->data_i = 0;
  for (int i = 0; i < 16; ++i) vector(false);
  random_taps(taps, 0, 6000);
  taps[1] = (rng_() & 1) ? 16383 : -16383;
  set_prep(taps, true);
  load(true);
  top_->data_i = 1;
  for (int i = 0; i < 1000; ++i) vector(true);
  top_->data_i = 0;
  for (int i = 0; i < 8; ++i) vector(false);
  idle(12);

  if (!pending_.empty()) {
    std::printf("FAIL gl-unit dk_thp_pair: %zu expectations left unchecked\n", pending_.size());
    ++errors_;
  }

  std::printf("vectors %lld, code checks %lld, mismatches %lld, reference disagreements %lld, "
              "folded symbols %lld, codes at the fold edges %lld, cycles %lld\n",
              (long long)vectors_, (long long)checks_, (long long)errors_, (long long)ref_errors_,
              (long long)folds_, (long long)edges_, (long long)now_);
  if (errors_ == 0 && ref_errors_ == 0 && checks_ > 0) {
    std::printf("PASS gl-unit dk_thp_pair\n");
    return 0;
  }
  std::printf("FAIL gl-unit dk_thp_pair\n");
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}
