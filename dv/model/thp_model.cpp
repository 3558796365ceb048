// ============================================================================
// thp_model.cpp : bit-exact Tomlinson-Harashima precoder model
// ============================================================================

#include "thp_model.h"

#include <cstring>

namespace dk {

namespace {

constexpr int kTaps     = 48;
constexpr int kLookTaps = 50;

// floor(value / 2^shift) without relying on signed shift behaviour
int64_t shift_floor(int64_t value, int shift) {
  const int64_t div = int64_t(1) << shift;
  int64_t q = value / div;
  if ((value % div) != 0 && value < 0) q -= 1;
  return q;
}

// two's complement value of the low bits
int64_t wrap(int64_t value, int bits) {
  const int64_t mod = int64_t(1) << bits;
  int64_t v = value & (mod - 1);
  if (v >= (mod >> 1)) v -= mod;
  return v;
}

}  // namespace

// ----------------------------------------------------------------------------
// Set preparation
// ----------------------------------------------------------------------------

ThpSet thp_prepare(const int16_t taps[48]) {
  int64_t big_b[kLookTaps + 1];
  big_b[0] = 8192;
  for (int k = 1; k <= kTaps; ++k) big_b[k] = taps[k - 1];
  big_b[49] = 0;
  big_b[50] = 0;

  ThpSet set;
  std::memset(&set, 0, sizeof(set));
  for (int k = 1; k <= kTaps; ++k) set.b[k] = int32_t(big_b[k]);

  const int64_t b1 = big_b[1];
  const int64_t n2 = (b1 * b1 + (int64_t(1) << 14)) >> 15;   // non-negative
  set.n2 = int32_t(n2);

  for (int k = 2; k <= kLookTaps; ++k) {
    const int64_t sum = big_b[k] * 8192 - b1 * big_b[k - 1] + n2 * big_b[k - 2] + 512;
    set.c[k] = int32_t(shift_floor(sum, 10));
  }
  return set;
}

ThpSet thp_zero_set() {
  ThpSet set;
  std::memset(&set, 0, sizeof(set));
  return set;
}

// ----------------------------------------------------------------------------
// Recursion
// ----------------------------------------------------------------------------

void ThpPrecoder::clear() {
  std::memset(xf_, 0, sizeof(xf_));
  std::memset(e_, 0, sizeof(e_));
  std::memset(&last_, 0, sizeof(last_));
}

int16_t ThpPrecoder::step(int level, const ThpSet& set) {
  int64_t u = int64_t(level) * (int64_t(1) << 27);
  u -= (int64_t(set.b[1]) * e_[1]) * 16384;
  u += (int64_t(set.n2) * e_[2]) * 16384;
  for (int k = 2; k <= kLookTaps; ++k) u -= int64_t(set.c[k]) * xf_[k];
  u = wrap(u, 36);

  // DAC code and fold count
  const int64_t r = wrap(shift_floor(u + (int64_t(1) << 21), 22), 14);
  const int64_t r_bits = r & 0x3FFF;
  const int64_t x = wrap(r_bits, 10);
  const int64_t w = wrap(((r_bits >> 10) & 0xF) + ((r_bits >> 9) & 1), 4);
  const int64_t e = int64_t(level) - 32 * w;

  // fine value, folded with the fold count of the DAC code
  const int64_t rf = wrap(shift_floor(u + (int64_t(1) << 15), 16), 20);
  const int64_t xf = wrap(wrap(rf - w * 65536, 20), 17);

  for (int k = kLookTaps; k > 1; --k) xf_[k] = xf_[k - 1];
  xf_[1] = int32_t(xf);
  e_[2] = e_[1];
  e_[1] = int32_t(e);

  last_.u  = u;
  last_.r  = int32_t(r);
  last_.w  = int32_t(w);
  last_.e  = int32_t(e);
  last_.xf = int32_t(xf);
  last_.x  = int16_t(x);
  return int16_t(x);
}

// ----------------------------------------------------------------------------
// Index mapping
// ----------------------------------------------------------------------------

int thp_level(uint8_t idx, int mode, bool valid) {
  if (!valid) return 0;
  switch (mode) {
    case 1:
    case 2:  return (idx & 1) ? 9 : -9;
    case 3:  return 2 * int(idx & 0xF) - 15;
    default: return 0;
  }
}

}  // namespace dk
