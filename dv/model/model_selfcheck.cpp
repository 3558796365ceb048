// ============================================================================
// model_selfcheck.cpp : hand-computed LMS updates against the model
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "../unit/ckpt/ckpt_unit_model.h"
#include "dk_model.h"
#include "thp_model.h"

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
  const Model& model() const { return model_; }
  void set_mode(int mode) { mode_ = mode; }
  bool last_error() const { return last_error_; }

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
      if (out.pready) {
        last_error_ = out.pslverr;
        return out.prdata;
      }
    }
    return 0xDEADBEEFu;
  }

 private:
  Model   model_;
  int     mode_;
  int64_t cycle_ = 0;
  bool    last_error_ = false;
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

// A read command taken in its setup cycle r samples the word in cycle r + 3.
int64_t read_word(Driver& d, uint32_t word_addr, int64_t sample, uint32_t& value) {
  d.access(true, kCoefAddr, word_addr);
  d.idle_until(sample - 3);
  d.access(true, kCoefCmd, 1);
  value = d.access(false, kCoefRdata, 0);
  return sample;
}

// ============================================================================
// FFE: err = -1152 and C = 64 give W[k] += 36 per contributing symbol
// (g = -73728 per symbol, rnd(g, FFE_FLOOR = 11) = -36). Vector w updates at
// the end of cycle w + 27, and every Yr stays 0 while the words are below 768.
// ============================================================================

void check_ffe() {
  for (int tap = 0; tap < 12; ++tap) {
    for (int64_t sample = 28; sample <= 37; sample += 3) {
      Driver d(2);
      d.access(true, kAdaptCtrl, kFfeEnable);
      uint32_t value = 0;
      read_word(d, 0x1C0u + uint32_t(tap), sample, value);
      const int vectors = int(sample - 27);
      expect("ffe", tap, sample, int32_t(value), 36 * contributions(vectors, tap));
    }
  }
}

// ============================================================================
// DFE: s = +1 and err = -1152 give Bd[k] += rnd(64 * -1152, DFE_SHIFT = 5) =
// -2304 per contributing symbol. Vector w updates at the end of cycle w + 18,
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
      expect("dfe", tap, sample, int32_t(value), 2 * int64_t(kErr) * contributions(vectors, tap));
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

// FFE_PC set gives the same words, because DATA vectors are never preconditioned.
void check_ffe_data(uint32_t extra) {
  for (int tap = 0; tap < 12; ++tap) {
    for (int64_t sample = 28; sample <= 48; sample += 5) {
      Driver d(3);
      d.access(true, kAdaptCtrl, kFfeEnable | extra);
      uint32_t value = 0;
      read_word(d, 0x1C0u + uint32_t(tap), sample, value);
      const int vectors = int(sample - 27);
      const int64_t want = (tap == 5 || tap == 7) ? side_steps(vectors) : 4 * contributions(vectors, tap);
      expect("ffe data", tap, sample, int32_t(value), want);
    }
  }
}

// ============================================================================
// Echo and NEXT in QUIET: every code is -288 (index 0), C = 64, so one lane
// adds rnd(64 * -288, CANC_Q = 6) = -288. Codes of transmit vector v enter
// the history at the end of cycle v + 4, so the regressor of tap k, lane l of
// vector w is nonzero when 2w + l - k >= 18 (history offset 10 at 10G). The
// error vector of w arrives in cycle w + 9 and updates block (w + 11) mod 8.
// No replica is nonzero before cycle 21, which bounds the samples.
// ============================================================================

