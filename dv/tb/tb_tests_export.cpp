// ============================================================================
// tb_tests_export.cpp : export stream and supervisor scenarios
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_regmap.h"
#include "tb_super.h"

namespace tb {

// ============================================================================
// Helpers
// ============================================================================

void super_channel(Bench& b) {
  Channel& ch = b.channel;
  ch.osr = 1;
  for (int p = 0; p < kPairs; ++p) {
    ch.echo[p].h = {0.3, 0.15, -0.05};
    ch.cable[p].h = {0.0, 0.6, 0.2};
    for (int q = 0; q < kPairs; ++q) ch.next[p][q].h = (q == p) ? std::vector<double>{} : std::vector<double>{0.05, 0.02};
  }
  ch.noise_rms = 1.0;
  b.afe->reset_cache();
  b.partner.set_mode(PartnerMode::kPam2);
}

int single_clock_rate() { return kApBuild ? k5G : k10G; }

uint32_t wait_phase(Bench& b, int phase, uint64_t limit) {
  const uint64_t end = b.cycle + limit;
  for (;;) {
    const uint32_t status = b.read(sreg::kSuperStatus);
    if (status_phase(status) == phase) return status;
    if (b.cycle > end) b.fail("schedule phase " + std::to_string(phase) + " not reached, SUPER_STATUS " + std::to_string(status));
  }
}

void write_dfe_taps(Bench& b, const TapSet& taps) {
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) {
      const uint32_t word = static_cast<uint32_t>(taps[p][k] * 256 + static_cast<int>(b.rng() & 0xFF)) & 0xFFFFFF;
      b.coef_write(sreg::dfe_word(p, k), word);
    }
}

int export_value(int tap, int value) {
  if (tap != 1) return value;
  return std::max(-16383, std::min(16383, value));
}

void export_setup(Bench& b, int dfe_shift, uint32_t dwell) {
  const uint32_t ffe_step = (static_cast<uint32_t>(dfe_shift) << 16) | (11u << 8) | 11u;
  b.write(sreg::kFfeStep, ffe_step);
  b.write(reg::kCommit, 1);
  b.run(8);
  b.expect_read(sreg::kFfeStepLive, ffe_step, "FFE_STEP_LIVE after the commit");
  b.write(sreg::kSchedHold, (8u << 16) | 4u);
  b.write(sreg::kSchedSettle, (6u << 16) | 4u);
  b.write(sreg::kExportMse, 0xFFFFFE);
  b.write(sreg::kExportDwell, dwell);

  // The DFE taps are written by the test and nothing is equalized, so the
  // guard measures say nothing and the DFE-first stage would only delay the
  // trigger: FFE_HOLD 0 (SCHED_TRAIN) and every guard rule off (GUARD_CTRL).
  b.write(0x0D8, b.read(0x0D8) & 0xFFFF0000u);
  b.write(0x0E0, b.read(0x0E0) & ~0x7u);
  b.write(reg::kIrqEnable, sreg::kIrqExportDone | sreg::kIrqExportAbort);
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn);
}

// random filter values, tap 1 of each pair on a limit edge
static TapSet edge_taps(Bench& b, int spread) {
  static const int kTap1[kPairs] = {16384, -16383, -32768, 16383};
  TapSet taps{};
  for (int p = 0; p < kPairs; ++p) {
    for (int k = 2; k <= kThpTaps; ++k) taps[p][k] = static_cast<int>(b.rng() % (2 * spread + 1)) - spread;
    taps[p][1] = kTap1[p];
  }
  return taps;
}

static void wait_export(Bench& b, int sets, uint64_t limit) {
  const uint64_t end = b.cycle + limit;
  while (b.exports.complete() < sets) {
    b.step();
    if (b.cycle > end) b.fail("export not complete after " + std::to_string(limit) + " cycles, " +
                              std::to_string(b.exports.open_words()) + " words of the open set");
  }
}

static void check_set(Bench& b, const TapSet& taps) {
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) {
      const int expect = export_value(k, taps[p][k]);
      const int seen = b.exports.taps()[p][k];
      if (seen != expect)
        b.fail("exported pair " + std::to_string(p) + " tap " + std::to_string(k) + ": expected " + std::to_string(expect) +
               " seen " + std::to_string(seen));
    }
}

