// ============================================================================
// tb_thp.h : reference precoder and slicer arithmetic
// ============================================================================

#ifndef TB_THP_H
#define TB_THP_H

#include <array>
#include <cmath>
#include <cstdint>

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
      c_[k] = floor_shift(b(k) * 8192 - b(1) * b(k - 1) + n2_ * b(k - 2) + 4096, 13);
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
    const int64_t r = wrap_signed(floor_shift(u_pre + 4096, 13), 14);
    const int64_t code = wrap_signed(r, 10);
    const int64_t fold = wrap_signed(((r >> 10) & 0xF) + ((r >> 9) & 1), 4);
    const int64_t extended = level - 32 * fold;
    for (int k = kLookTaps; k > 1; --k) x_[k] = x_[k - 1];
    x_[1] = code;
    e2_ = e1_;
    e1_ = extended;
    last_r_ = r;
    last_e_ = extended;
    return static_cast<int>(code);
  }

  // pre-fold value that level would give, rounded to the DAC grid, state kept
  int64_t rounded_prefold(int level) const {
    return wrap_signed(floor_shift(prefold(level) + 4096, 13), 14);
  }

  int64_t last_r() const { return last_r_; }
  int64_t last_e() const { return last_e_; }
  int64_t n2() const { return n2_; }

 private:
  int64_t prefold(int level) const {
    int64_t u = int64_t(level) * (1 << 18) - (b_[1] * e1_) * 32 + (n2_ * e2_) * 32;
    for (int k = 2; k <= kLookTaps; ++k) u -= c_[k] * x_[k];
    return wrap_signed(u, 27);
  }

  std::array<int64_t, kThpTaps + 1> b_{};
  std::array<int64_t, kLookTaps + 1> c_{};
  std::array<int64_t, kLookTaps + 1> x_{};  // x_[j] is X[n - j] after the shift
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