int64_t canceller_word(int64_t sample, int tap, int taps) {
  int64_t word = 0;
  for (int64_t w = 0; w + 11 < sample; ++w) {
    if ((w + 11) % 8 != tap / (taps / 8)) continue;
    for (int l = 0; l < 2; ++l) word += (2 * w + l - tap >= 18) ? -288 : 0;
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


// ============================================================================
// SECDED code: check bits and decode outcomes worked out by hand. Data bit i
// sits at q(i) (3, 5, 6, 7, 9, ...), so d[0] feeds c[32] and c[33], d[4]
// (q = 9) feeds c[32] and c[35], d[31] (q = 38) feeds c[33], c[34] and c[37].
// For all ones, positions 3..38 without 4, 8, 16, 32 give odd counts only on
// bits 3 and 4 of q, so c[35] and c[36] are set.
// ============================================================================

void expect_word(const char* what, uint64_t got, uint64_t want) {
  if (got != want) {
    std::printf("FAIL %s: 0x%010llx, expected 0x%010llx\n", what, static_cast<unsigned long long>(got),
                static_cast<unsigned long long>(want));
    ++failures;
  }
}

void check_secded() {
  expect_word("secded 0x00000000", dk::secded_encode(0x00000000u), 0x0000000000ull);
  expect_word("secded 0x00000001", dk::secded_encode(0x00000001u), 0x4300000001ull);
  expect_word("secded 0x00000010", dk::secded_encode(0x00000010u), 0x4900000010ull);
  expect_word("secded 0x80000000", dk::secded_encode(0x80000000u), 0x2680000000ull);
  expect_word("secded 0xFFFFFFFF", dk::secded_encode(0xFFFFFFFFu), 0x18FFFFFFFFull);

  struct Case {
    uint64_t     word;
    dk::Secded   outcome;
    uint32_t     data;
    const char*  what;
  };
  const uint64_t one = 0x4300000001ull;
  const Case cases[] = {
      {one,                                   dk::Secded::kClean,         0x00000001u, "clean"},
      {one ^ 0x1ull,                          dk::Secded::kCorrected,     0x00000001u, "d[0] flipped"},
      {one ^ (1ull << 38),                    dk::Secded::kCorrected,     0x00000001u, "c[38] flipped"},
      {one ^ (1ull << 34),                    dk::Secded::kCorrected,     0x00000001u, "c[34] flipped"},
      {one ^ (1ull << 20),                    dk::Secded::kCorrected,     0x00000001u, "d[20] flipped"},
      {one ^ 0x3ull,                          dk::Secded::kUncorrectable, 0x00000001u, "two bits"},
      // three flips, syndrome 40 = 0b101000 is no position
      {one ^ (1ull << 35) ^ (1ull << 37) ^ (1ull << 38), dk::Secded::kUncorrectable, 0x00000001u, "syndrome 40"},
      // three check bits give syndrome 7 = q(3), taken as d[3]
      {one ^ (7ull << 32),                    dk::Secded::kCorrected,     0x00000009u, "syndrome 7"},
  };
  for (const Case& c : cases) {
    const dk::SecdedResult r = dk::secded_decode(c.word);
    if (r.outcome != c.outcome || (c.outcome != dk::Secded::kUncorrectable && r.data != c.data)) {
      std::printf("FAIL secded decode %s: outcome %d data 0x%08x\n", c.what, int(r.outcome), r.data);
      ++failures;
    }
  }
}

// ============================================================================
// Recovery registers: reset values, field masks and the MSE_CEIL limit
// ============================================================================

constexpr uint32_t kIrqStatus     = 0x050;
constexpr uint32_t kIrqEnable     = 0x054;
constexpr uint32_t kSchedHold     = 0x070;
constexpr uint32_t kCkptStatus    = 0x08C;
constexpr uint32_t kCkptInject    = 0x090;
constexpr uint32_t kRecStatus     = 0x094;
constexpr uint32_t kRecCeil       = 0x098;
constexpr uint32_t kRecDiv        = 0x09C;
constexpr uint32_t kRecSnap       = 0x0A4;
constexpr uint32_t kRecVerify     = 0x0A8;
constexpr uint32_t kRecRetrain    = 0x0AC;
constexpr uint32_t kRecLimit      = 0x0B0;
constexpr uint32_t kEccCorrCnt    = 0x0B4;
constexpr uint32_t kEccUncorrCnt  = 0x0B8;
constexpr uint32_t kSnapDoneCnt   = 0x0BC;
constexpr uint32_t kSnapAbandCnt  = 0x0C0;
constexpr uint32_t kSnapPromCnt   = 0x0C4;
constexpr uint32_t kRollbackCnt   = 0x0C8;
constexpr uint32_t kFastCnt       = 0x0CC;
constexpr uint32_t kFullCnt       = 0x0D0;
constexpr uint32_t kAckIgnCnt     = 0x0D4;
constexpr uint32_t kRecEnable     = 1u << 9;

void expect_reg(const char* what, uint32_t got, uint32_t want) {
  if (got != want) {
    std::printf("FAIL %s: 0x%08x, expected 0x%08x\n", what, got, want);
    ++failures;
  }
}

// a complete all-zero precoder set in cycles 0 .. 191, ready from cycle 255,
// so that the DATA entry raises no full_retrain_o of its own
void load_zero_set(PortsIn& in, int64_t cycle) {
  if (cycle >= 192) return;
  in.ld_valid = true;
  in.ld_pair  = uint8_t(cycle / 48);
  in.ld_tap   = uint8_t(cycle % 48 + 1);
  in.ld_coef  = 0;
  in.ld_last  = cycle == 191;
}

void check_recovery_registers() {
  Driver d(0);
  const struct { uint32_t addr; uint32_t reset; uint32_t all_ones; } regs[] = {
      {kCkptStatus,  0x00000000u, 0x00000000u},
      {kCkptInject,  0x00000000u, 0x07FF3FFFu},
      {kRecStatus,   0x00000000u, 0x00000000u},
      {kRecCeil,     0x000011ECu, 0x000711ECu},
      {kRecDiv,      0x20000100u, 0xFFFFFFFFu},
      {0x0A0,        0x00400400u, 0xFFFFFFFFu},
      {kRecSnap,     0x10000400u, 0xFFFFFFFFu},
      {kRecVerify,   0x40000800u, 0xFFFFFFFFu},
      {kRecRetrain,  0x40001000u, 0xFFFFFFFFu},
      {kRecLimit,    0x00802000u, 0x00FFFFFFu},
      {0x134,        0x00000000u, 0x00000000u},
  };
  for (const auto& r : regs) expect_reg("recovery register reset", d.access(false, r.addr, 0), r.reset);
  for (uint32_t addr = kEccCorrCnt; addr <= kAckIgnCnt; addr += 4) {
    expect_reg("recovery counter reset", d.access(false, addr, 0), 0);
  }
  for (const auto& r : regs) {
    if (r.all_ones == 0) continue;
    d.access(true, r.addr, 0xFFFFFFFFu);
    expect_reg("recovery register mask", d.access(false, r.addr, 0), r.all_ones);
  }

  // ceiling above 4588 stores 4588, also when only its high byte is written
  d.access(true, kRecCeil, 0x00001000u);
  expect_reg("MSE_CEIL 4096", d.access(false, kRecCeil, 0), 0x00001000u);
  d.access(true, kRecCeil, 0x000011EDu);
  expect_reg("MSE_CEIL 4589", d.access(false, kRecCeil, 0), 0x000011ECu);
  d.access(true, kRecCeil, 0x00000010u);
  d.step([](PortsIn& in) {
    in.psel = true; in.pwrite = true; in.paddr = kRecCeil; in.pwdata = 0x00031F00u; in.pstrb = 0x2;
  });
  d.step([](PortsIn& in) {
    in.psel = true; in.penable = true; in.pwrite = true; in.paddr = kRecCeil; in.pwdata = 0x00031F00u;
    in.pstrb = 0x2;
  });
  expect_reg("MSE_CEIL byte 1", d.access(false, kRecCeil, 0), 0x000011ECu);

  // ADAPT_CTRL gains REC_EN, PRESET_EN and FFE_PC, the new interrupt bits are writable and W1C
  d.access(true, kAdaptCtrl, 0xFFFFFFFFu);
  expect_reg("ADAPT_CTRL mask", d.access(false, kAdaptCtrl, 0), 0x0000033Fu);
  d.access(true, kIrqEnable, 0xFFFFFFFFu);
  expect_reg("IRQ_ENABLE mask", d.access(false, kIrqEnable, 0), 0x000FFFFFu);
}

// ============================================================================
// Recovery by failure, 10G full build, every input flagged (adc_valid low):
// HOLDOFF 2, FLAG_LIMIT 5, ACK_TIMEOUT 4, READAPT 3. DATA is sampled first at
// S. HOLD at the end of S, DTRK at the end of S + 2, WATCH at the end of
// S + 3 = E. The flagged counts reach 6 > 5 at E + 6, so fr_req_o is high
// from E + 7. An acknowledge at A = E + 10 lowers it from A + 1 and READAPT
// starts at the end of A; a second one at A + 1 is ignored. READAPT ends at
// A + 3 with every MSE at 0, WATCH fails again at A + 4 (the flagged counts
// never cleared), fr_req_o is high from A + 5 and times out at A + 8, so
// full_retrain_o rises at the end of A + 9 and is high from A + 10 until the
// strobe Q that samples QUIET.
// ============================================================================

void check_recovery_failure() {
  Driver d(0);
  int  mode = 0;
  int64_t ack_first = -1;
  std::vector<std::pair<bool, bool>> seen;   // fr_req_o, full_retrain_o per cycle
  std::vector<bool> irq_seen;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    in.mode      = uint8_t(mode);
    in.adc_valid = 0;
    load_zero_set(in, d.cycle());
    in.fr_ack    = ack_first >= 0 && (d.cycle() == ack_first || d.cycle() == ack_first + 1);
    if (int64_t(seen.size()) <= d.cycle()) {
      seen.resize(d.cycle() + 1);
      irq_seen.resize(d.cycle() + 1);
    }
    seen[d.cycle()]     = {out.fr_req, out.full_retrain};
    irq_seen[d.cycle()] = out.irq;
  };

  d.access(true, kSchedHold, 0x08000002u);
  d.access(true, kRecLimit, 0x00800005u);
  d.access(true, kRecRetrain, 0x00030004u);
  d.access(true, kIrqEnable, 1u << 15);
  d.access(true, kAdaptCtrl, kRecEnable);
  d.idle_until(300);

  mode = 3;
  const int64_t s = d.cycle();
  const int64_t e = s + 3;
  const int64_t a = e + 10;
  ack_first = a;
  const int64_t q = a + 20;
  d.idle_until(q);
  mode = 1;
  d.idle_until(q + 4);

  auto level = [&](int64_t cycle, bool fr, bool full, const char* what) {
    if (seen[cycle].first != fr || seen[cycle].second != full) {
      std::printf("FAIL recovery failure %s, cycle S + %lld: fr_req %d full_retrain %d, expected %d %d\n", what,
                  static_cast<long long>(cycle - s), int(seen[cycle].first), int(seen[cycle].second), int(fr),
                  int(full));
      ++failures;
    }
  };
  for (int64_t c = s; c <= e + 6; ++c) level(c, false, false, "before the failure");
  for (int64_t c = e + 7; c <= a; ++c) level(c, true, false, "first request");
  for (int64_t c = a + 1; c <= a + 4; ++c) level(c, false, false, "READAPT");
  for (int64_t c = a + 5; c <= a + 8; ++c) level(c, true, false, "second request");
  level(a + 9, false, false, "FULL entry");
  for (int64_t c = a + 10; c <= q; ++c) level(c, false, true, "FULL");
  for (int64_t c = q + 1; c <= q + 3; ++c) level(c, false, false, "after QUIET");

  // fast_retrain reported at E + 7, status from E + 8, irq_o from E + 9
  if (irq_seen[e + 8] || !irq_seen[e + 9]) {
    std::printf("FAIL recovery failure: irq_o %d %d at E + 8, E + 9, expected 0 1\n", int(irq_seen[e + 8]),
                int(irq_seen[e + 9]));
    ++failures;
  }

  expect_reg("FAST_RETRAIN_CNT", d.access(false, kFastCnt, 0), 2);
  expect_reg("FULL_RETRAIN_CNT", d.access(false, kFullCnt, 0), 1);
  expect_reg("ACK_IGNORED_CNT", d.access(false, kAckIgnCnt, 0), 1);
  expect_reg("ROLLBACK_CNT", d.access(false, kRollbackCnt, 0), 0);
  expect_reg("REC_STATUS after QUIET", d.access(false, kRecStatus, 0), 0);
  expect_reg("IRQ_STATUS recovery bits", d.access(false, kIrqStatus, 0) & 0x3FC00u, 0x38000u);
}

// ============================================================================
// Rollback, 10G full build. Every FFE cursor is 16896 (word 16896 << 8), so
// with C = 64 the slicer sees q = 132 and err = +4. M then settles at 3073
// (MSE 12) after 2560 updates. REF_SETTLE 2000, DIV_COUNT 4, SNAP_INTERVAL 8,
// VERIFY_SETTLE 12000, VERIFY 16. CKPT_INJECT flips data bit 5 of word 454,
// the cursor of pair 0 (256 echo and 192 NEXT words before the FFE).
//
// WATCH from the end of E = S + 3. At E + 2000 the reference becomes 12 for
// every pair, and the next strobe starts a snapshot: reads granted from
// E + 2003, the last at E + 3907, snap_done raised at E + 3911 and reported at
// E + 3912. Probation P = 4100 promotes at E + 8012, so bank 0 is VALID from
// E + 8014. The cursor of pair 0 is then written 0: COMMIT access at C0 + 1,
// commit strobe C0 + 2, request raised at C0 + 3, on the bus at C0 + 4,
// landing at the end of L = C0 + 5. Vectors from L - 8 see err = -128, the
// first raises MSE to 27 at the end of L + 12, above 2R = 24, so the
// out-of-margin count reaches 4 at L + 16 and the rollback starts (command at
// L + 17, irq_o from L + 19). Its write of word k is granted at L + 20 + k,
// word 454 is corrected (counted at the end of L + 475), and rb_done is
// raised at L + 1925 and collected at L + 1926. VERIFY then lasts 12004
// strobes, the MSE of pair 0 having fallen back to 20 long before, and WATCH
// returns at the end of L + 13930 with X still set.
// ============================================================================

void coef_write(Driver& d, uint32_t addr, uint32_t data) {
  d.access(true, kCoefAddr, addr);
  d.access(true, kCoefWdata, data);
  d.access(true, kCommit, 1);
}

void check_recovery_rollback(bool late) {
  Driver d(0);
  int mode = 0;
  bool fr_seen = false;
  std::vector<bool> irq_seen;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    in.mode = uint8_t(mode);
    load_zero_set(in, d.cycle());
    if (out.fr_req || out.full_retrain) fr_seen = true;
    if (int64_t(irq_seen.size()) <= d.cycle()) irq_seen.resize(d.cycle() + 1);
    irq_seen[d.cycle()] = out.irq;
  };

  for (uint32_t p = 0; p < 4; ++p) coef_write(d, 0x400u * p + 0x1C6u, 16896u << 8);
  d.access(true, kSchedHold, 0x08000002u);
  d.access(true, kRecDiv, 0x07D00004u);
  d.access(true, kRecSnap, 0x00010008u);
  d.access(true, kRecVerify, 0x2EE00010u);
  d.access(true, kCkptInject, 0x01C60015u);
  d.access(true, kIrqEnable, 1u << 14);
  d.access(true, kAdaptCtrl, kRecEnable);
  d.idle_until(300);

  mode = 3;
  const int64_t s = d.cycle();
  const int64_t e = s + 3;

  auto read_at = [&](int64_t cycle, uint32_t addr, uint32_t want, const char* what) {
    d.idle_until(cycle);
    const uint32_t got = d.access(false, addr, 0);
    if (got != want) {
      std::printf("FAIL rollback %s (setup at E + %lld): 0x%08x, expected 0x%08x\n", what,
                  static_cast<long long>(cycle - e), got, want);
      ++failures;
    }
  };

  // a change at the end of cycle X: the old value at X, the new one at X + 1
  auto pin = [&](int64_t cycle, uint32_t addr, uint32_t before, uint32_t after, const char* what) {
    read_at(late ? cycle + 1 : cycle, addr, late ? after : before, what);
  };

  read_at(e + 1000, kRecStatus, 0x01, "REC_STATUS before the reference");
  pin(e + 2000, kRecStatus, 0x01, 0x11, "reference valid");
  d.idle_until(e + 2003);
  d.access(true, kRecSnap, 0x0001FFFFu);
  read_at(e + 2005, 0x134, 12, "MSE_REF of pair 0");
  read_at(e + 2500, kCkptStatus, 0x10, "CKPT_STATUS while writing");
  pin(e + 3911, kCkptStatus, 0x10, 0x01, "snapshot completion");
  read_at(e + 3913, kSnapDoneCnt, 1, "SNAP_DONE_CNT");
  pin(e + 8013, kCkptStatus, 0x01, 0x02, "promotion");
  read_at(e + 8016, kSnapPromCnt, 1, "SNAP_PROMOTE_CNT");

  // corrupt the cursor of pair 0; COMMIT setup at c0, commit strobe c0 + 2
  d.idle_until(e + 8100);
  d.access(true, kCoefAddr, 0x1C6u);
  d.access(true, kCoefWdata, 0);
  const int64_t c0 = d.cycle();
  d.access(true, kCommit, 1);
  const int64_t l = c0 + 5;

  pin(l + 16, kRecStatus, 0x11, 0x1A, "rollback entry");
  read_at(l + 20, kCkptStatus, 0x22, "CKPT_STATUS in the rollback");

  // FFE adaptation enabled in ROLLBACK must not move a tap. Pair 0 sees
  // err = -128 until its cursor is restored, which would add 8 per vector.
  d.idle_until(l + 30);
  d.access(true, kAdaptCtrl, kRecEnable | kFfeEnable);

  pin(l + 475, kEccCorrCnt, 0, 1, "corrected word 454");
  pin(l + 1926, kRecStatus, 0x1A, 0x1B, "rb_done");
  read_at(l + 1931, kCkptStatus, 0x02, "CKPT_STATUS after the rollback");
  pin(l + 13930, kRecStatus, 0x1B, 0x19, "end of VERIFY");

  if (irq_seen[l + 18] || !irq_seen[l + 19]) {
    std::printf("FAIL rollback irq_o %d %d at L + 18, L + 19, expected 0 1\n", int(irq_seen[l + 18]),
                int(irq_seen[l + 19]));
    ++failures;
  }

  const struct { uint32_t addr; uint32_t want; const char* what; } words[] = {
      {0x1C6u, 16896u << 8, "restored cursor of pair 0"},
      {0x1C0u, 0,           "FFE tap 0 of pair 0"},
      {0x1D7u, 0,           "FFE tap 23 of pair 0"},
      {0x5C6u, 16896u << 8, "cursor of pair 1"},
  };
  for (const auto& w : words) {
    d.access(true, kCoefAddr, w.addr);
    d.access(true, kCoefCmd, 1);
    expect_reg(w.what, d.access(false, kCoefRdata, 0), w.want);
  }
  expect_reg("ROLLBACK_CNT", d.access(false, kRollbackCnt, 0), 1);
  expect_reg("ECC_UNCORR_CNT", d.access(false, kEccUncorrCnt, 0), 0);
  expect_reg("SNAP_ABANDON_CNT", d.access(false, kSnapAbandCnt, 0), 0);
  expect_reg("FAST_RETRAIN_CNT", d.access(false, kFastCnt, 0), 0);
  expect_reg("IRQ_STATUS recovery bits", d.access(false, kIrqStatus, 0) & 0x3FC00u, 0x05400u);
  if (fr_seen) {
    std::printf("FAIL rollback: a retrain request was raised\n");
    ++failures;
  }
}

