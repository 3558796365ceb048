// ============================================================================
// model_selfcheck.cpp : hand-computed LMS updates against the model
// ============================================================================

#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "dk_model.h"

namespace {

using dk::Model;
using dk::PortsIn;
using dk::PortsOut;

constexpr uint32_t kCommit     = 0x010;
constexpr uint32_t kAdaptCtrl  = 0x034;
constexpr uint32_t kCoefWdata  = 0x044;
constexpr uint32_t kCoefAddr   = 0x040;
constexpr uint32_t kCoefRdata  = 0x048;
constexpr uint32_t kCoefCmd    = 0x04C;
constexpr uint32_t kFfeEnable  = 1u << 2;
constexpr uint32_t kDfeEnable  = 1u << 3;
constexpr int      kAdcSample  = 4;      // C = 64 with unit gain and no replica
constexpr int      kErr        = -1152;  // q = 0, d = +9

// ============================================================================
// Port driver, full build at 10G, every pair fed the same constant sample
// ============================================================================

class Driver {
 public:
  explicit Driver(int mode) : model_(false), mode_(mode) {
    PortsIn in;
    for (int i = 0; i < 4; ++i) model_.clock(in);
    // two edges through the reset synchronizer
    in.rst_n = true;
    model_.clock(in);
    model_.clock(in);
  }

  int64_t cycle() const { return cycle_; }

  // optional source of the ADC and transmit vectors of a cycle
  std::function<void(PortsIn&, const PortsOut&)> traffic;

  PortsOut step(const std::function<void(PortsIn&)>& apb) {
    PortsIn in;
    in.rst_n     = true;
    in.mode      = uint8_t(mode_);
    in.rate      = 0;
    in.adc_valid = 0xF;
    in.tx_valid  = true;
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = kAdcSample;
    }
    const PortsOut out = model_.outputs(true);
    if (traffic) traffic(in, out);
    if (apb) apb(in);
    model_.clock(in);
    ++cycle_;
    return out;
  }

  void idle_until(int64_t target) {
    while (cycle_ < target) step(nullptr);
  }

  // setup in the current cycle, access until ready; returns the read data
  uint32_t access(bool write, uint32_t addr, uint32_t data) {
    step([&](PortsIn& in) {
      in.psel   = true;
      in.pwrite = write;
      in.paddr  = uint16_t(addr);
      in.pwdata = data;
      in.pstrb  = 0xF;
    });
    for (int guard = 0; guard < 64; ++guard) {
      const PortsOut out = step([&](PortsIn& in) {
        in.psel    = true;
        in.penable = true;
        in.pwrite  = write;
        in.paddr   = uint16_t(addr);
        in.pwdata  = data;
        in.pstrb   = 0xF;
      });
      if (out.pready) return out.prdata;
    }
    return 0xDEADBEEFu;
  }

 private:
  Model   model_;
  int     mode_;
  int64_t cycle_ = 0;
};

// symbols (w, l) of vectors 0 .. vectors-1 with 2w + l - k >= 0
int64_t contributions(int vectors, int k) {
  int64_t count = 0;
  for (int w = 0; w < vectors; ++w) {
    for (int l = 0; l < 2; ++l) count += (2 * w + l - k >= 0) ? 1 : 0;
  }
  return count;
}

int failures = 0;

void expect(const char* what, int tap, int64_t sample, int64_t got, int64_t want) {
  if (got != want) {
    std::printf("FAIL %s tap %d sampled in cycle %lld: %lld, expected %lld\n", what, tap,
                static_cast<long long>(sample), static_cast<long long>(got),
                static_cast<long long>(want));
    ++failures;
  }
}

// The read command samples the word in the cycle after its first access cycle.
int64_t read_word(Driver& d, uint32_t word_addr, int64_t sample, uint32_t& value) {
  d.access(true, kCoefAddr, word_addr);
  d.idle_until(sample - 2);
  d.access(true, kCoefCmd, 1);
  value = d.access(false, kCoefRdata, 0);
  return sample;
}

