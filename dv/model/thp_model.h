// ============================================================================
// thp_model.h : bit-exact Tomlinson-Harashima precoder model
// ============================================================================

#ifndef THP_MODEL_H
#define THP_MODEL_H

#include <cstdint>

namespace dk {

// Live coefficient set. b[0], c[0] and c[1] are always zero.
struct ThpSet {
  int32_t b[49];   // b[1..48] = Bk, Q3.13
  int32_t n2;      // N2, units 2^-13
  int32_t c[51];   // c[2..50] = Ck, units 2^-16
};

// Internals of the last step, for coverage only
struct ThpStepInfo {
  int64_t u;       // pre-fold sum, 36-bit two's complement, units 2^-27
  int32_t r;       // rounded pre-fold value, 14-bit two's complement
  int32_t w;       // fold count, -8 .. 7
  int32_t e;       // extended symbol
  int32_t xf;      // fed-back value, 17-bit two's complement, units 2^-11
  int16_t x;       // DAC code
};

ThpSet thp_prepare(const int16_t taps[48]);   // taps[k-1] = Bk
ThpSet thp_zero_set();

class ThpPrecoder {
 public:
  ThpPrecoder() { clear(); }
  void clear();
  int16_t step(int level, const ThpSet& set);   // returns the 10-bit code X
  const ThpStepInfo& last() const { return last_; }

 private:
  int32_t xf_[51];  // xf_[k] = Xf[n-k], k = 1 .. 50
  int32_t e_[3];    // e_[k] = E[n-k], k = 1 .. 2
  ThpStepInfo last_;
};

// Level of one symbol. mode: 0 OFF, 1 QUIET, 2 TRAIN, 3 DATA; !valid is an underrun.
int thp_level(uint8_t idx, int mode, bool valid);

}  // namespace dk

#endif