// ============================================================================
// Recent rollback, 10G full build, link as in the rollback check but with
// VERIFY_SETTLE 6000 and EPISODE_LIMIT 60 (15360 strobes). Echo tap 0 of
// pair 0 is written -427 << 8: with every code at -480 its replica is
// (204960 + 2048) >> 12 = 50, so C = 14, q = 29 and err = -99 once the
// cursor (tap 6, three vectors back) takes the first C whose replica read it
// (c_adc >= L): the first such MSE update shows from L + 24.
// The strobe at which the MSE first exceeds 2R = 24 follows from section 5.7
// and is worked out below; three strobes later the count reaches 4.
//
// The first corruption rolls back (word 0 is restored first), VERIFY ends
// about 8000 strobes later, the next snapshot is promoted about 6000 strobes
// after that and clears X. A second corruption soon after that promotion,
// still within 15360 strobes of the rollback, raises fr_req_o instead of
// rolling back; one after the window rolls back again.
// ============================================================================

int64_t first_out_vector(int64_t m, int64_t target_word, int64_t margin) {
  for (int64_t n = 0; n < 100000; ++n) {
    for (int lane = 0; lane < 2; ++lane) {
      const int64_t step = target_word - m + 1024;
      m += step >= 0 ? step / 2048 : -((-step + 2047) / 2048);
    }
    if ((m >> 8) > margin) return n;
  }
  return -1;
}

void check_recent_rollback(bool late) {
  Driver d(0);
  int mode = 0;
  std::vector<std::pair<bool, bool>> seen;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    in.mode = uint8_t(mode);
    load_zero_set(in, d.cycle());
    if (int64_t(seen.size()) <= d.cycle()) seen.resize(d.cycle() + 1);
    seen[d.cycle()] = {out.fr_req, out.full_retrain};
  };

  for (uint32_t p = 0; p < 4; ++p) coef_write(d, 0x400u * p + 0x1C6u, 16896u << 8);
  d.access(true, kSchedHold, 0x08000002u);
  d.access(true, kRecDiv, 0x07D00004u);
  d.access(true, kRecSnap, 0x00010008u);
  d.access(true, kRecVerify, 0x17700010u);
  d.access(true, kRecLimit, 0x003C2000u);
  d.access(true, kAdaptCtrl, kRecEnable);
  d.idle_until(300);
  mode = 3;
  const int64_t e = d.cycle() + 3;

  // corrupt echo tap 0 of pair 0, returns L (landing at its end)
  auto corrupt = [&](uint32_t value) {
    d.access(true, kCoefAddr, 0);
    d.access(true, kCoefWdata, value);
    const int64_t c0 = d.cycle();
    d.access(true, kCommit, 1);
    return c0 + 5;
  };
  const uint32_t bad = uint32_t(-427 * 256);

  // err +4 gives M = 3073 from 0; after a restore M falls back to 5120
  const int64_t first = first_out_vector(3073, 9801 * 256, 24);
  const int64_t again = first_out_vector(5120, 9801 * 256, 24);

  d.idle_until(e + 8100);
  const int64_t l1 = corrupt(bad);
  const int64_t r  = l1 + 24 + first + 3;
  d.idle_until(r + 3);
  expect_reg("REC_STATUS after the first divergence", d.access(false, kRecStatus, 0), 0x1A);
  d.idle_until(r + 14050);
  expect_reg("SNAP_PROMOTE_CNT before the second corruption", d.access(false, kSnapPromCnt, 0), 2);
  expect_reg("REC_STATUS with X cleared", d.access(false, kRecStatus, 0), 0x11);

  d.idle_until(late ? r + 15400 : r + 14100);
  const int64_t l2 = corrupt(bad);
  const int64_t s2 = l2 + 24 + again + 3;
  d.idle_until(s2 + 4);
  for (int64_t c = s2 - 2; c <= s2 + 3; ++c) {
    const bool want = !late && c > s2;
    if (seen[c].first != want) {
      std::printf("FAIL recent rollback (%s): fr_req_o %d at S2 %+lld\n", late ? "late" : "early", int(seen[c].first),
                  static_cast<long long>(c - s2));
      ++failures;
    }
  }
  expect_reg(late ? "REC_STATUS after the window" : "REC_STATUS within the window", d.access(false, kRecStatus, 0),
             late ? 0x1Au : 0x14u);
  expect_reg("ROLLBACK_CNT", d.access(false, kRollbackCnt, 0), late ? 2 : 1);
  expect_reg("FAST_RETRAIN_CNT", d.access(false, kFastCnt, 0), late ? 0 : 1);
}

// ============================================================================
// Divergence with no VALID bank, 10G full build. Every FFE cursor is 32, so
// V = 2048, q = 0 and err = -128 for every symbol, and M follows section 5.7
// from 0 with e * e << 8 = 4194304 per update. The first vector is captured
// at S, vector n updates M at the end of S + 20 + n and MSE shows it from
// S + 21 + n. The ceiling 4588 is first exceeded at strobe C1; DIV_COUNT 4
// declares the divergence at C1 + 3 and, with no bank, fr_req_o is high from
// C1 + 4. An acknowledge at C1 + 10 starts READAPT (40 strobes).
//
// ADAPT_CTRL reaches the controls two cycles after its write, so FFE_EN is
// set for the updates written at C1 + 22 and C1 + 23, each adding
// rnd(16384, FFE_START = 8) = 64 to every tap (8 at FFE_FLOOR). ECHO_EN is
// then set for the eight cycles C1 + 27 .. C1 + 34, one block each. The
// adjoint error is rnd(2 * -128, 8) = -1 (Fa = 32 >> 4 at the cursor), every
// code is -480 (index 0, zero precoder set), so each echo tap gains
// rnd(960, CANC_T = 4) = 60 once (CANC_D = 20 would give 0). At C1 + 50 the
// MSE is still above the ceiling, so FULL is entered there and
// full_retrain_o rises at the end of C1 + 51.
// ============================================================================

void check_recovery_readapt() {
  int64_t m = 0;
  int64_t first_out = -1;
  for (int64_t n = 0; first_out < 0; ++n) {
    for (int lane = 0; lane < 2; ++lane) {
      const int64_t step = (4194304 - m + 1024);
      m += step >= 0 ? step / 2048 : -((-step + 2047) / 2048);
    }
    if ((m >> 8) > 4588) first_out = n;
  }

  Driver d(0);
  int mode = 0;
  int64_t ack_at = -1;
  std::vector<std::pair<bool, bool>> seen;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    in.mode   = uint8_t(mode);
    in.fr_ack = d.cycle() == ack_at;
    load_zero_set(in, d.cycle());
    if (int64_t(seen.size()) <= d.cycle()) seen.resize(d.cycle() + 1);
    seen[d.cycle()] = {out.fr_req, out.full_retrain};
  };
  for (uint32_t p = 0; p < 4; ++p) coef_write(d, 0x400u * p + 0x1C6u, 32u << 8);
  d.access(true, 0x038, 0x00140407u);
  d.access(true, kCommit, 1);
  d.access(true, kSchedHold, 0x08000002u);
  d.access(true, kRecDiv, 0xFFFF0004u);
  d.access(true, kRecRetrain, 0x00281000u);
  d.access(true, kAdaptCtrl, kRecEnable);
  d.idle_until(300);

  mode = 3;
  const int64_t s  = d.cycle();
  const int64_t c1 = s + 21 + first_out;
  ack_at = c1 + 10;
  d.idle_until(c1 + 19);
  d.access(true, kAdaptCtrl, kRecEnable | kFfeEnable);
  d.access(true, kAdaptCtrl, kRecEnable);
  d.idle_until(c1 + 24);
  d.access(true, kAdaptCtrl, kRecEnable | 0x1u);
  d.idle_until(c1 + 32);
  d.access(true, kAdaptCtrl, kRecEnable);
  d.idle_until(c1 + 60);

  auto level = [&](int64_t cycle, bool fr, bool full) {
    if (seen[cycle].first != fr || seen[cycle].second != full) {
      std::printf("FAIL readapt cycle C1 + %lld: fr_req %d full_retrain %d, expected %d %d\n",
                  static_cast<long long>(cycle - c1), int(seen[cycle].first), int(seen[cycle].second), int(fr),
                  int(full));
      ++failures;
    }
  };
  for (int64_t c = c1; c <= c1 + 3; ++c) level(c, false, false);
  for (int64_t c = c1 + 4; c <= c1 + 10; ++c) level(c, true, false);
  for (int64_t c = c1 + 11; c <= c1 + 51; ++c) level(c, false, false);
  for (int64_t c = c1 + 52; c <= c1 + 59; ++c) level(c, false, true);

  d.access(true, kCoefAddr, 0x1C3u);
  d.access(true, kCoefCmd, 1);
  expect_reg("FFE tap 3 after two READAPT updates", d.access(false, kCoefRdata, 0), 128);
  for (uint32_t tap : {0u, 31u, 32u, 100u, 255u}) {
    d.access(true, kCoefAddr, 0x400u + tap);
    d.access(true, kCoefCmd, 1);
    expect_reg("echo tap of pair 1 after eight READAPT updates", d.access(false, kCoefRdata, 0), 60);
  }
  expect_reg("ROLLBACK_CNT without a bank", d.access(false, kRollbackCnt, 0), 0);
  expect_reg("FULL_RETRAIN_CNT after READAPT", d.access(false, kFullCnt, 0), 1);
  expect_reg("REC_STATUS in FULL", d.access(false, kRecStatus, 0), 0x06);
}

// ============================================================================
// Rate change: from 10G to 2.5G sampled in DATA at R, flush at R + 1,
// full_retrain_o from R + 3 with REC_EN clear (it rises at the end of the
// cycle after the flush cycle). The same change in OFF raises nothing.
// ============================================================================

void check_rate_change_retrain() {
  for (int mode : {3, 0}) {
    Driver d(0);
    int rate = 0;
    int now_mode = 0;
    std::vector<bool> full;
    d.traffic = [&](PortsIn& in, const PortsOut& out) {
      in.rate = uint8_t(rate);
      in.mode = uint8_t(now_mode);
      load_zero_set(in, d.cycle());
      if (int64_t(full.size()) <= d.cycle()) full.resize(d.cycle() + 1);
      full[d.cycle()] = out.full_retrain;
    };
    d.idle_until(300);
    now_mode = mode;
    d.idle_until(400);
    rate = 2;
    const int64_t r = d.cycle();
    d.idle_until(r + 12);
    for (int64_t c = r; c < r + 12; ++c) {
      const bool want = mode == 3 && c >= r + 3;
      if (full[c] != want) {
        std::printf("FAIL rate change in mode %d: full_retrain_o %d at R + %lld\n", mode, int(full[c]),
                    static_cast<long long>(c - r));
        ++failures;
      }
    }
    expect_reg("FULL_RETRAIN_CNT after the rate change", d.access(false, kFullCnt, 0), mode == 3 ? 1 : 0);
  }
}