// ============================================================================
// FFE: err = -1152 and C = 64 give W[k] += 36 per contributing symbol
// (g = -73728 per symbol, rnd(g, FFE_FLOOR = 11) = -36). Vector w updates at
// the end of cycle w + 23, and every Yr stays 0 while the words are below 768.
// ============================================================================

void check_ffe() {
  for (int tap = 0; tap < 12; ++tap) {
    for (int64_t sample = 24; sample <= 33; sample += 3) {
      Driver d(2);
      d.access(true, kAdaptCtrl, kFfeEnable);
      uint32_t value = 0;
      read_word(d, 0x1C0u + uint32_t(tap), sample, value);
      const int vectors = int(sample - 23);
      expect("ffe", tap, sample, int32_t(value), 36 * contributions(vectors, tap));
    }
  }
}

// ============================================================================
// DFE: s = +1 and err = -1152 give Bd[k] += rnd(64 * -1152, DFE_SHIFT = 6) =
// -1152 per contributing symbol. Vector w updates at the end of cycle w + 18,
// and vector 4 is the first to read a nonzero tap, so only vectors 0 .. 3 are
// hand computed.
// ============================================================================

void check_dfe() {
  for (int tap = 1; tap <= 10; ++tap) {
    for (int64_t sample = 19; sample <= 22; ++sample) {
      Driver d(2);
      d.access(true, kAdaptCtrl, kDfeEnable);
      uint32_t value = 0;
      read_word(d, 0x300u + uint32_t(tap), sample, value);
      const int vectors = int(sample - 18);
      expect("dfe", tap, sample, int32_t(value), int64_t(kErr) * contributions(vectors, tap));
    }
  }
}

// ============================================================================
// FFE in DATA: q = 0 gives d = 1 and err = -128, so g = -8192 per symbol and
// rnd(g, 11) = -4. Taps 5 and 7 take the floor average of their two steps.
// ============================================================================

int64_t side_steps(int vectors) {
  int64_t total = 0;
  for (int w = 0; w < vectors; ++w) {
    const int64_t before = -4 * contributions(w + 1, 5) + 4 * contributions(w, 5);
    const int64_t after  = -4 * contributions(w + 1, 7) + 4 * contributions(w, 7);
    const int64_t sum    = before + after;
    total -= (sum - ((sum % 2 + 2) % 2)) / 2;
  }
  return total;
}

void check_ffe_data() {
  for (int tap = 0; tap < 12; ++tap) {
    for (int64_t sample = 24; sample <= 44; sample += 5) {
      Driver d(3);
      d.access(true, kAdaptCtrl, kFfeEnable);
      uint32_t value = 0;
      read_word(d, 0x1C0u + uint32_t(tap), sample, value);
      const int vectors = int(sample - 23);
      const int64_t want = (tap == 5 || tap == 7) ? side_steps(vectors) : 4 * contributions(vectors, tap);
      expect("ffe data", tap, sample, int32_t(value), want);
    }
  }
}

// ============================================================================
// Echo and NEXT in QUIET: every code is -288 (index 0), C = 64, so one lane
// adds rnd(64 * -288, CANC_Q = 7) = -144. Codes of transmit vector v enter
// the history at the end of cycle v + 4, so the regressor of tap k, lane l of
// vector w is nonzero when 2w + l - k >= 18 (history offset 10 at 10G). The
// error vector of w arrives in cycle w + 9 and updates block (w + 11) mod 8.
// No replica is nonzero before cycle 21, which bounds the samples.
// ============================================================================

int64_t canceller_word(int64_t sample, int tap, int taps) {
  int64_t word = 0;
  for (int64_t w = 0; w + 11 < sample; ++w) {
    if ((w + 11) % 8 != tap / (taps / 8)) continue;
    for (int l = 0; l < 2; ++l) word += (2 * w + l - tap >= 18) ? -144 : 0;
  }
  return word;
}