static void expect_status(Bench& b, uint32_t expect, const std::string& what) {
  b.expect_read(sreg::kSuperStatus, expect, "SUPER_STATUS " + what);
}

static uint32_t status_word(int phase, int anneal, uint32_t bits) {
  return static_cast<uint32_t>(phase) | (static_cast<uint32_t>(anneal) << 8) | bits;
}

// TRAIN up to TADP with DFE_EN clear, so the taps written stay as they are
static void enter_tadp(Bench& b) {
  b.set_mode(kTrain);
  const uint32_t status = wait_phase(b, kPhTadp, 20000);
  b.check(status_anneal(status) == 11, "FFE shift A not at FFE_START in TADP");
}

static int slow_rate() { return kApBuild ? k2G5 : k5G; }

// ============================================================================
// Export under backpressure, tap 1 limiting
// ============================================================================

static void export_backpressure(Bench& b) {
  bring_up(b, slow_rate());
  super_channel(b);
  export_setup(b, 31, 3);
  const TapSet taps = edge_taps(b, 3000);
  write_dfe_taps(b, taps);
  enter_tadp(b);

  // DFE_SHIFT 31 keeps the taps where they were written
  b.export_ready_prob = 0.45;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  const uint64_t start = b.cycle;
  wait_export(b, 1, 20000);
  const uint64_t span = b.cycle - start;
  b.check(span > 300, "export of 192 words under random backpressure took only " + std::to_string(span) + " cycles");
  b.figure("export_cycles", static_cast<double>(span), "cycles");

  b.run(4);
  check_set(b, taps);
  expect_status(b, status_word(kPhTadp, 11, sreg::kDone | sreg::kLimited), "after the export");
  b.expect_read(sreg::kExportLimCnt, 2, "EXPORT_LIMIT_CNT");
  const uint32_t irq = b.read(reg::kIrqStatus);
  b.check((irq & sreg::kIrqExportDone) != 0, "EXPORT_DONE status not set");
  b.check((irq & sreg::kIrqExportAbort) == 0, "EXPORT_ABORT status set by a complete export");
  b.check(b.out.irq, "irq_o low with EXPORT_DONE enabled");
  b.write(reg::kIrqStatus, sreg::kIrqExportDone);
  b.run(3);
  b.check(!b.out.irq, "irq_o high after clearing EXPORT_DONE");

  // one export per TADP phase
  const uint64_t words = b.exports.words();
  b.run_strobes(600);
  b.check(b.exports.words() == words, "a second export started in the same TADP phase");

  // filter bits read back over the bus
  for (int p = 0; p < kPairs; ++p)
    for (int k : {1, 2, 24, 48}) {
      const int32_t word = static_cast<int32_t>(b.coef_read(sreg::dfe_word(p, k)));
      b.check((word >> 8) == taps[p][k], "DFE pair " + std::to_string(p) + " tap " + std::to_string(k) + " moved");
    }
  b.write(sreg::kExportLimCnt, 0);
  b.expect_read(sreg::kExportLimCnt, 0, "EXPORT_LIMIT_CNT after a clearing write");
}

TB_TEST(export_backpressure) { export_backpressure(b); }
TB_TEST(export_backpressure_ap) { export_backpressure(b); }

// ============================================================================
// Export aborted by a mode change, then the next export
// ============================================================================