// ============================================================================
// Training registers: reset values, field masks, preset words on the bus
// ============================================================================

constexpr uint32_t kSchedSettle  = 0x074;
constexpr uint32_t kExportMse    = 0x07C;
constexpr uint32_t kExportDwell  = 0x080;
constexpr uint32_t kSuperStatus  = 0x084;
constexpr uint32_t kFfeStep      = 0x03C;
constexpr uint32_t kSchedTrain   = 0x0D8;
constexpr uint32_t kGuardGain    = 0x0DC;
constexpr uint32_t kGuardCtrl    = 0x0E0;
constexpr uint32_t kGuardFailCnt = 0x0E4;
constexpr uint32_t kRestartCnt   = 0x0E8;
constexpr uint32_t kPresetEnable = 1u << 4;
constexpr uint32_t kFfePc        = 1u << 5;
constexpr uint32_t kSchedEnable  = 1u << 8;
constexpr uint32_t kIrqFull      = 1u << 16;
constexpr uint32_t kIrqRestart   = 1u << 18;

uint32_t coef_read(Driver& d, uint32_t addr) {
  d.access(true, kCoefAddr, addr);
  d.access(true, kCoefCmd, 1);
  return d.access(false, kCoefRdata, 0);
}

void check_training_registers() {
  Driver d(0);
  const struct { uint32_t addr; uint32_t reset; uint32_t all_ones; } regs[] = {
      {0x038,         0x000D0C06u, 0},
      {kFfeStep,      0x00050B08u, 0},
      {0x058,         0x000D0C06u, 0},
      {0x05C,         0x00050B08u, 0},
      {kSchedHold,    0x10000040u, 0},
      {kSchedSettle,  0x01000100u, 0},
      {kExportMse,    0x00000C00u, 0},
      {kExportDwell,  0x00004000u, 0},
      {kSchedTrain,   0x01002000u, 0xFFFFFFFFu},
      {kGuardGain,    0x05A00360u, 0x0FFF0FFFu},
      {kGuardCtrl,    0x08000307u, 0x3FFF0F07u},
      {kGuardFailCnt, 0x00000000u, 0},
      {kRestartCnt,   0x00000000u, 0},
  };
  for (const auto& r : regs) expect_reg("training register reset", d.access(false, r.addr, 0), r.reset);
  for (const auto& r : regs) {
    if (r.all_ones == 0) continue;
    d.access(true, r.addr, 0xFFFFFFFFu);
    expect_reg("training register mask", d.access(false, r.addr, 0), r.all_ones);
  }
  d.access(true, kGuardFailCnt, 0);
  expect_reg("GUARD_FAIL_CNT writable", uint32_t(d.last_error()), 0);

  // presets read back sign extended from 28 and 24 bits, reset 0
  const struct { uint32_t addr; uint32_t data; uint32_t want; } words[] = {
      {0x1E0,            0x0FFFFFFFu, 0xFFFFFFFFu},
      {0x400 + 0x1F7,    0x07654321u, 0x07654321u},
      {0x800 + 0x1E6,    0x18000000u, 0xF8000000u},
      {0x341,            0x00800000u, 0xFF800000u},
      {0xC00 + 0x370,    0x127FFFFFu, 0x007FFFFFu},
  };
  for (const auto& w : words) expect_reg("preset reset", coef_read(d, w.addr), 0);
  for (const auto& w : words) coef_write(d, w.addr, w.data);
  d.idle_until(d.cycle() + 8);
  for (const auto& w : words) expect_reg("preset read back", coef_read(d, w.addr), w.want);

  // the neighbours of the preset ranges are unmapped
  for (uint32_t addr : {0x1F8u, 0x340u, 0x371u}) {
    d.access(true, kCoefAddr, addr);
    d.access(true, kCoefWdata, 1);
    if (!d.last_error()) {
      std::printf("FAIL word 0x%03x took a coefficient write\n", addr);
      ++failures;
    }
  }
}

// ============================================================================
// Preconditioned FFE update, TRAIN at 10G. With every tap 0, q = 0, err =
// -1152 and C = 64, the gradient of vector w is g[k] = -73728 n(w, k), n the
// lanes with 2w + l - k >= 0. Every sum is then a multiple of 2^5 after the
// four passes, so Q^T Q is exact as a matrix product here:
// v = (I - 0.75 L)^2 (I - 0.75 U)^2 g, with U[k][k + 1] = L[k + 1][k] = 1.
// Vectors 0 .. 18 read all-zero taps (vector w reads at w + 9 and the first
// update lands at the end of 27).
// ============================================================================

using Matrix = std::vector<std::vector<double>>;

Matrix product(const Matrix& a, const Matrix& b) {
  Matrix c(24, std::vector<double>(24, 0.0));
  for (int i = 0; i < 24; ++i) {
    for (int j = 0; j < 24; ++j) {
      for (int k = 0; k < 24; ++k) c[i][j] += a[i][k] * b[k][j];
    }
  }
  return c;
}

Matrix preconditioner() {
  Matrix upper(24, std::vector<double>(24, 0.0));
  Matrix lower = upper;
  for (int k = 0; k < 24; ++k) {
    upper[k][k] = 1.0;
    lower[k][k] = 1.0;
    if (k + 1 < 24) upper[k][k + 1] = -0.75;
    if (k > 0) lower[k][k - 1] = -0.75;
  }
  return product(product(lower, lower), product(upper, upper));
}

double rnd11(double v) { return std::floor(v / 2048.0 + 0.5); }

void check_ffe_preconditioned() {
  const Matrix m = preconditioner();
  for (int64_t sample : {28, 35, 46}) {
    const int vectors = int(sample - 27);
    std::vector<double> want(24, 0.0);
    for (int w = 0; w < vectors; ++w) {
      for (int i = 0; i < 24; ++i) {
        double v = 0.0;
        for (int k = 0; k < 24; ++k) v += m[i][k] * (-73728.0 * double(contributions(w + 1, k) - contributions(w, k)));
        want[i] -= rnd11(v);
      }
    }
    for (int tap = 0; tap < 24; ++tap) {
      Driver d(2);
      d.access(true, kAdaptCtrl, kFfeEnable | kFfePc);
      uint32_t value = 0;
      read_word(d, 0x1C0u + uint32_t(tap), sample, value);
      expect("ffe preconditioned", tap, sample, int32_t(value), int64_t(want[tap]));
    }
  }
}

// ============================================================================
// Preconditioner rounding, pair 0: the AGC gain state 0x040000 (gain 1/4)
// and ADC samples 1 and 2 on lanes 0 and 1 give C = 4 and 8, the cursor filter
// value 1200 and FFE_FLOOR 1. Yr = 1 on both lanes, so err = -1151 and
// g[k] = -1151 * 12 = -13812 on every tap (g / 4 odd, so passes 2 to 4
// floor), and u = rnd(v, 1). The enables are written together and reach the controls in
// cycle r + 1 (r the cycle after the access), so vector w updates when
// w + 27 >= r + 1 and is preconditioned when also w + 23 >= r + 1 (FFE_PC
// read at c_adc + 23). The 19 vectors from the first updated one read the
// written cursor only.
// ============================================================================

std::vector<double> passes(std::vector<double> g) {
  for (int pass = 0; pass < 4; ++pass) {
    std::vector<double> v(24);
    for (int k = 0; k < 24; ++k) {
      const int j = pass < 2 ? k + 1 : k - 1;
      const double other = (j >= 0 && j < 24) ? g[j] : 0.0;
      v[k] = g[k] - other + std::floor(other / 4.0);
    }
    g = v;
  }
  return g;
}

void check_ffe_precondition_rounding() {
  const double grad = -13812.0;
  const std::vector<double> step_pc = passes(std::vector<double>(24, grad));
  for (int tap = 0; tap < 24; ++tap) {
    Driver d(2);
    d.traffic = [](PortsIn& in, const PortsOut&) {
      for (int p = 0; p < dk::kPairs; ++p) {
        for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = int16_t(l + 1);
      }
    };
    coef_write(d, 0x240, 0x040000u);
    coef_write(d, 0x1C6, 1200u << 8);
    d.access(true, kFfeStep, 0x00050101u);
    d.access(true, kCommit, 1);
    d.idle_until(200);
    d.access(true, kAdaptCtrl, kFfeEnable | kFfePc);
    const int64_t r      = d.cycle();
    const int64_t first  = r - 26;
    const int64_t sample = first + 27 + 19;

    double want = tap == 6 ? 1200.0 * 256.0 : 0.0;
    for (int64_t w = first; w < first + 19; ++w) {
      const bool pc = w + 23 >= r + 1;
      want -= std::floor(((pc ? step_pc[tap] : grad) + 1.0) / 2.0);
    }
    uint32_t value = 0;
    read_word(d, 0x1C0u + uint32_t(tap), sample, value);
    expect("ffe preconditioner rounding", tap, sample, int32_t(value), int64_t(want));
  }
}

// ============================================================================
// Gain measure, TRAIN at 10G without adaptation: random samples A in
// [-200, 200], unit AGC gain and no replica give C = 16 A, and the cursor
// filter value 3000 gives Yu[n] = (48000 A[n - 6] + 2^12) >>> 13 and
// s[n] = +1 when Yu[n] >= 0. Pair 0 misses vector 10000, which with IMP_HOLD
// 64 flags vectors 10000 to 10064. Vectors 20000 to 20009 are QUIET, which
// empties the block and clears the measure from cycle 20019. A block of 16384
// unflagged TRAIN symbols completed by vector w shows the floor mean
// (sum >>> 14) from cycle w + 19. The first block also holds vectors read
// before the cursor was written, so cycles from 16500 on are compared, after
// the second block.
// ============================================================================

void check_gain_measure() {
  Driver d(2);
  std::mt19937 rng(5);
  std::vector<std::vector<int>> samples(dk::kPairs);
  const int64_t missing = 10000;
  const int64_t quiet   = 20000;
  const int64_t vectors = 40000;
  std::vector<std::vector<int>> seen(dk::kPairs);
  d.traffic = [&](PortsIn& in, const PortsOut&) {
    for (int p = 0; p < dk::kPairs; ++p) {
      seen[p].push_back(d.model().guard_gain(p));
      for (int l = 0; l < dk::kMaxLanes; ++l) {
        const int a = int(rng() % 401) - 200;
        in.adc_data[p][l] = int16_t(a);
        samples[p].push_back(p == 0 && d.cycle() == missing ? 0 : a);
      }
    }
    if (d.cycle() == missing) in.adc_valid = 0xE;
    if (d.cycle() >= quiet && d.cycle() < quiet + 10) in.mode = 1;
  };
  for (int p = 0; p < dk::kPairs; ++p) coef_write(d, 0x400u * uint32_t(p) + 0x1C6u, 3000u << 8);
  d.idle_until(vectors);

  for (int p = 0; p < dk::kPairs; ++p) {
    std::vector<int> want(size_t(vectors + 19), 0);
    int64_t sum   = 0;
    int     count = 0;
    for (int64_t w = 0; w < vectors; ++w) {
      if (w + 19 < vectors) want[size_t(w + 19)] = want[size_t(w + 18)];
      if (w >= quiet && w < quiet + 10) {
        sum   = 0;
        count = 0;
        if (w + 19 < vectors) want[size_t(w + 19)] = 0;
        continue;
      }
      if (p == 0 && w >= missing && w <= missing + 64) continue;
      for (int l = 0; l < 2; ++l) {
        const int64_t n  = 2 * w + l;
        const int64_t a  = n >= 6 ? samples[size_t(p)][size_t(n - 6)] : 0;
        const int64_t yu = int64_t(std::floor((48000.0 * double(a) + 4096.0) / 8192.0));
        sum += yu >= 0 ? yu : -yu;
        if (++count == 16384) {
          const int64_t mean = int64_t(std::floor(double(sum) / 16384.0));
          if (w + 19 < vectors) want[size_t(w + 19)] = int(mean);
          sum   = 0;
          count = 0;
        }
      }
    }
    int bad = 0;
    for (int64_t c = 16500; c < vectors; ++c) {
      if (seen[size_t(p)][size_t(c)] != want[size_t(c)] && bad++ < 4) {
        std::printf("FAIL gain measure pair %d cycle %lld: %d, expected %d\n", p, static_cast<long long>(c),
                    seen[size_t(p)][size_t(c)], want[size_t(c)]);
        ++failures;
      }
    }
  }
}

