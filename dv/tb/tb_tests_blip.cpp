// ============================================================================
// tb_tests_blip.cpp : short QUIET excursions with the cancellers adapting
// ============================================================================

#include <string>

#include "tb_regmap.h"
#include "tb_super.h"
#include "tb_tests.h"

namespace tb {

// ============================================================================
// One-strobe QUIET excursion in DATA
// ============================================================================

// With SCHED_EN clear the cancellers adapt in QUIET and DATA by the current
// mode, so adjoint error vectors of the DATA vectors before the excursion
// arrive while the selection flips to QUIET and back. Those updates are not
// made (Interface Specification, section 12.4); the model compare checks
// every output. Each excursion starts one clock later than the one before,
// so the dropped updates fall on every round-robin block.
TB_TEST(canc_quiet_blip) {
  const int rate = kApBuild ? k5G : k10G;
  const CaseFile link = load_case(b, 30, rate);
  bring_up(b, rate);
  use_channel(b, link, false);
  b.coef_load_case(link, kApBuild);
  enter_data(b, link, true);
  b.run_strobes(256);
  b.write(sreg::kAdaptCtrl, sreg::kEchoEn | sreg::kNextEn);
  b.run_strobes(256);

  const uint32_t holdoff = b.read(sreg::kSchedHold) & 0xFFFFu;
  int excursions = 0;
  for (int offset = 0; offset < 10; ++offset) {
    const int length = offset < 8 ? 1 : 2;
    b.run(static_cast<uint64_t>(offset));
    b.set_mode(kQuiet);
    b.run_strobes(static_cast<uint64_t>(length));
    b.set_mode(kData);
    ++excursions;

    // both mode changes enter HOLD, DTRK follows HOLDOFF strobes after the second
    const int hold = status_phase(b.read(sreg::kSuperStatus));
    b.check(hold == kPhHold, "excursion " + std::to_string(excursions) + ": phase " + std::to_string(hold) +
                                 " after the return to DATA, expected HOLD");
    b.run_strobes(holdoff + 8);
    const int track = status_phase(b.read(sreg::kSuperStatus));
    b.check(track == kPhDtrk, "excursion " + std::to_string(excursions) + ": phase " + std::to_string(track) +
                                  " after HOLDOFF strobes, expected DTRK");

    // the set stays ready, so the DATA entry raises no full-retrain request
    b.check(!b.out.full_retrain, "excursion " + std::to_string(excursions) + ": full_retrain_o raised");
    b.run_strobes(100);
  }
  b.figure("quiet_excursions", excursions, "");
}

}  // namespace tb
