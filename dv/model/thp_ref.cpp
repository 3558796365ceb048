// ============================================================================
// thp_ref.cpp : double-precision direct-form THP and decoder check
// ============================================================================

#include "thp_ref.h"

#include <cmath>

namespace dk {

double thp_fold(double value) {
  return value - 32.0 * std::floor((value + 16.0) / 32.0);
}

// ----------------------------------------------------------------------------
// Direct form precoder
// ----------------------------------------------------------------------------

ThpDirect::ThpDirect(const int16_t taps[48]) {
  b_[0] = 1.0;
  for (int k = 1; k <= 48; ++k) b_[k] = taps[k - 1] / 8192.0;
  clear();
}

void ThpDirect::clear() { x_.assign(48, 0.0); }

double ThpDirect::step(int level) {
  double v = level;
  for (int k = 1; k <= 48; ++k) v -= b_[k] * x_[k - 1];
  const double x = thp_fold(v);
  x_.insert(x_.begin(), x);
  x_.pop_back();
  return x;
}

// ----------------------------------------------------------------------------
// Decoder
// ----------------------------------------------------------------------------

ThpDecoder::ThpDecoder(const int16_t taps[48]) {
  b_[0] = 1.0;
  for (int k = 1; k <= 48; ++k) b_[k] = taps[k - 1] / 8192.0;
  clear();
}

void ThpDecoder::clear() { x_.assign(48, 0.0); }

double ThpDecoder::step(int16_t code, int level) { return step_value(code / 32.0, level); }

double ThpDecoder::step_value(double x, int level) {
  double y = x;
  for (int k = 1; k <= 48; ++k) y += b_[k] * x_[k - 1];
  x_.insert(x_.begin(), x);
  x_.pop_back();
  return thp_fold(y - level);
}

// ----------------------------------------------------------------------------
// Rounding bound
// ----------------------------------------------------------------------------

ThpBound thp_bound(const int16_t taps[48]) {
  double b[51];
  b[0] = 1.0;
  for (int k = 1; k <= 48; ++k) b[k] = taps[k - 1] / 8192.0;
  b[49] = 0.0;
  b[50] = 0.0;

  // n2 on the 2^-13 grid, rounded half up from b1^2 / 4
  const double b1 = b[1];
  const double n2 = std::floor(b1 * b1 / 4.0 * 8192.0 + 0.5) / 8192.0;

  // sum |h| of 1/N(z); the double root at b1/2 decays as k p^k
  double sum_h = 0.0;
  double h1 = 0.0, h2 = 0.0;
  bool decayed = false;
  for (int n = 0; n < 1000000 && !decayed; ++n) {
    const double h = (n == 0 ? 1.0 : 0.0) + b1 * h1 - n2 * h2;
    sum_h += std::fabs(h);
    h2 = h1;
    h1 = h;
    decayed = n > 64 && std::fabs(h1) < 1e-15 && std::fabs(h2) < 1e-15;
  }

  // look-ahead coefficients B N rounded to 2^-16
  double sum_d = 0.0;
  for (int k = 2; k <= 50; ++k) {
    const double exact = b[k] - b1 * b[k - 1] + n2 * b[k - 2];
    const double rounded = std::floor(exact * 65536.0 + 0.5) / 65536.0;
    sum_d += std::fabs(rounded - exact);
  }

  // The DAC code differs from the fed-back value by at most 1/64 level, and
  // that difference reaches the partner through B(z) alone.
  double sum_b = 1.0;
  for (int k = 1; k <= 48; ++k) sum_b += std::fabs(b[k]);
  const double dac_term = sum_b / 64.0;

  ThpBound bound;
  bound.sum_h = sum_h;
  bound.stated = sum_h / 4096.0 + dac_term;
  bound.full = sum_h * (1.0 / 4096.0 + 16.02 * sum_d) + dac_term;
  bound.valid = decayed;
  return bound;
}

}  // namespace dk