// ============================================================================
// Main-tap measure: a bus write landing at the end of cycle L shows in
// main_tap_o from L + 3 (taps as they stand two cycles earlier). The COMMIT
// access completes in cycle a = r - 1 (r the cycle after the access), the
// commit strobe is a + 1 at 10G and the write lands at the end of a + 4.
// ============================================================================

void check_main_tap() {
  Driver d(0);
  d.idle_until(4);
  if (!d.model().guard_main_tap(0)) {
    std::printf("FAIL main tap: zero taps do not give the cursor\n");
    ++failures;
  }
  const struct { uint32_t tap; int32_t filt; bool main; } writes[] = {
      {6, 1000, true}, {5, -1000, true}, {5, -1001, false}, {23, 1002, false}, {5, 0, false}, {6, -1002, true},
  };
  for (const auto& w : writes) {
    coef_write(d, 0x400u * 3 + 0x1C0u + w.tap, uint32_t(w.filt) << 8);
    const int64_t land = d.cycle() - 1 + 4;
    const bool before = d.model().guard_main_tap(3);
    d.idle_until(land + 2);
    if (d.model().guard_main_tap(3) != before) {
      std::printf("FAIL main tap changed before cycle L + 3 (tap %u)\n", w.tap);
      ++failures;
    }
    d.idle_until(land + 3);
    if (d.model().guard_main_tap(3) != w.main) {
      std::printf("FAIL main tap after tap %u = %d: %d, expected %d\n", w.tap, w.filt,
                  int(d.model().guard_main_tap(3)), int(w.main));
      ++failures;
    }
  }
}

// ============================================================================
// Schedule with presets, guard and restarts, 10G, ADC samples 0 (C = 0, so
// the FFE never moves) and DFE_SHIFT 31 (every DFE step rounds to 0).
// FFE_START = FFE_FLOOR = 11, EXPORT_MSE 0xFFFFFF (always below), DWELL 1,
// HOLDOFF 4, T_SETTLE 8, FFE_HOLD 5. TRAIN is sampled first at S:
// HOLD at the end of S, TSET at the end of S + 4, TDFE at S + 12 with the
// preset start in S + 13, TADP at S + 17 and the trigger at S + 18, so a
// round takes 14 strobes.
//
// Guard case: FFE preset tap 5 above tap 6 (MAIN rule, RESTART_LIMIT 2).
// The taps stand from S + 14, main_tap_o is 0 from S + 16 and the guard
// registered in S + 17 fails at S + 18, S + 32 and S + 46. The first two
// restart (events in S + 19 and S + 33, irq_o with RESTART enabled from
// S + 21), the third stops: full_retrain event in S + 47, full_retrain_o
// from S + 48, TADP kept, no export.
//
// Limit case: no rule, EXPORT_MSE 0 (no trigger), TRAIN_LIMIT 1 and
// RESTART_LIMIT 1. U counts the TDFE and TADP strobes from S + 13, so the
// retry is due at S + 13 + 255 = S + 268 (restart, irq_o from S + 271) and
// again at S + 532 (stop, full_retrain_o from S + 534).
//
// Preset race: as the guard case, but only pair 2 has tap 5 above tap 6, and
// its tap 6 preset is rewritten to 4000 by a write landing at the end of
// S + 13, the pulse cycle of the first preset start (COMMIT access complete
// in S + 9). The first start keeps 2000 and fails at S + 18, the restart
// loads 4000 at S + 27 and the guard passes at S + 32 (ex_valid_o from S + 34).
//
// Cursor case: PRESET_EN clear and FFE_HOLD 0, MAIN and B1 rules (B1 does not
// apply without PRESET_EN, b[1] being 0 against the preset 0x1234). The strobe entering
// TSET (S + 4) gives the cursor-only start, TSET goes to TADP at S + 12, the
// guard passes at S + 13 and ex_valid_o is high from S + 15. With FFE_HOLD 5
// the cursor-only start still skips TDFE and gives the same times.
//
// No start: PRESET_EN is set at the TSET entry and cleared by a write in
// S + 6, so neither initialization is given, the written cursor 777 stays
// and TSET goes straight to TADP at S + 12 (ex_valid_o from S + 15).
//
// B1 cases: B1 rule alone, B1_WINDOW 0x100, RESTART_LIMIT 2, DFE preset
// tap 1 0x123456 (b1_preset_o 0x1234). B1 armed: a bus write to DFE tap 1 of
// pair 2 (0x223456) lands at the end of S + 15, after the preset start, so
// the guard fails at S + 18, and the restart reloads the preset and passes
// at S + 32 (ex_valid_o from S + 34). With PRESET_EN cleared by a write
// complete in S + 13 the rule stays armed and fails the same way, and the
// restart gives a cursor-only start, which disarms it: TADP at S + 26 and
// ex_valid_o from S + 29. B1 without DFE start: DFE_EN is clear at the
// preset start and set by a write complete in S + 13, so the rule is never
// armed and the written b[1] of 0x2234 passes at S + 18. Late preset: the
// DFE preset tap 1 of pair 2 is raised to 0x223456 (b 0x2234, 0.5 above) by
// a write landing at the end of S + 15, during TDFE. b1_preset_o keeps the
// 0x1234 latched at the preset start, so the guard passes at S + 18
// (ex_valid_o from S + 20). B1 preset race: the same write lands at the end
// of S + 13, the pulse cycle, and the start loads and latches the old word,
// with the same times.
// ============================================================================

enum class Round {
  kGuard, kLimit, kCursor, kNeither, kB1Late, kPresetRace, kCursorHold, kB1Armed, kB1PresetOff, kB1NoDfe, kB1Race
};

void check_schedule(Round round) {
  const char* names[] = {"guard restart", "limit restart", "cursor start", "no start",
                         "late preset",   "preset race",   "cursor start with FFE_HOLD",
                         "B1 armed",      "B1 armed with PRESET_EN cleared", "B1 without DFE start",
                         "B1 preset race"};
  const char* name   = names[int(round)];
  const bool  cursor = round == Round::kCursor || round == Round::kCursorHold;
  const bool  b1     = round == Round::kB1Late || round == Round::kB1Armed || round == Round::kB1PresetOff ||
                  round == Round::kB1NoDfe || round == Round::kB1Race;
  Driver d(0);
  std::vector<PortsOut> outs;
  int64_t start = -1;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = 0;
    }
    in.ex_ready = true;
    if (start >= 0) outs.push_back(out);
  };
  for (int p = 0; p < dk::kPairs; ++p) {
    const uint32_t base = 0x400u * uint32_t(p);
    coef_write(d, base + 0x1E5u, 3000u << 8);
    coef_write(d, base + 0x1E6u, 2000u << 8);
    coef_write(d, base + 0x341u, 0x123456u);
    if (round == Round::kPresetRace && p != 2) coef_write(d, base + 0x1E6u, 4000u << 8);
  }
  d.access(true, kFfeStep, 0x001F0B0Bu);
  d.access(true, kCommit, 1);
  d.access(true, kSchedHold, 0x00010004u);
  d.access(true, 0x074, 0x00080001u);
  d.access(true, kExportMse, round == Round::kLimit ? 0u : 0xFFFFFFu);
  d.access(true, kExportDwell, 1);
  d.access(true, kSchedTrain, round == Round::kLimit ? 0x00010005u : round == Round::kCursor ? 0u : 5u);
  uint32_t guard = 0x0202u;
  if (round == Round::kLimit) guard = 0x0100u;
  if (b1) guard = 0x01000204u;
  if (cursor) guard = 0x0206u;
  d.access(true, kGuardCtrl, guard);
  d.access(true, kIrqEnable, kIrqRestart);
  if (round == Round::kNeither) coef_write(d, 0x400u * 2 + 0x1C6u, 777u << 8);
  const uint32_t preset = cursor ? 0u : kPresetEnable;
  const uint32_t adapt  = kSchedEnable | kFfeEnable | kDfeEnable;
  if (round == Round::kB1NoDfe) coef_write(d, 0x400u * 2 + 0x301u, 0x223456u);
  d.access(true, kAdaptCtrl, round == Round::kB1NoDfe ? (adapt & ~kDfeEnable) | preset : adapt | preset);
  if (round == Round::kB1Late || round == Round::kB1Race) {
    d.access(true, kCoefAddr, 0x400u * 2 + 0x341u);
    d.access(true, kCoefWdata, 0x223456u);
  } else if (round == Round::kB1Armed || round == Round::kB1PresetOff) {
    d.access(true, kCoefAddr, 0x400u * 2 + 0x301u);
    d.access(true, kCoefWdata, 0x223456u);
  } else if (round == Round::kPresetRace) {
    d.access(true, kCoefAddr, 0x400u * 2 + 0x1E6u);
    d.access(true, kCoefWdata, 4000u << 8);
  }
  d.idle_until(d.cycle() + 4);

  start = d.cycle();
  d.set_mode(2);
  const int64_t span = round == Round::kLimit ? 560 : 80;
  while (d.cycle() < start + span) {
    if (round == Round::kNeither && d.cycle() == start + 6) {
      d.access(true, kAdaptCtrl, adapt);
    } else if (round == Round::kB1Late && d.cycle() == start + 10) {
      d.access(true, kCommit, 1);
    } else if (round == Round::kB1Race && d.cycle() == start + 8) {
      d.access(true, kCommit, 1);
    } else if (round == Round::kPresetRace && d.cycle() == start + 8) {
      d.access(true, kCommit, 1);
    } else if ((round == Round::kB1Armed || round == Round::kB1PresetOff) && d.cycle() == start + 10) {
      d.access(true, kCommit, 1);
    } else if (round == Round::kB1PresetOff && d.cycle() == start + 12) {
      d.access(true, kAdaptCtrl, adapt);
    } else if (round == Round::kB1NoDfe && d.cycle() == start + 12) {
      d.access(true, kAdaptCtrl, adapt | preset);
    } else {
      d.step(nullptr);
    }
  }
  outs.resize(size_t(span));

  auto first_high = [&](auto field) -> int64_t {
    for (size_t i = 0; i < outs.size(); ++i) {
      if (field(outs[i])) return int64_t(i);
    }
    return -1;
  };
  const int64_t irq  = first_high([](const PortsOut& o) { return o.irq; });
  const int64_t full = first_high([](const PortsOut& o) { return o.full_retrain; });
  const int64_t ex   = first_high([](const PortsOut& o) { return o.ex_valid; });

  int64_t want_irq = -1, want_full = -1, want_ex = -1;
  uint32_t want_fail = 0, want_restart = 0, want_full_cnt = 0, want_phase = 5;
  switch (round) {
    case Round::kGuard:  want_irq = 21;  want_full = 48;  want_fail = 3; want_restart = 2; want_full_cnt = 1; break;
    case Round::kLimit:  want_irq = 271; want_full = 534; want_restart = 1; want_full_cnt = 1; break;
    case Round::kCursor:
    case Round::kCursorHold: want_ex = 15; break;
    case Round::kNeither: want_ex = 15; break;
    case Round::kB1Late:
    case Round::kB1Race:
    case Round::kB1NoDfe: want_ex = 20; break;
    case Round::kB1Armed: want_irq = 21; want_ex = 34; want_fail = 1; want_restart = 1; break;
    case Round::kB1PresetOff: want_irq = 21; want_ex = 29; want_fail = 1; want_restart = 1; break;
    case Round::kPresetRace: want_irq = 21; want_ex = 34; want_fail = 1; want_restart = 1; break;
  }
  if (irq != want_irq || full != want_full || ex != want_ex) {
    std::printf("FAIL %s: irq_o from S + %lld, full_retrain_o from S + %lld, ex_valid_o from S + %lld; "
                "expected %lld, %lld, %lld\n", name, static_cast<long long>(irq), static_cast<long long>(full),
                static_cast<long long>(ex), static_cast<long long>(want_irq), static_cast<long long>(want_full),
                static_cast<long long>(want_ex));
    ++failures;
  }
  expect_reg(name, d.access(false, kGuardFailCnt, 0), want_fail);
  expect_reg(name, d.access(false, kRestartCnt, 0), want_restart);
  expect_reg(name, d.access(false, kFullCnt, 0), want_full_cnt);
  expect_reg(name, d.access(false, kSuperStatus, 0) & 0x1F07u, want_phase | (11u << 8));
  const uint32_t irq_bits = d.access(false, kIrqStatus, 0) & (kIrqRestart | kIrqFull);
  expect_reg(name, irq_bits, (want_restart ? kIrqRestart : 0u) | (want_full_cnt ? kIrqFull : 0u));

  // the start of the last attempt: presets, or the cursor-only start
  uint32_t tap5 = 3000u << 8;
  uint32_t tap6 = 2000u << 8;
  if (cursor || round == Round::kB1PresetOff) {
    tap5 = 0;
    tap6 = 0x4000u << 8;
  } else if (round == Round::kNeither) {
    tap5 = 0;
    tap6 = 777u << 8;
  } else if (round == Round::kPresetRace) {
    tap6 = 4000u << 8;
  }
  expect_reg(name, coef_read(d, 0x400u * 2 + 0x1C5u), tap5);
  expect_reg(name, coef_read(d, 0x400u * 2 + 0x1C6u), tap6);
  uint32_t b1_tap = 0x123456u;
  if (round == Round::kB1NoDfe) b1_tap = 0x223456u;
  if (round == Round::kB1PresetOff) b1_tap = 0;
  if (!cursor && round != Round::kNeither) expect_reg(name, coef_read(d, 0x400u * 2 + 0x301u), b1_tap);
}