void check_cancellers() {
  const int echo_taps[] = {0, 8, 9, 10, 31, 32, 40};
  const int next_taps[] = {0, 7, 8, 9, 10};
  for (int64_t sample = 21; sample <= 31; sample += 2) {
    for (int tap : echo_taps) {
      Driver d(1);
      d.access(true, kAdaptCtrl, 0x3);
      uint32_t value = 0;
      read_word(d, 0x400u * 2 + uint32_t(tap), sample, value);
      expect("echo", tap, sample, int32_t(value << 6) >> 6, canceller_word(sample, tap, 256));
    }
    for (int tap : next_taps) {
      Driver d(1);
      d.access(true, kAdaptCtrl, 0x3);
      uint32_t value = 0;
      read_word(d, 0x400u * 1 + 0x180u + uint32_t(tap), sample, value);
      expect("next", tap, sample, int32_t(value << 6) >> 6, canceller_word(sample, tap, 64));
    }
  }
}

// ============================================================================
// Echo convergence: random PAM2 codes and an echo of 0.1 ADC LSB per code step
// at a delay of two symbols and -0.05 at five. The ADC vector of DAC vector w
// is presented 8 clocks after it left the DAC port. Canceller tap k pairs with
// x[n + 6 - k], so the taps settle at 2^24 h on taps 8 and 11.
// ============================================================================

void check_echo_convergence() {
  Driver d(1);
  std::mt19937 own(11);
  std::vector<std::vector<int>> sent(dk::kPairs);
  std::deque<std::pair<int64_t, int>> dac_vectors;   // cycle seen, first symbol
  const double h2 = 0.1;
  const double h5 = -0.05;

  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) {
        in.tx_idx[p][l] = uint8_t(own() & 1u);
      }
    }
    if (out.dac_valid) {
      dac_vectors.emplace_back(d.cycle(), int(sent[0].size()));
      for (int p = 0; p < dk::kPairs; ++p) {
        for (int l = 0; l < dk::kMaxLanes; ++l) sent[p].push_back(out.dac_data[p][l]);
      }
    }
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = 0;
    }
    if (!dac_vectors.empty() && dac_vectors.front().first + 8 == d.cycle()) {
      const int first = dac_vectors.front().second;
      dac_vectors.pop_front();
      for (int p = 0; p < dk::kPairs; ++p) {
        for (int l = 0; l < dk::kMaxLanes; ++l) {
          const int n = first + l;
          const double x2 = n >= 2 ? sent[p][n - 2] : 0.0;
          const double x5 = n >= 5 ? sent[p][n - 5] : 0.0;
          in.adc_data[p][l] = int16_t(std::lround(h2 * x2 + h5 * x5));
        }
      }
    }
  };

  d.access(true, kAdaptCtrl, 0x1);
  d.idle_until(60000);
  for (int tap = 0; tap < 24; ++tap) {
    uint32_t value = 0;
    read_word(d, 0x000u + uint32_t(tap), d.cycle() + 8, value);
    const double got  = double(int32_t(value << 6) >> 6) / double(1 << 24);
    const double want = tap == 8 ? h2 : tap == 11 ? h5 : 0.0;
    if (std::fabs(got - want) > 0.004) {
      std::printf("FAIL echo convergence tap %d: %.5f, expected %.5f\n", tap, got, want);
      ++failures;
    }
  }
}

// ============================================================================
// TRAIN convergence: the partner sends PAM2 levels +-9 through a cable of
// 20/9 ADC LSB per level with a post-cursor of 0.3, and the own pair adds an
// echo of 0.02 and -0.01 ADC LSB per code step at delays 2 and 5, small
// enough to leave the eye open from the start. The FFE cursor starts at the value that maps
// level 9 to 1152 (q units). FFE taps 7 and 8 must approach the zero-forcing
// values -0.3 and 0.09 of the cursor, and the echo taps, adapted from the
// adjoint error, the echo.
// ============================================================================

