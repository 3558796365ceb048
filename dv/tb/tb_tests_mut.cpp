// ============================================================================
// tb_tests_mut.cpp : canceller adaptation and output clamp tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdlib>
#include <string>

#include "dk_regs.h"
#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Helpers
// ============================================================================

constexpr int kEchoWords       = 0x100;
constexpr int kSegmentStrobes  = 2500;

int32_t echo_value(uint32_t word) { return static_cast<int32_t>(word << 6) >> 6; }

// echo tap of pair 0 with the largest case coefficient
int largest_echo_tap(const CaseFile& c) {
  int best = 0;
  int64_t best_size = -1;
  for (int k = 0; k < kEchoWords; ++k) {
    const auto found = c.coef.find(reg::echo_word(0, k));
    if (found == c.coef.end()) continue;
    const int64_t size = std::llabs(found->second);
    if (size > best_size) {
      best_size = size;
      best = k;
    }
  }
  return best;
}

struct Segment {
  int         mode;
  PartnerMode partner;
  const char* name;
};

// ============================================================================
// Direct mode changes with the schedule off
// ============================================================================

// With SCHED_EN clear the cancellers adapt in every mode but OFF, from the
// QUIET source in QUIET and from the adjoint error in TRAIN and DATA. The
// link changes mode directly, with no schedule phase in between, while the
// echo and NEXT updates stay enabled. In each mode one echo tap is moved off
// its case value and must be updated again. In QUIET, with the partner
// silent, the error is the echo residual alone, so the tap must also come
// back toward its case value. The adjoint error of TRAIN and DATA carries the
// partner's signal and moves the tap far more slowly, so no direction is
// required there. Every output, register read included, is compared with the
// model as in every test.
void manual_modes(Bench& b, int rate) {
  const CaseFile c = load_case(b, 30, rate);
  bring_up(b, rate);
  use_channel(b, c, false);
  b.coef_load_case(c, false);
  b.write(DK_REG_ADAPT_CTRL, 0x3);

  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check     = true;

  const int     tap  = largest_echo_tap(c);
  const auto    ref  = static_cast<int32_t>(c.coef.at(reg::echo_word(0, tap)));
  const int32_t step = ref / 4 != 0 ? ref / 4 : 1024;
  b.figure("echo_tap", tap, "");

  const Segment segments[] = {
      {kQuiet, PartnerMode::kSilent, "quiet"},
      {kData, PartnerMode::kData, "data"},
      {kQuiet, PartnerMode::kSilent, "quiet_after_data"},
      {kTrain, PartnerMode::kPam2, "train"},
      {kQuiet, PartnerMode::kSilent, "quiet_after_train"},
  };

  for (const Segment& s : segments) {
    b.partner.set_mode(s.partner);
    b.set_mode(s.mode);
    b.run_strobes(64);
    b.check(b.mode() == s.mode, std::string("mode not taken for the ") + s.name + " segment");

    // move the tap off its case value, then let the canceller pull it back
    const int32_t start = echo_value(b.coef_read(reg::echo_word(0, tap)));
    const int32_t moved = start - step;
    b.coef_write(reg::echo_word(0, tap), static_cast<uint32_t>(moved) & 0x3FFFFFF);
    b.run_strobes(kSegmentStrobes);
    const int32_t end = echo_value(b.coef_read(reg::echo_word(0, tap)));

    b.figure(std::string("echo_tap_return_") + s.name, end - moved, "LSB");
    b.check(end != moved, std::string("echo tap not updated in the ") + s.name + " segment");
    if (s.mode == kQuiet)
      b.check(std::llabs(static_cast<int64_t>(end) - ref) < std::llabs(static_cast<int64_t>(moved) - ref),
              std::string("echo tap did not move back toward its case value in the ") + s.name + " segment");
  }
}

// ============================================================================
// Canceller output clamp at both limits
// ============================================================================

// The ADC delivers zeros, so the canceller output is minus the replica. Long
// runs of the highest and the lowest index saturate the echo replica, and
// the canceller output with it, in both directions. One FFE tap passes the
// clamped output on to the slicer in DATA, where the soft values are compared
// with the model, so the clamped value itself is checked and not only its
// event.
void clamp_both_limits(Bench& b) {
  bring_up(b, k10G);
  b.afe_enabled = false;
  b.adc_override = [](int, int64_t, int& sample) {
    sample = 0;
    return true;
  };

  const int64_t phase = 60;
  b.index_source = [&b, phase](int, int lane) {
    const int64_t n = static_cast<int64_t>(b.tx_vectors) * kLanes + lane;
    return (n / phase) % 2 == 0 ? 15 : 0;
  };

  std::array<std::array<int, kThpTaps + 1>, kPairs> zero{};
  b.load_taps(zero);
  b.load_wait();
  b.tx_live_taps = zero;
  b.run(80);

  // not a power of two, so neither clamp value folds onto another output
  const int64_t ffe_tap = (1 << 12) + 777;
  const int64_t echo_tap = 90000;
  for (int p = 0; p < kPairs; ++p) {
    b.coef_write(reg::ffe_word(p, 0), static_cast<uint32_t>(ffe_tap << 8));
    for (int k = 0; k < kEchoWords; ++k) b.coef_write(reg::echo_word(p, k), static_cast<uint32_t>(echo_tap << 8));
  }

  b.set_mode(kData);
  b.run(60);
  for (int p = 0; p < kPairs; ++p) b.write(reg::pair_base(p) + reg::kSatEcho, 0);
  b.rx.clear();
  b.run_strobes(1500);

  int64_t low = 0;
  int64_t high = 0;
  for (const RxRecord& r : b.rx) {
    if (r.slot < 0 || r.mode != kData) continue;
    for (int l = 0; l < kLanes; ++l) {
      low = std::min<int64_t>(low, r.soft[0][l]);
      high = std::max<int64_t>(high, r.soft[0][l]);
    }
  }
  const uint32_t events = read_counter(b, reg::pair_base(0) + reg::kSatEcho);
  b.figure("sat_echo_pair0", events, "");
  b.figure("soft_low_pair0", static_cast<double>(low), "");
  b.figure("soft_high_pair0", static_cast<double>(high), "");
  b.check(b.rx.size() > 1000, "too few receive vectors");
  b.check(events > 100, "echo canceller output clamped too rarely");
  b.check(low < 0 && high > 0, "soft values do not reach both signs");
}

}  // namespace

TB_TEST(canc_manual_modes) { manual_modes(b, k10G); }
TB_TEST(canc_manual_modes_2g5) { manual_modes(b, k2G5); }
TB_TEST(canc_clamp_limits) { clamp_both_limits(b); }

}  // namespace tb