// ============================================================================
// Class change during an attempt, 10G, ADC samples 0 and DFE_SHIFT 31 (no tap
// moves), HOLDOFF 4, T_SETTLE 8, FFE_HOLD 3000, MAIN and B1 rules,
// RESTART_LIMIT 2. The first class has FFE tap 5 above tap 6 on every pair.
// While its attempt runs in TDFE the host writes a second class (random FFE
// taps below 1000 with a cursor of 4000, random DFE taps) into every preset
// word. The running taps keep the first class, its guard fails at
// T1 = S + 12 + 3000 + 1 and the restart loads the second class, which
// passes at T2 = T1 + 8 + 3000 + 1 and is exported from T2 + 2 as its DFE
// words >>> 8, tap 1 limited to +-16383.
// ============================================================================

void check_class_change() {
  Driver d(0);
  std::mt19937 rng(11);
  std::vector<PortsOut> outs;
  int64_t start = -1;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = 0;
    }
    in.ex_ready = true;
    if (start >= 0) outs.push_back(out);
  };
  uint32_t ffe[dk::kPairs][24];
  uint32_t dfe[dk::kPairs][49];
  for (int p = 0; p < dk::kPairs; ++p) {
    for (int k = 0; k < 24; ++k) ffe[p][k] = uint32_t((int32_t(rng() % 2000) - 999) * 256) & 0x0FFFFFFFu;
    ffe[p][6] = 4000u << 8;
    for (int k = 1; k <= 48; ++k) dfe[p][k] = (rng() & 0x3FFFFFu) - 0x200000u;
    dfe[p][1] = (0x4C0000u + (rng() & 0x7FFFFu)) * (p & 1 ? 1u : 0xFFFFFFFFu);
    for (int k = 1; k <= 48; ++k) dfe[p][k] &= 0xFFFFFFu;
  }
  for (int p = 0; p < dk::kPairs; ++p) {
    const uint32_t base = 0x400u * uint32_t(p);
    coef_write(d, base + 0x1E5u, 3000u << 8);
    coef_write(d, base + 0x1E6u, 2000u << 8);
    coef_write(d, base + 0x341u, 0x123456u);
  }
  d.access(true, kFfeStep, 0x001F0B0Bu);
  d.access(true, kCommit, 1);
  d.access(true, kSchedHold, 0x00010004u);
  d.access(true, kSchedSettle, 0x00080001u);
  d.access(true, kExportMse, 0xFFFFFFu);
  d.access(true, kExportDwell, 1);
  d.access(true, kSchedTrain, 3000);
  d.access(true, kGuardCtrl, 0x01000206u);
  d.access(true, kAdaptCtrl, kSchedEnable | kFfeEnable | kDfeEnable | kPresetEnable);
  d.idle_until(d.cycle() + 4);

  start = d.cycle();
  d.set_mode(2);
  d.idle_until(start + 14);
  for (int p = 0; p < dk::kPairs; ++p) {
    const uint32_t base = 0x400u * uint32_t(p);
    for (int k = 0; k < 24; ++k) coef_write(d, base + 0x1E0u + uint32_t(k), ffe[p][k]);
    for (int k = 1; k <= 48; ++k) coef_write(d, base + 0x340u + uint32_t(k), dfe[p][k]);
  }
  const int64_t t1 = 12 + 3000 + 1;
  const int64_t t2 = t1 + 8 + 3000 + 1;
  if (d.cycle() >= start + t1 - 20) {
    std::printf("FAIL class change: preset writes ran until S + %lld\n", static_cast<long long>(d.cycle() - start));
    ++failures;
  }
  expect_reg("class change, running FFE tap 6", coef_read(d, 0x400u * 3 + 0x1C6u), 2000u << 8);
  expect_reg("class change, running DFE tap 1", coef_read(d, 0x400u * 3 + 0x301u), 0x123456u);
  d.idle_until(start + t2 + 2 + 192 + 8);

  int64_t ex = -1;
  int words = 0;
  for (size_t i = 0; i < outs.size(); ++i) {
    if (!outs[i].ex_valid) continue;
    if (ex < 0) ex = int64_t(i);
    const int p = outs[i].ex_pair;
    const int k = outs[i].ex_tap;
    int64_t want = int64_t(int32_t(dfe[p][k] << 8) >> 16);
    if (k == 1) want = std::max<int64_t>(-16383, std::min<int64_t>(16383, want));
    if (outs[i].ex_coef != want && words < 1000) {
      std::printf("FAIL class change: exported pair %d tap %d %d, expected %lld\n", p, k, outs[i].ex_coef,
                  static_cast<long long>(want));
      ++failures;
      words = 1000;
    }
    if (words < 1000) ++words;
  }
  if (ex != t2 + 2 || words != 192) {
    std::printf("FAIL class change: ex_valid_o from S + %lld with %d words, expected S + %lld with 192\n",
                static_cast<long long>(ex), words, static_cast<long long>(t2 + 2));
    ++failures;
  }
  expect_reg("class change GUARD_FAIL_CNT", d.access(false, kGuardFailCnt, 0), 1u);
  expect_reg("class change RESTART_CNT", d.access(false, kRestartCnt, 0), 1u);
  for (int p = 0; p < dk::kPairs; ++p) {
    for (int k : {0, 6, 23}) {
      expect_reg("class change FFE tap", coef_read(d, 0x400u * uint32_t(p) + 0x1C0u + uint32_t(k)),
                 uint32_t(int32_t(ffe[p][k] << 4) >> 4));
    }
  }
}

// ============================================================================
// Timing loop in training, 10G: random samples in [-100, 100] with a cursor
// of 3000 (preset or written), TIM_EN with KP, KI and KO shifts 0, HOLDOFF 4,
// T_SETTLE 8, FFE_HOLD 200, FFE_START 8. The loop is held in TDFE and in
// TADP until A reaches FFE_FLOOR 11, and released from the cycle after. With
// PRESET_EN set and ANNEAL 1, TDFE runs from S + 13 to S + 212 and A reaches
// 11 at the end of S + 215, so phase_o does not move before S + 217. With
// PRESET_EN clear TSET goes straight to TADP at the end of S + 12, and with
// ANNEAL 64 A reaches 11 at the end of S + 204, so phase_o does not move
// before S + 206. Either loop must move by S + 320.
// ============================================================================

void check_timing_hold(bool preset) {
  Driver d(0);
  std::mt19937 rng(3);
  std::vector<uint16_t> phase;
  int64_t start = -1;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < dk::kMaxLanes; ++l) in.adc_data[p][l] = int16_t(int(rng() % 201) - 100);
    }
    if (start >= 0) phase.push_back(out.phase[0]);
  };
  for (int p = 0; p < dk::kPairs; ++p) {
    coef_write(d, 0x400u * uint32_t(p) + (preset ? 0x1E6u : 0x1C6u), 3000u << 8);
  }
  d.access(true, 0x018, 0);
  d.access(true, kCommit, 1);
  d.access(true, 0x00C, 1u << 3);
  d.access(true, kSchedHold, preset ? 0x00010004u : 0x00400004u);
  d.access(true, kSchedSettle, 0x00080001u);
  d.access(true, kSchedTrain, 200);
  d.access(true, kAdaptCtrl, kSchedEnable | (preset ? kPresetEnable | kFfeEnable : 0u));
  d.idle_until(d.cycle() + 4);

  start = d.cycle();
  d.set_mode(2);
  d.idle_until(start + 320);
  int64_t moved = -1;
  for (size_t i = 1; i < phase.size(); ++i) {
    if (phase[i] != phase[0]) {
      moved = int64_t(i);
      break;
    }
  }
  const bool ok = preset ? (moved >= 217 && moved <= 320) : (moved >= 206 && moved <= 320);
  if (!ok) {
    std::printf("FAIL timing hold with PRESET_EN %d: phase_o first moved at S + %lld\n", int(preset),
                static_cast<long long>(moved));
    ++failures;
  }
}

// ============================================================================
// First TADP update, 10G, ADC samples 4 (C = 64): FFE_START 8, FFE_FLOOR 11,
// ANNEAL 4096 (A stays 8), HOLDOFF 4, T_SETTLE 40 and FFE_INIT 0, so either
// start leaves every FFE tap 0. TRAIN is sampled first at S and TSET ends at
// S + 44. Cursor start (PRESET_EN clear, FFE_HOLD 0): TADP from the end of
// S + 44. Preset start (zero presets, FFE_HOLD 5): TDFE to the end of S + 49.
// The first TADP update, of vector E - 26 (E the strobe entering TADP), is
// written at the end of E + 1 with the shift of cycle E, FFE_START in TSET
// and TDFE. Its vector reads all-zero taps, so err = -1152, g[k] = -147456
// and every tap takes -rnd(g, 8) = 576 (72 with FFE_FLOOR).
// ============================================================================