static void export_abort_mode(Bench& b, int abort_mode) {
  bring_up(b, slow_rate());
  super_channel(b);
  export_setup(b, 31, 3);
  const TapSet taps = edge_taps(b, 2000);
  write_dfe_taps(b, taps);
  enter_tadp(b);

  b.export_ready_prob = 0.25;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  for (uint64_t end = b.cycle + 20000; b.exports.open_words() < 40;) {
    b.step();
    if (b.cycle > end) b.fail("export did not start");
  }

  // the aborting strobe: ex_valid_o low from the next cycle
  b.set_mode(abort_mode);
  b.run_strobes(1);
  b.step();
  b.check(!b.out.ex_valid, "ex_valid_o high in the cycle after the aborting strobe");
  b.run(4);
  b.check(b.exports.complete() == 0, "the partner saw a complete set");
  b.check(b.exports.open_words() < 96, "abort came too late for the limit count");
  const int after_phase = abort_mode == kOff ? kPhOff : kPhHold;
  expect_status(b, status_word(after_phase, 11, sreg::kAborted | sreg::kLimited), "after the abort");
  b.expect_read(sreg::kExportLimCnt, 1, "EXPORT_LIMIT_CNT after the abort");
  const uint32_t irq = b.read(reg::kIrqStatus);
  b.check((irq & sreg::kIrqExportAbort) != 0, "EXPORT_ABORT status not set");
  b.check((irq & sreg::kIrqExportDone) == 0, "EXPORT_DONE status set by an aborted export");
  b.check(b.out.irq, "irq_o low with EXPORT_ABORT enabled");

  // no retry outside TRAIN
  const uint64_t words = b.exports.words();
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn);
  b.run_strobes(400);
  b.check(b.exports.words() == words, "aborted export retried before TRAIN was entered again");
  b.write(reg::kIrqStatus, sreg::kIrqExportAbort);

  // TRAIN again: the next export completes and clears ABORTED
  enter_tadp(b);
  b.export_ready_prob = 0.6;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  wait_export(b, 1, 20000);
  b.run(4);
  check_set(b, taps);
  b.check(b.exports.discarded() == 1, "the aborted set was not discarded by the partner");
  expect_status(b, status_word(kPhTadp, 11, sreg::kDone | sreg::kLimited), "after the next export");
  b.expect_read(sreg::kExportLimCnt, 3, "EXPORT_LIMIT_CNT after the next export");
  const uint32_t irq_after = b.read(reg::kIrqStatus);
  b.check((irq_after & (sreg::kIrqExportDone | sreg::kIrqExportAbort)) == sreg::kIrqExportDone,
          "interrupt status after the next export");
}

TB_TEST(export_abort_quiet) { export_abort_mode(b, kQuiet); }
TB_TEST(export_abort_data_ap) { export_abort_mode(b, kData); }
TB_TEST(export_abort_off) { export_abort_mode(b, kOff); }

// ============================================================================
// Export ended by a reset, then the next export
// ============================================================================

static void export_abort_reset(Bench& b) {
  bring_up(b, slow_rate());
  super_channel(b);
  export_setup(b, 31, 3);
  TapSet taps = edge_taps(b, 2000);
  write_dfe_taps(b, taps);
  enter_tadp(b);

  b.export_ready_prob = 0.3;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  for (uint64_t end = b.cycle + 20000; b.exports.open_words() < 60;) {
    b.step();
    if (b.cycle > end) b.fail("export did not start");
  }
  b.check(b.out.ex_valid || b.exports.open_words() < kPairs * kThpTaps, "export not running before the reset");

  // outputs at their reset value at once
  b.set_mode(kOff);
  b.in.rst_n = false;
  b.step();
  b.check(!b.out.ex_valid, "ex_valid_o high in the first reset cycle");
  b.run(3);
  b.in.rst_n = true;
  b.wait_out_of_reset();
  b.run(4);
  b.check(b.exports.discarded() == 1 && b.exports.complete() == 0, "partner kept the set cut by the reset");
  expect_status(b, 0, "after the reset");
  b.expect_read(reg::kIrqStatus, 0, "IRQ_STATUS after the reset");
  b.expect_read(sreg::kExportLimCnt, 0, "EXPORT_LIMIT_CNT after the reset");

  // reset cleared every tap; write a few again and export
  super_channel(b);
  export_setup(b, 31, 1);
  TapSet fresh{};
  for (int p = 0; p < kPairs; ++p) {
    fresh[p][1] = taps[p][1];
    fresh[p][48] = taps[p][48];
    b.coef_write(sreg::dfe_word(p, 1), static_cast<uint32_t>(fresh[p][1] * 256) & 0xFFFFFF);
    b.coef_write(sreg::dfe_word(p, 48), static_cast<uint32_t>(fresh[p][48] * 256) & 0xFFFFFF);
  }
  enter_tadp(b);
  b.export_ready_prob = 0.8;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  wait_export(b, 1, 20000);
  b.run(4);
  check_set(b, fresh);
  expect_status(b, status_word(kPhTadp, 11, sreg::kDone | sreg::kLimited), "after the export following the reset");
}

