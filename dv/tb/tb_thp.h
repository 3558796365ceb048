// ============================================================================
// tb_thp.h : reference precoder and slicer arithmetic
// ============================================================================

#ifndef TB_THP_H
#define TB_THP_H

#include <array>
#include <cmath>
#include <cstdint>
#include <string>

namespace tb {

constexpr int kThpTaps = 48;
constexpr int kLookTaps = 50;

inline int64_t wrap_signed(int64_t value, int width) {
  const int64_t span = int64_t(1) << width;
  int64_t v = value & (span - 1);
  if (v >= span / 2) v -= span;
  return v;
}

inline int64_t floor_shift(int64_t value, int shift) {
  return value >> shift;  // arithmetic on the targets in use
}

// ============================================================================
// Look-ahead precoder, integer recursion
// ============================================================================

class Precoder {
 public:
  Precoder() { set_taps({}); }

  void set_taps(const std::array<int, kThpTaps + 1>& taps) {
    for (int k = 0; k <= kThpTaps; ++k) b_[k] = taps[k];
    b_[0] = 8192;
    auto b = [&](int k) -> int64_t { return (k >= 0 && k <= kThpTaps) ? b_[k] : 0; };
    n2_ = (b(1) * b(1) + (1 << 14)) >> 15;
    c_.fill(0);
    for (int k = 2; k <= kLookTaps; ++k)
      c_[k] = floor_shift(b(k) * 8192 - b(1) * b(k - 1) + n2_ * b(k - 2) + 512, 10);
    clear();
  }

  void clear() {
    x_.fill(0);
    e1_ = 0;
    e2_ = 0;
  }

  // one symbol at level a, returns the DAC code
  int step(int level) {
    const int64_t u_pre = prefold(level);
    const int64_t r = wrap_signed(floor_shift(u_pre + (1 << 21), 22), 14);
    const int64_t code = wrap_signed(r, 10);
    const int64_t fold = wrap_signed(((r >> 10) & 0xF) + ((r >> 9) & 1), 4);
    const int64_t extended = level - 32 * fold;
    const int64_t fine = wrap_signed(floor_shift(u_pre + (1 << 15), 16), 20);
    const int64_t fed_back = wrap_signed(fine - 65536 * fold, 17);
    for (int k = kLookTaps; k > 1; --k) x_[k] = x_[k - 1];
    x_[1] = fed_back;
    e2_ = e1_;
    e1_ = extended;
    last_r_ = r;
    last_e_ = extended;
    return static_cast<int>(code);
  }

  // pre-fold value that level would give, rounded to the DAC grid, state kept
  int64_t rounded_prefold(int level) const {
    return wrap_signed(floor_shift(prefold(level) + (1 << 21), 22), 14);
  }

  int64_t last_r() const { return last_r_; }
  int64_t last_e() const { return last_e_; }
  int64_t n2() const { return n2_; }

 private:
  // U in units of 2^-27 level, modulo 2^36, on the fed-back fine values
  int64_t prefold(int level) const {
    int64_t u = int64_t(level) * (int64_t(1) << 27) - (b_[1] * e1_) * 16384 + (n2_ * e2_) * 16384;
    for (int k = 2; k <= kLookTaps; ++k) u -= c_[k] * x_[k];
    return wrap_signed(u, 36);
  }

  std::array<int64_t, kThpTaps + 1> b_{};
  std::array<int64_t, kLookTaps + 1> c_{};
  std::array<int64_t, kLookTaps + 1> x_{};  // x_[j] is Xf[n - j] after the shift
  int64_t n2_ = 0;
  int64_t e1_ = 0;
  int64_t e2_ = 0;
  int64_t last_r_ = 0;
  int64_t last_e_ = 0;
};

// ============================================================================
// Direct-form precoder in double precision
// ============================================================================

class DirectPrecoder {
 public:
  void set_taps(const std::array<int, kThpTaps + 1>& taps) {
    for (int k = 1; k <= kThpTaps; ++k) b_[k] = taps[k] / 8192.0;
    clear();
  }
  void clear() { x_.fill(0.0); }