void check_first_tadp_update(bool preset) {
  const int64_t enter = preset ? 49 : 44;
  for (int tap : {0, 6, 23}) {
    for (int64_t after = 0; after <= 3; ++after) {
      Driver d(0);
      d.access(true, kFfeStep, 0x001F0B08u);
      d.access(true, kCommit, 1);
      d.access(true, 0x078, 0);
      d.access(true, kSchedHold, 0x10000004u);
      d.access(true, kSchedSettle, 0x00280001u);
      d.access(true, kExportMse, 0);
      d.access(true, kSchedTrain, preset ? 5u : 0u);
      d.access(true, kAdaptCtrl, kSchedEnable | kFfeEnable | (preset ? kPresetEnable : 0u));
      d.idle_until(d.cycle() + 4);
      const int64_t start = d.cycle();
      d.set_mode(2);
      const int64_t sample = start + enter + 1 + after;
      uint32_t value = 0;
      read_word(d, 0x400u + 0x1C0u + uint32_t(tap), sample, value);
      expect(preset ? "first TADP update after TDFE" : "first TADP update after TSET", tap, sample - start,
             int32_t(value), 576 * after);
    }
  }
}

// ============================================================================
// First TADP update after a restart, 10G, ADC samples 4, zero presets,
// FFE_START 8, FFE_FLOOR 11, ANNEAL 1, DFE_SHIFT 31, HOLDOFF 4, T_SETTLE 8,
// FFE_HOLD 30, DWELL 1 and the GAIN rule alone (gain_o is still 0),
// RESTART_LIMIT 1. The first attempt enters TADP at the end of S + 42, A
// reaches 11 at S + 45 and the guard fails at S + 46. The restart gives the
// preset start in S + 55 and TADP at the end of E = S + 84, with A still 11
// until then. The first update (vector E - 26, reading the zero taps) is
// written at the end of E + 1 with FFE_START and the second at E + 2 with A
// = 8, so every tap is 0, 576 and 1152 in cycles E + 1 to E + 3.
// ============================================================================

void check_first_tadp_update_after_restart() {
  const int64_t enter = 84;
  for (int tap : {0, 6, 23}) {
    for (int64_t after = 0; after <= 2; ++after) {
      Driver d(0);
      d.access(true, kFfeStep, 0x001F0B08u);
      d.access(true, kCommit, 1);
      d.access(true, kSchedHold, 0x00010004u);
      d.access(true, kSchedSettle, 0x00080001u);
      d.access(true, kExportMse, 0xFFFFFFu);
      d.access(true, kExportDwell, 1);
      d.access(true, kSchedTrain, 30);
      d.access(true, kGuardCtrl, 0x0101u);
      d.access(true, kAdaptCtrl, kSchedEnable | kFfeEnable | kDfeEnable | kPresetEnable);
      d.idle_until(d.cycle() + 4);
      const int64_t start = d.cycle();
      d.set_mode(2);
      const int64_t sample = start + enter + 1 + after;
      uint32_t value = 0;
      read_word(d, 0x800u + 0x1C0u + uint32_t(tap), sample, value);
      expect("first TADP update after a restart", tap, sample - start, int32_t(value), 576 * after);
      if (tap == 0 && after == 0) expect_reg("restart before the first update", d.access(false, kRestartCnt, 0), 1u);
    }
  }
}

// ============================================================================
// Training bound, 10G: EXPORT_MSE 0 (no trigger), TRAIN_LIMIT 1, RESTART_LIMIT
// 3, HOLDOFF 4 and PRESET_EN set. TSET is entered from HOLD at e = S + 4, and
// the stop falls on the strobe e + 4 * (T_SETTLE + 256), T_SETTLE 0 counted
// as 1, whatever FFE_HOLD is. full_retrain_o rises at the end of the cycle
// after it.
// ============================================================================

void check_training_bound(uint32_t settle, uint32_t hold) {
  Driver d(0);
  std::vector<PortsOut> outs;
  int64_t start = -1;
  d.traffic = [&](PortsIn&, const PortsOut& out) {
    if (start >= 0) outs.push_back(out);
  };
  d.access(true, kSchedHold, 0x00010004u);
  d.access(true, kSchedSettle, (settle << 16) | 1u);
  d.access(true, kExportMse, 0);
  d.access(true, kSchedTrain, 0x00010000u | hold);
  d.access(true, kGuardCtrl, 0x0300u);
  d.access(true, kAdaptCtrl, kSchedEnable | kFfeEnable | kDfeEnable | kPresetEnable);
  d.idle_until(d.cycle() + 4);

  start = d.cycle();
  d.set_mode(2);
  d.idle_until(start + 1200);
  const int64_t stop = 4 + 4 * ((settle == 0 ? 1 : int64_t(settle)) + 256);
  int64_t full = -1;
  for (size_t i = 0; i < outs.size(); ++i) {
    if (outs[i].full_retrain) {
      full = int64_t(i);
      break;
    }
  }
  if (full != stop + 2) {
    std::printf("FAIL training bound T_SETTLE %u FFE_HOLD %u: full_retrain_o from S + %lld, expected %lld\n", settle,
                hold, static_cast<long long>(full), static_cast<long long>(stop + 2));
    ++failures;
  }
  expect_reg("training bound RESTART_CNT", d.access(false, kRestartCnt, 0), 3u);
  expect_reg("training bound FULL_RETRAIN_CNT", d.access(false, kFullCnt, 0), 1u);
}

// ============================================================================
// GAIN rule, 10G: ADC samples 4 (C = 64) and the written cursor filter value
// 147456 give Yu = (147456 * 64 + 2^12) >>> 13 = 1152 on every symbol, so
// gain_o is 1152 from the first complete block (vectors S to S + 8191, shown
// from S + 8210). FFE_EN clear (no FFE start, no FFE update), DFE_EN and
// PRESET_EN with zero presets and DFE_SHIFT 31, HOLDOFF 4, T_SETTLE 8300,
// FFE_HOLD 5: TADP at the end of S + 8309 and the trigger at S + 8310. Only
// the GAIN rule, RESTART_LIMIT 0: a pass exports (ex_valid_o from S + 8312),
// a failure stops at once (full_retrain_o from S + 8312, no restart).
// ============================================================================

void check_gain_rule(uint32_t limits, bool pass) {
  Driver d(0);
  std::vector<PortsOut> outs;
  int64_t start = -1;
  d.traffic = [&](PortsIn& in, const PortsOut& out) {
    in.ex_ready = true;
    if (start >= 0) outs.push_back(out);
  };
  for (int p = 0; p < dk::kPairs; ++p) coef_write(d, 0x400u * uint32_t(p) + 0x1C6u, 147456u << 8);
  d.access(true, kFfeStep, 0x001F0B0Bu);
  d.access(true, kCommit, 1);
  d.access(true, kSchedHold, 0x00010004u);
  d.access(true, kSchedSettle, 0x206C0001u);
  d.access(true, kExportMse, 0xFFFFFFu);
  d.access(true, kExportDwell, 1);
  d.access(true, kSchedTrain, 5);
  d.access(true, kGuardGain, limits);
  d.access(true, kGuardCtrl, 0x1u);
  d.access(true, kAdaptCtrl, kSchedEnable | kDfeEnable | kPresetEnable);
  d.idle_until(d.cycle() + 4);

  start = d.cycle();
  d.set_mode(2);
  d.idle_until(start + 8400);
  if (d.model().guard_gain(1) != 1152) {
    std::printf("FAIL gain rule: gain_o %d, expected 1152\n", d.model().guard_gain(1));
    ++failures;
  }
  int64_t ex = -1, full = -1;
  for (size_t i = 0; i < outs.size(); ++i) {
    if (ex < 0 && outs[i].ex_valid) ex = int64_t(i);
    if (full < 0 && outs[i].full_retrain) full = int64_t(i);
  }
  const int64_t want_ex   = pass ? 8312 : -1;
  const int64_t want_full = pass ? -1 : 8312;
  if (ex != want_ex || full != want_full) {
    std::printf("FAIL gain rule 0x%08x: ex_valid_o from S + %lld, full_retrain_o from S + %lld; expected %lld, %lld\n",
                limits, static_cast<long long>(ex), static_cast<long long>(full), static_cast<long long>(want_ex),
                static_cast<long long>(want_full));
    ++failures;
  }
  expect_reg("gain rule GUARD_FAIL_CNT", d.access(false, kGuardFailCnt, 0), pass ? 0u : 1u);
  expect_reg("gain rule RESTART_CNT", d.access(false, kRestartCnt, 0), 0u);
  expect_reg("gain rule FULL_RETRAIN_CNT", d.access(false, kFullCnt, 0), pass ? 0u : 1u);
}

}  // namespace

// ============================================================================
// Precoder: look-ahead coefficients with 16 fraction bits and six symbols
// from a zero state, worked out by hand from the recursion
// ============================================================================

void check_thp() {
  int16_t taps[48] = {16383, -5000, 1234};
  const dk::ThpSet set = dk::thp_prepare(taps);
  expect("precoder N2", 0, 0, set.n2, 8191);
  const int64_t look[4] = {-236584, 220915, -59738, 9871};
  for (int k = 2; k <= 5; ++k) expect("precoder C", k, 0, set.c[k], look[k - 2]);

  dk::ThpPrecoder thp;
  const int levels[6] = {15, -15, 7, 13, -1, 15};
  const int64_t codes[6] = {480, -416, 325, 464, 324, 66};
  const int64_t folds[6] = {0, -1, 1, -1, -1, 0};
  const int64_t fine[6] = {30720, -26620, 20787, 29714, 20762, 4205};
  for (int n = 0; n < 6; ++n) {
    expect("precoder code", n, n, thp.step(levels[n], set), codes[n]);
    expect("precoder fold count", n, n, thp.last().w, folds[n]);
    expect("precoder fed-back value", n, n, thp.last().xf, fine[n]);
  }
}

// ============================================================================
// Cable diagnostics: class, flags and distance of constructed tap vectors
// ============================================================================

constexpr uint32_t kDiagCtrl    = 0x0F0;
constexpr uint32_t kDiagStatus  = 0x0F4;
constexpr uint32_t kDiagResult  = 0x200;
constexpr uint32_t kDiagWindow  = 0x300;   // 10G set
constexpr uint32_t kDiagScale   = 0x308;
constexpr uint32_t kDiagTh0     = 0x310;
constexpr uint32_t kIrqDiagDone = 1u << 19;

struct DiagExpect {
  uint32_t result;
  uint32_t dist;
  uint32_t peak;
  uint32_t hyb;
  uint32_t ga;
};

// echo tap k of a pair with its filter bits Fe and random guard bits
void write_echo(Driver& d, int pair, int tap, int32_t fe, uint32_t guard) {
  coef_write(d, 0x400u * uint32_t(pair) + uint32_t(tap), (uint32_t(fe) << 8) | (guard & 0xFF));
}

// start, then poll BUSY; false when the scan did not end in time
bool diag_scan(Driver& d, uint32_t ctrl) {
  d.access(true, kIrqStatus, kIrqDiagDone);
  d.access(true, kDiagCtrl, ctrl | 1u);
  // BUSY shows from the cycle after the start cycle
  d.idle_until(d.cycle() + 1);
  for (int poll = 0; poll < 2000; ++poll) {
    if ((d.access(false, kDiagStatus, 0) & 1u) == 0) {
      return (d.access(false, kIrqStatus, 0) & kIrqDiagDone) != 0;
    }
  }
  return false;
}