TB_TEST(export_abort_reset) { export_abort_reset(b); }
TB_TEST(export_abort_reset_ap) { export_abort_reset(b); }

// ============================================================================
// R11: the DFE taps hold from the first export word
// ============================================================================

static void export_taps_hold(Bench& b) {
  bring_up(b, slow_rate());
  super_channel(b);
  export_setup(b, 6, 300);
  TapSet taps{};
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) taps[p][k] = static_cast<int>(b.rng() % 801) - 400;
  write_dfe_taps(b, taps);
  enter_tadp(b);

  // the DFE adapts for the dwell, then exports
  b.export_ready_prob = 0.5;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  for (uint64_t end = b.cycle + 40000; b.exports.open_words() == 0;) {
    b.step();
    if (b.cycle > end) b.fail("export did not start");
  }

  // taps of pair 3 read while the export sends pair 0
  std::array<int32_t, 4> early{};
  const int probe[4] = {1, 2, 17, 48};
  for (int i = 0; i < 4; ++i) early[i] = static_cast<int32_t>(b.coef_read(sreg::dfe_word(3, probe[i])));
  b.check(b.exports.open_words() < 3 * kThpTaps, "export reached pair 3 before the early reads");
  const uint32_t running = b.read(sreg::kSuperStatus);
  b.check((running & (sreg::kActive | sreg::kDone | sreg::kAborted)) == sreg::kActive, "SUPER_STATUS " + std::to_string(running) + " during the export");
  wait_export(b, 1, 20000);

  // every tap after the export equals its word, and the adaptation moved some
  int moved = 0;
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) {
      const int32_t word = static_cast<int32_t>(b.coef_read(sreg::dfe_word(p, k)));
      const int filt = word >> 8;
      if (filt != taps[p][k]) ++moved;
      if (export_value(k, filt) != b.exports.taps()[p][k])
        b.fail("DFE pair " + std::to_string(p) + " tap " + std::to_string(k) + " reads " + std::to_string(filt) +
               " after exporting " + std::to_string(b.exports.taps()[p][k]));
    }
  b.figure("taps_moved_before_export", moved, "");
  b.check(moved > 0, "no DFE tap moved before the export, so the hold is not shown");
  for (int i = 0; i < 4; ++i)
    b.check(static_cast<int32_t>(b.coef_read(sreg::dfe_word(3, probe[i]))) == early[i],
            "DFE pair 3 tap " + std::to_string(probe[i]) + " moved during the export");

  // still TRAIN: the taps stay put
  b.run_strobes(500);
  for (int i = 0; i < 4; ++i)
    b.check(static_cast<int32_t>(b.coef_read(sreg::dfe_word(3, probe[i]))) == early[i],
            "DFE pair 3 tap " + std::to_string(probe[i]) + " moved after the export in TRAIN");
}

TB_TEST(export_taps_hold) { export_taps_hold(b); }
TB_TEST(export_taps_hold_ap) { export_taps_hold(b); }

// ============================================================================
// T11: a flush in TRAIN ends the export and the freeze
// ============================================================================

static int other_rate() { return kApBuild ? k5G : k2G5; }

static std::array<int32_t, 4> read_probes(Bench& b) {
  static const int kProbe[4][2] = {{0, 1}, {0, 2}, {3, 17}, {3, 48}};
  std::array<int32_t, 4> words{};
  for (int i = 0; i < 4; ++i) words[i] = static_cast<int32_t>(b.coef_read(sreg::dfe_word(kProbe[i][0], kProbe[i][1])));
  return words;
}