  int step(int level) {
    double value = level;
    for (int k = 1; k <= kThpTaps; ++k) value -= b_[k] * x_[k];
    int64_t code = static_cast<int64_t>(std::floor(32.0 * value + 0.5));
    code = ((code + 512) & 1023) - 512;
    for (int k = kThpTaps; k > 1; --k) x_[k] = x_[k - 1];
    x_[1] = code / 32.0;
    return static_cast<int>(code);
  }

 private:
  std::array<double, kThpTaps + 1> b_{};
  std::array<double, kThpTaps + 1> x_{};
};

// ============================================================================
// Partner side of the export stream
// ============================================================================

// Collects the exported words in pair then tap order. A set counts only when
// its last word arrives in order, so a set cut short by an abort or a reset
// is discarded, as the partner must do.
class ExportReceiver {
 public:
  static constexpr int kWords = 4 * kThpTaps;

  // one cycle of the port, after the outputs settled; true when a set completed
  bool cycle(uint64_t now, bool valid, bool ready, int pair, int tap, int coef, bool last) {
    if (held_ && valid && !same(pair, tap, coef, last))
      fail(now, "word changed while ex_ready_i was low");
    held_ = valid && !ready;
    held_pair_ = pair;
    held_tap_ = tap;
    held_coef_ = coef;
    held_last_ = last;
    if (!valid) {
      if (next_ > 0) gap_ = true;
      return false;
    }
    if (!ready) return false;

    if (pair < 0 || pair > 3 || tap < 1 || tap > kThpTaps) {
      fail(now, "pair " + std::to_string(pair) + " tap " + std::to_string(tap) + " outside the set");
      return false;
    }

    // ex_valid_o falls in mid-set only on an abort, so the next word begins a new set
    const int index = pair * kThpTaps + tap - 1;
    if (gap_ && index != 0) fail(now, "word " + std::to_string(index) + " after ex_valid_o fell in mid-set");
    if (index == 0 && next_ > 0) ++discarded_;
    if (index == 0) next_ = 0;
    gap_ = false;
    if (index != next_) fail(now, "word " + std::to_string(index) + " where word " + std::to_string(next_) + " was due");
    if (last != (index == kWords - 1)) fail(now, "ex_last_o wrong on word " + std::to_string(index));
    building_[pair][tap] = coef;
    ++words_;
    ++next_;
    if (next_ < kWords) return false;
    taps_ = building_;
    ++complete_;
    next_ = 0;
    return true;
  }

  // reset or abort seen by the partner: the open set is dropped
  void abandon() {
    if (next_ > 0) ++discarded_;
    next_ = 0;
    gap_ = false;
    held_ = false;
  }

  const std::array<std::array<int, kThpTaps + 1>, 4>& taps() const { return taps_; }
  int complete() const { return complete_; }
  int discarded() const { return discarded_; }
  int open_words() const { return next_; }
  uint64_t words() const { return words_; }
  const std::string& error() const { return error_; }

 private:
  bool same(int pair, int tap, int coef, bool last) const {
    return pair == held_pair_ && tap == held_tap_ && coef == held_coef_ && last == held_last_;
  }
  void fail(uint64_t now, const std::string& text) {
    if (error_.empty()) error_ = "cycle " + std::to_string(now) + " export stream: " + text;
  }

  std::array<std::array<int, kThpTaps + 1>, 4> building_{};
  std::array<std::array<int, kThpTaps + 1>, 4> taps_{};
  int next_ = 0;
  bool gap_ = false;
  bool held_ = false;
  int held_pair_ = 0;
  int held_tap_ = 0;
  int held_coef_ = 0;
  bool held_last_ = false;
  int complete_ = 0;
  int discarded_ = 0;
  uint64_t words_ = 0;
  std::string error_;
};

// ============================================================================
// Modulo slicer
// ============================================================================

struct Decision {
  int level;
  int index;
  int error;
};

inline Decision slice_data(int q) {
  Decision d;
  const int qq = static_cast<int>(wrap_signed(q, 12));
  d.level = 2 * static_cast<int>(floor_shift(qq, 8)) + 1;
  d.index = ((qq >> 8) & 0xF) ^ 0x8;
  d.error = qq - 128 * d.level;
  return d;
}

inline Decision slice_pam2(int q) {
  Decision d;
  d.level = q >= 0 ? 9 : -9;
  d.index = q >= 0 ? 1 : 0;
  d.error = q - 128 * d.level;
  return d;
}

}  // namespace tb

#endif
