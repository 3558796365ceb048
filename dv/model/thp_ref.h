// ============================================================================
// thp_ref.h : double-precision direct-form THP and decoder check
// ============================================================================

#ifndef THP_REF_H
#define THP_REF_H

#include <cstdint>
#include <vector>

namespace dk {

// fold into [-16, 16) levels
double thp_fold(double value);

// Direct form x[n] = fold(a[n] - sum bk x[n-k]), in levels
class ThpDirect {
 public:
  explicit ThpDirect(const int16_t taps[48]);
  void clear();
  double step(int level);

 private:
  double b_[49];
  std::vector<double> x_;   // x_[k-1] = x[n-k]
};

// Partner-side check: filter the sent codes by B(z), fold, compare with a
class ThpDecoder {
 public:
  explicit ThpDecoder(const int16_t taps[48]);
  void clear();
  double step(int16_t code, int level);       // code in 1/32, returns the folded error
  double step_value(double x, int level);     // x in levels

 private:
  double b_[49];
  std::vector<double> x_;
};

// Rounding bounds of the look-ahead precoder, computed in double from the taps.
// stated: 2^-12 sum|h| + (1 + sum|bk|) / 64, h the impulse response of 1/N(z).
// full:   sum|h| (2^-12 + 16.02 sum|dk|) + (1 + sum|bk|) / 64, dk the rounding
//         error of the look-ahead coefficients, which the stated bound leaves out.
// valid is false when h has not decayed within the summed length (|b1| near 2).
struct ThpBound {
  double sum_h;
  double stated;
  double full;
  bool   valid;
};
ThpBound thp_bound(const int16_t taps[48]);

}  // namespace dk

#endif