static void export_flush(Bench& b, bool streaming, bool preset) {
  bring_up(b, slow_rate());
  super_channel(b);
  export_setup(b, 6, 300);
  TapSet taps{};
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) taps[p][k] = static_cast<int>(b.rng() % 801) - 400;
  write_dfe_taps(b, taps);

  // start of the attempt after the flush: zero taps, or the preset words
  TapSet start{};
  if (preset) {
    for (int p = 0; p < kPairs; ++p)
      for (int k = 1; k <= kThpTaps; ++k) {
        start[p][k] = static_cast<int>(b.rng() % 801) - 400;
        b.coef_write(reg::dfe_preset_word(p, k), static_cast<uint32_t>(start[p][k] * 256) & 0xFFFFFF);
      }
  }
  enter_tadp(b);

  // the DFE adapts for the dwell, then exports and freezes
  b.export_ready_prob = streaming ? 0.2 : 1.0;
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn);
  for (uint64_t end = b.cycle + 40000; b.exports.open_words() < 20 && b.exports.complete() == 0;) {
    b.step();
    if (b.cycle > end) b.fail("first export did not start");
  }
  if (!streaming) {
    wait_export(b, 1, 20000);
    const std::array<int32_t, 4> frozen = read_probes(b);
    b.run_strobes(200);
    b.check(read_probes(b) == frozen, "DFE taps moved after the export in TRAIN");
  }
  b.write(reg::kIrqStatus, sreg::kIrqExportDone | sreg::kIrqExportAbort);
  if (preset) b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kDfeEn | reg::kPresetEn);
  const int before = b.exports.complete();

  // the strobe that samples the new rate, then the flush cycle
  b.set_rate(other_rate());
  for (uint64_t end = b.cycle + 16; b.rate() != other_rate();) {
    b.step();
    if (b.cycle > end) b.fail("rate change not taken");
  }
  b.check(b.out.ex_valid == streaming, "export state at the rate-change strobe");
  b.step();
  b.step();
  b.check(!b.out.ex_valid, "ex_valid_o high in the cycle after the flush cycle");
  b.run(8);
  const uint32_t status = b.read(sreg::kSuperStatus);
  const uint32_t irq = b.read(reg::kIrqStatus) & (sreg::kIrqExportDone | sreg::kIrqExportAbort);
  if (streaming) {
    b.check(b.exports.complete() == 0, "the partner saw a complete set across the flush");
    b.check((status & (sreg::kActive | sreg::kDone | sreg::kAborted)) == sreg::kAborted,
            "SUPER_STATUS " + std::to_string(status) + " after the flush abort");
    b.check(irq == sreg::kIrqExportAbort, "EXPORT_ABORT not alone in IRQ_STATUS after the flush abort");
  } else {
    b.check(b.exports.complete() == before, "set count changed at the flush");
    b.check((status & (sreg::kActive | sreg::kDone | sreg::kAborted)) == sreg::kDone,
            "SUPER_STATUS " + std::to_string(status) + " after a flush that followed the export");
    b.check(irq == 0, "an export event at a flush with no export running");
  }

  // the new attempt starts again and the DFE adapts
  wait_phase(b, kPhTadp, 20000);
  const std::array<int32_t, 4> early = read_probes(b);
  b.run_strobes(100);
  b.check(b.exports.complete() == before && !b.out.ex_valid, "second export before the update check");
  b.check(read_probes(b) != early, "DFE taps frozen in the TADP after the flush");

  // the second export sends the taps trained since the flush
  b.export_ready_prob = 0.5;
  wait_export(b, before + 1, 40000);
  b.run(4);
  b.check(b.exports.discarded() == (streaming ? 1 : 0), "aborted set not discarded by the partner");
  int trained[kPairs] = {};
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) {
      const int filt = static_cast<int32_t>(b.coef_read(sreg::dfe_word(p, k))) >> 8;
      const int sent = b.exports.taps()[p][k];
      if (export_value(k, filt) != sent)
        b.fail("DFE pair " + std::to_string(p) + " tap " + std::to_string(k) + " reads " + std::to_string(filt) +
               " after exporting " + std::to_string(sent));
      if (sent != export_value(k, start[p][k])) ++trained[p];
    }
  int total = 0;
  for (int p = 0; p < kPairs; ++p) {
    b.check(trained[p] > 0, "pair " + std::to_string(p) + " exported the start of the attempt after the flush");
    total += trained[p];
  }
  b.figure("trained_taps_second_export", total, "");
  const uint32_t done = b.read(sreg::kSuperStatus);
  b.check((done & (sreg::kActive | sreg::kDone | sreg::kAborted)) == sreg::kDone,
          "SUPER_STATUS " + std::to_string(done) + " after the second export");
}

TB_TEST(export_flush_abort) { export_flush(b, true, false); }
TB_TEST(export_flush_done) { export_flush(b, false, false); }
TB_TEST(export_flush_preset_ap) { export_flush(b, true, true); }

}  // namespace tb