void check_train_convergence(uint32_t adapt, bool ffe_check, bool echo_check) {
  Driver d(2);
  std::mt19937 own(11);
  std::mt19937 remote(7);
  std::vector<std::vector<int>> sent(dk::kPairs);
  std::vector<std::vector<int>> partner(dk::kPairs);
  std::deque<std::pair<int64_t, int>> dac_vectors;
  const double gain = 20.0 / 9.0;
  const double post = ffe_check ? 0.3 : 0.0;
  const double h2   = echo_check ? 0.02 : 0.0;
  const double h5   = echo_check ? -0.01 : 0.0;

  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) {
        in.tx_idx[p][l] = uint8_t(own() & 1u);
      }
    }
    if (out.dac_valid) {
      dac_vectors.emplace_back(d.cycle(), int(sent[0].size()));
      for (int p = 0; p < dk::kPairs; ++p) {
        for (int l = 0; l < dk::kMaxLanes; ++l) {
          sent[p].push_back(out.dac_data[p][l]);
          partner[p].push_back((remote() & 1u) ? 9 : -9);
        }
      }
    }
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = 0;
    }
    if (!dac_vectors.empty() && dac_vectors.front().first + 8 == d.cycle()) {
      const int first = dac_vectors.front().second;
      dac_vectors.pop_front();
      for (int p = 0; p < dk::kPairs; ++p) {
        for (int l = 0; l < dk::kMaxLanes; ++l) {
          const int n = first + l;
          double value = gain * partner[p][n];
          if (n >= 1) value += gain * post * partner[p][n - 1];
          if (n >= 2) value += h2 * sent[p][n - 2];
          if (n >= 5) value += h5 * sent[p][n - 5];
          in.adc_data[p][l] = int16_t(std::lround(value));
        }
      }
    }
  };

  // cursor of every pair, through the committed coefficient window
  const double  cursor = 1152.0 * 8192.0 / (16.0 * 20.0);
  const int32_t word   = int32_t(std::lround(cursor)) << 8;
  for (int p = 0; p < dk::kPairs; ++p) {
    d.access(true, kCoefAddr, 0x400u * uint32_t(p) + 0x1C6u);
    d.access(true, kCoefWdata, uint32_t(word));
    d.access(true, kCommit, 1);
  }
  d.idle_until(d.cycle() + 8);
  d.access(true, kAdaptCtrl, adapt);
  d.idle_until(80000);

  const char* name = ffe_check ? "ffe convergence" : "adjoint convergence";
  for (int p = 0; p < dk::kPairs; ++p) {
    if (ffe_check) {
      const double want[3] = {1.0, -post, post * post};
      for (int i = 0; i < 3; ++i) {
        uint32_t value = 0;
        read_word(d, 0x400u * uint32_t(p) + 0x1C6u + uint32_t(i), d.cycle() + 8, value);
        const double got = double(int32_t(value << 4) >> 4) / double(word);
        if (std::fabs(got - want[i]) > 0.03) {
          std::printf("FAIL %s pair %d tap %d: %.4f of the cursor, expected %.4f\n", name, p, 6 + i,
                      got, want[i]);
          ++failures;
        }
      }
    }
    if (echo_check) {
      for (int tap = 0; tap < 16; ++tap) {
        uint32_t value = 0;
        read_word(d, 0x400u * uint32_t(p) + uint32_t(tap), d.cycle() + 8, value);
        const double got  = double(int32_t(value << 6) >> 6) / double(1 << 24);
        const double want = tap == 8 ? h2 : tap == 11 ? h5 : 0.0;
        if (std::fabs(got - want) > 0.002) {
          std::printf("FAIL %s pair %d tap %d: %.5f, expected %.5f\n", name, p, tap, got, want);
          ++failures;
        }
      }
    }
  }
}

}  // namespace

int main() {
  check_train_convergence(kFfeEnable, true, false);
  check_train_convergence(0x1, false, true);
  check_echo_convergence();
  check_cancellers();
  check_ffe();
  check_dfe();
  check_ffe_data();
  std::printf("model self-check: %s (%d mismatches)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