void expect_diag(Driver& d, const char* what, int pair, const DiagExpect& want) {
  const uint32_t base = kDiagResult + 0x20u * uint32_t(pair);
  char text[96];
  const char* names[5] = {"DIAG_RESULT", "DIAG_DIST", "DIAG_PEAK", "DIAG_HYB", "DIAG_GA"};
  const uint32_t values[5] = {want.result, want.dist, want.peak, want.hyb, want.ga};
  for (int i = 0; i < 5; ++i) {
    std::snprintf(text, sizeof text, "diagnostic %s pair %d %s", what, pair, names[i]);
    expect_reg(text, d.access(false, base + 4u * uint32_t(i), 0), values[i]);
  }
}

// Written from the rules of the specification as a whole-vector search, to
// be checked against the engine that takes the answers one by one.
DiagExpect diag_reference(const std::vector<int32_t>& fe, uint32_t ga, uint32_t window, uint32_t scale,
                          const uint32_t th[8], bool polarity) {
  const int64_t taps  = int64_t(fe.size());
  const int64_t first_window = window & 0x3F;
  const int64_t last_window  = std::max<int64_t>(first_window, (window >> 8) & 0x3F);
  const int64_t skip  = (window >> 16) & 0xFF;
  const int64_t cal   = int64_t(int8_t(uint8_t(window >> 24)));
  const int64_t gain  = (ga >> 8) & 0xFFFF;
  const int     shift = int((scale >> 16) & 7);

  int64_t hyb = first_window;
  for (int64_t k = first_window; k <= last_window; ++k)
    if (std::llabs(fe[k]) > std::llabs(fe[hyb])) hyb = k;
  const int64_t origin = hyb + cal;
  const int64_t first  = std::max<int64_t>(0, origin + skip);

  auto segment = [&](int64_t k) { return std::min<int64_t>(7, (k - origin) >> shift); };
  auto threshold = [&](int64_t k, bool fault) {
    const int64_t word = fault ? th[segment(k)] >> 16 : th[segment(k)] & 0xFFFF;
    return (word * gain + 2048) / 4096;
  };
  auto above = [&](int64_t k) { return std::llabs(fe[k]) > threshold(k, false); };

  DiagExpect r{};
  r.ga  = ga;
  r.hyb = uint32_t(fe[hyb]);
  int64_t start = first;
  while (start < taps && !above(start)) ++start;
  if (start >= taps) {
    r.result = 1u | uint32_t(hyb << 16);
    return r;
  }
  int64_t end = start;
  while (end + 1 < taps && above(end + 1)) ++end;
  int64_t peak = start;
  for (int64_t k = start; k <= end; ++k)
    if (std::llabs(fe[k]) > std::llabs(fe[peak])) peak = k;

  const bool neg = (fe[peak] < 0) != polarity;
  const bool big = std::llabs(fe[peak]) > threshold(peak, true);
  const uint32_t cls = big ? (neg ? 3u : 2u) : (neg ? 5u : 4u);
  r.result = cls | (end == taps - 1 ? 0x10u : 0u) | (start == first ? 0x20u : 0u) | uint32_t(peak << 8) |
             uint32_t(hyb << 16);
  r.dist = uint32_t(std::min<int64_t>(65535, ((peak - origin) * int64_t(scale & 0xFFFF) + 128) / 256));
  r.peak = uint32_t(fe[peak]);
  return r;
}

// Full build at 10G, the 10G set written with window 2 to 14, skip 14,
// MISMATCH / FAULT 3097 / 15487, 2725 / 13626 and 803 / 4016 in segments 0, 1
// and 7, and the reset scale. The values of the constructed cases are worked
// out by hand:
//   pair 1, GA 0x0C0000 (G 0.75): Tm[1] = 2044, Tf[1] = 10220. The run is
//     taps 60 to 63, taps 61 and 62 tie at 10220 so m = 61, not above Tf:
//     low impedance, d = 53, DIST = (53 * 3262 + 128) >> 8 = 675.
//   pair 0: every tap 0, no reflection, hybrid peak at HYB_FIRST = 2.
//   pair 3, POLARITY: taps 2 and 14 tie at 70000 so h = 2, f = 16, the run
//     starts at f (TAIL), m = 17 with -15488 above Tf[0] = 15487 and the sign
//     inverted: open, DIST = (15 * 3262 + 128) >> 8 = 191.
//   pair 2, CAL -100, SKIP 255, scale 0xFFFF: o = -90, f = 165, the run
//     254 to 255 ends on the last tap (CUT), -4017 above Tf[7] = 4016: short,
//     d = 345, DIST saturated to 65535.
//   pair 0 again with CAL 127, SKIP 255: f beyond the last tap, no reflection.
void check_diag_arithmetic() {
  Driver d(0);
  std::mt19937 rng(11);

  // the 10G set of the cases above
  d.access(true, kDiagWindow, 0x000E0E02u);
  d.access(true, kDiagTh0, (15487u << 16) | 3097u);
  d.access(true, kDiagTh0 + 4, (13626u << 16) | 2725u);
  d.access(true, kDiagTh0 + 28, (4016u << 16) | 803u);

  // pair 1 and pair 0
  coef_write(d, 0x400u + 0x240u, 0x0C0000u);
  const std::vector<std::pair<int, int32_t>> pair1 = {
      {6, 20000}, {8, -45000}, {9, 45000}, {59, 2044}, {60, -2045}, {61, -10220}, {62, 10220}, {63, 2100}, {70, -30000}};
  for (const auto& t : pair1) write_echo(d, 1, t.first, t.second, rng());
  if (!diag_scan(d, 0x3u << 4)) {
    std::printf("FAIL diagnostic scan of pairs 0 and 1 did not end with DIAG_DONE\n");
    ++failures;
  }
  expect_diag(d, "all zero", 0, {0x00020001u, 0, 0, 0, 0x100000u});
  expect_diag(d, "low impedance", 1, {0x00083D05u, 675, 0xFFFFD814u, 0xFFFF5038u, 0x0C0000u});

  // pair 3 with the polarity inverted
  const std::vector<std::pair<int, int32_t>> pair3 = {{2, 70000}, {14, -70000}, {16, -3098}, {17, -15488}, {40, 90000}};
  for (const auto& t : pair3) write_echo(d, 3, t.first, t.second, rng());
  if (!diag_scan(d, (0x8u << 4) | 0x100u)) {
    std::printf("FAIL diagnostic scan of pair 3 did not end with DIAG_DONE\n");
    ++failures;
  }
  expect_diag(d, "tail", 3, {0x00021122u, 191, 0xFFFFC380u, 0x00011170u, 0x100000u});
  expect_diag(d, "kept", 1, {0x00083D05u, 675, 0xFFFFD814u, 0xFFFF5038u, 0x0C0000u});

  // pair 2 with a negative origin
  d.access(true, kDiagWindow, 0x9CFF0E02u);
  d.access(true, kDiagScale, 0x0005FFFFu);
  const std::vector<std::pair<int, int32_t>> pair2 = {{10, 1000}, {254, 900}, {255, -4017}};
  for (const auto& t : pair2) write_echo(d, 2, t.first, t.second, rng());
  if (!diag_scan(d, 0x4u << 4)) {
    std::printf("FAIL diagnostic scan of pair 2 did not end with DIAG_DONE\n");
    ++failures;
  }
  expect_diag(d, "cut", 2, {0x000AFF13u, 65535, 0xFFFFF04Fu, 0x000003E8u, 0x100000u});

  d.access(true, kDiagWindow, 0x7FFF0E02u);
  if (!diag_scan(d, 0x1u << 4)) {
    std::printf("FAIL diagnostic scan with no scanned tap did not end with DIAG_DONE\n");
    ++failures;
  }
  expect_diag(d, "no scanned tap", 0, {0x00020001u, 0, 0, 0, 0x100000u});

  // random sparse vectors near the thresholds against the reference search
  uint32_t th[8];
  for (int s = 0; s < 8; ++s) th[s] = d.access(false, kDiagTh0 + 4u * uint32_t(s), 0);
  for (int trial = 0; trial < 12; ++trial) {
    const uint32_t window = (uint32_t(rng() % 9) << 24) | ((8u + rng() % 20) << 16) | ((rng() % 24) << 8) | (rng() % 16);
    const uint32_t scale  = (uint32_t(rng() % 8) << 16) | (rng() & 0xFFFF);
    const uint32_t ga     = 0x040000u + (rng() % 0x200000u);
    const bool polarity   = rng() & 1u;
    d.access(true, kDiagWindow, window);
    d.access(true, kDiagScale, scale);
    coef_write(d, 0x400u * 2 + 0x240u, ga);

    std::vector<int32_t> fe(256, 0);
    for (int k = 0; k < 24; ++k) fe[k] = int32_t(rng() % 60001) - 30000;
    for (int k = 24; k < 256; ++k) {
      const uint32_t pick = rng() % 8;
      if (pick < 3) fe[k] = int32_t(rng() % 9001) - 4500;
      else if (pick == 3) fe[k] = int32_t(rng() % 40001) - 20000;
    }
    for (int k = 0; k < 256; ++k) write_echo(d, 2, k, fe[k], rng());
    if (!diag_scan(d, (0x4u << 4) | (polarity ? 0x100u : 0u))) {
      std::printf("FAIL diagnostic random trial %d did not end with DIAG_DONE\n", trial);
      ++failures;
    }
    char what[32];
    std::snprintf(what, sizeof what, "random trial %d", trial);
    expect_diag(d, what, 2, diag_reference(fe, ga, window, scale, th, polarity));
  }
}

int main() {
  check_thp();
  check_train_convergence(kFfeEnable, true, false);
  check_train_convergence(0x1, false, true);
  check_echo_convergence();
  check_cancellers();
  check_ffe();
  check_dfe();
  check_ffe_data(0);
  check_ffe_data(1u << 5);
  check_secded();
  check_recovery_registers();
  check_recovery_failure();
  check_recovery_rollback(false);
  check_recovery_rollback(true);
  check_recovery_readapt();
  check_recent_rollback(false);
  check_recent_rollback(true);
  check_rate_change_retrain();
  check_training_registers();
  check_ffe_preconditioned();
  check_ffe_precondition_rounding();
  check_gain_measure();
  check_main_tap();
  check_schedule(Round::kGuard);
  check_schedule(Round::kLimit);
  check_schedule(Round::kCursor);
  check_schedule(Round::kNeither);
  check_schedule(Round::kB1Late);
  check_schedule(Round::kB1Race);
  check_schedule(Round::kPresetRace);
  check_schedule(Round::kCursorHold);
  check_schedule(Round::kB1Armed);
  check_schedule(Round::kB1PresetOff);
  check_schedule(Round::kB1NoDfe);
  check_class_change();
  check_timing_hold(true);
  check_timing_hold(false);
  check_first_tadp_update(false);
  check_first_tadp_update(true);
  check_first_tadp_update_after_restart();
  check_training_bound(0, 0);
  check_training_bound(0, 100);
  check_training_bound(8, 300);
  check_gain_rule(0x04800480u, true);
  check_gain_rule(0x04800481u, false);
  check_gain_rule(0x047F0000u, false);
  check_gain_rule(0x0FFF0000u, true);
  check_diag_arithmetic();
  std::printf("model self-check: %s (%d mismatches)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
