// ============================================================================
// tb_tests_regs2.cpp : schedule, reset and coefficient collision scenarios
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <vector>

#include "tb_regmap.h"
#include "tb_super.h"

namespace tb {

namespace {

uint32_t byte_merge(uint32_t old_value, uint32_t data, uint8_t strb, uint32_t mask) {
  uint32_t bytes = 0;
  for (int i = 0; i < 4; ++i)
    if ((strb >> i) & 1u) bytes |= 0xFFu << (8 * i);
  return ((old_value & ~bytes) | (data & bytes)) & mask;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

// strobe count at which each phase and shift was first seen
struct PhaseLog {
  std::vector<std::pair<uint64_t, uint32_t>> seen;

  void poll(Bench& b, uint64_t strobes) {
    const uint64_t end = b.strobes + strobes;
    while (b.strobes < end) {
      const uint32_t status = b.read(sreg::kSuperStatus);
      if (seen.empty() || (seen.back().second & 0x1F07u) != (status & 0x1F07u)) seen.emplace_back(b.strobes, status);
    }
  }

  // first strobe count at which phase and shift showed, or -1
  int64_t first(int phase, int anneal = -1) const {
    for (const auto& s : seen)
      if (status_phase(s.second) == phase && (anneal < 0 || status_anneal(s.second) == anneal))
        return static_cast<int64_t>(s.first);
    return -1;
  }
};

// A read completes two clocks after its setup, so a phase shows up to two
// strobes after the strobe that entered it.
void expect_entry(Bench& b, const PhaseLog& log, int phase, int anneal, int64_t at, const std::string& what) {
  const int64_t seen = log.first(phase, anneal);
  if (seen < 0) b.fail(what + " never seen in SUPER_STATUS");
  if (seen < at || seen > at + 3)
    b.fail(what + " first seen at strobe " + std::to_string(seen) + ", entered at strobe " + std::to_string(at));
}

}  // namespace

// ============================================================================
// Schedule phases and timers over SUPER_STATUS
// ============================================================================

static void sched_phases(Bench& b) {
  bring_up(b, kApBuild ? k2G5 : k5G);
  super_channel(b);
  const int hold = 20;
  const int qset = 30;
  const int tset = 25;
  const int anneal = 12;
  const int ffe_hold = 15;
  const uint16_t sched_train = 0x0D8;
  const int phase_tdfe = 7;
  b.write(sreg::kSchedHold, (static_cast<uint32_t>(anneal) << 16) | hold);
  b.write(sched_train, (b.read(sched_train) & 0xFFFF0000u) | ffe_hold);
  b.write(sreg::kSchedSettle, (static_cast<uint32_t>(tset) << 16) | qset);
  b.expect_read(sreg::kSuperStatus, 0, "SUPER_STATUS in OFF");

  // every loop enabled, so the holds of each phase show on the outputs
  b.write(reg::kCtrl, reg::kCtrlAgc | reg::kCtrlDc | reg::kCtrlBlw | reg::kCtrlTim);

  // QUIET with SCHED_EN clear: the phases still run
  b.set_mode(kQuiet);
  b.run_strobes(1);
  int64_t entry = static_cast<int64_t>(b.strobes);
  PhaseLog quiet;
  quiet.poll(b, hold + qset + 20);
  expect_entry(b, quiet, kPhHold, -1, entry, "HOLD");
  expect_entry(b, quiet, kPhQset, -1, entry + hold, "QSET");
  expect_entry(b, quiet, kPhQcan, -1, entry + hold + qset, "QCAN");

  // TRAIN with SCHED_EN set: TSET, TDFE, then TADP with the shift stepping to
  // FFE_FLOOR. TDFE follows TSET only with PRESET_EN set.
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | reg::kPresetEn);
  b.set_mode(kTrain);
  b.run_strobes(1);
  entry = static_cast<int64_t>(b.strobes);
  PhaseLog train;
  train.poll(b, hold + tset + ffe_hold + 4 * anneal + 20);
  expect_entry(b, train, kPhHold, -1, entry, "HOLD in TRAIN");
  expect_entry(b, train, kPhTset, -1, entry + hold, "TSET");
  expect_entry(b, train, phase_tdfe, -1, entry + hold + tset, "TDFE");
  const int64_t tadp = entry + hold + tset + ffe_hold;
  expect_entry(b, train, kPhTadp, 8, tadp, "TADP at FFE_START");
  expect_entry(b, train, kPhTadp, 9, tadp + anneal, "FFE shift 9");
  expect_entry(b, train, kPhTadp, 10, tadp + 2 * anneal, "FFE shift 10");
  expect_entry(b, train, kPhTadp, 11, tadp + 3 * anneal, "FFE shift 11");
  b.check(train.first(kPhTadp, 12) < 0, "FFE shift stepped past FFE_FLOOR");

  // DATA: HOLD, then DTRK
  b.set_mode(kData);
  b.run_strobes(1);
  entry = static_cast<int64_t>(b.strobes);
  PhaseLog data;
  data.poll(b, hold + 12);
  expect_entry(b, data, kPhHold, 11, entry, "HOLD in DATA");
  expect_entry(b, data, kPhDtrk, 11, entry + hold, "DTRK");

  // a limit of 0 acts as 1
  b.write(sreg::kSchedHold, static_cast<uint32_t>(anneal) << 16);
  b.set_mode(kQuiet);
  b.run_strobes(1);
  entry = static_cast<int64_t>(b.strobes);
  PhaseLog zero;
  zero.poll(b, qset + 12);
  expect_entry(b, zero, kPhQset, -1, entry + 1, "QSET after HOLDOFF 0");
  expect_entry(b, zero, kPhQcan, -1, entry + 1 + qset, "QCAN after HOLDOFF 0");

  // a rate change flushes back to HOLD
  b.write(sreg::kSchedHold, (static_cast<uint32_t>(anneal) << 16) | hold);
  change_rate(b, kApBuild ? k5G : k2G5);
  entry = static_cast<int64_t>(b.strobes);
  PhaseLog flush;
  flush.poll(b, hold + 12);
  b.check(flush.first(kPhHold) >= 0 && flush.first(kPhHold) <= entry + 3, "no HOLD after the flush");
  b.check(flush.first(kPhQset) >= 0, "no QSET after the flush");

  // OFF
  b.set_mode(kOff);
  b.run_strobes(2);
  b.check(status_phase(b.read(sreg::kSuperStatus)) == kPhOff, "phase not OFF in OFF");
}

TB_TEST(sched_phases) { sched_phases(b); }
TB_TEST(sched_phases_ap) { sched_phases(b); }

// ============================================================================
// Reset in mid-schedule, access in the first cycle out of reset
// ============================================================================

static void reset_mid_schedule(Bench& b) {
  bring_up(b, kApBuild ? k5G : k10G);
  super_channel(b);
  b.write(sreg::kSchedHold, (8u << 16) | 10u);
  b.write(sreg::kSchedSettle, (400u << 16) | 10u);
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kFfeEn | sreg::kDfeEn);
  b.set_mode(kTrain);
  wait_phase(b, kPhTset, 4000);
  b.run_strobes(20);

  // reset with TRAIN still on mode_i
  b.in.rst_n = false;
  b.run(3);
  b.in.rst_n = true;
  b.step();
  b.step();

  // setup in the first cycle out of reset
  b.in.psel = true;
  b.in.penable = false;
  b.in.pwrite = false;
  b.in.paddr = sreg::kSuperStatus;
  b.step();
  b.check(b.out.tx_ready, "not the first cycle out of reset");
  const uint64_t first_strobes = b.strobes;
  b.in.penable = true;
  b.step();
  b.check(b.out.pready && !b.out.pslverr, "SUPER_STATUS read set up in the first cycle out of reset did not complete");
  b.check(b.out.prdata == 0, "SUPER_STATUS in the first cycle out of reset " + hex(b.out.prdata));
  b.in.psel = false;
  b.in.penable = false;
  b.step();

  // the first strobe sampled TRAIN: HOLD with the reset timers
  b.expect_read(sreg::kSuperStatus, kPhHold, "SUPER_STATUS after the first strobe");
  b.expect_read(sreg::kSchedHold, 0x10000040, "SCHED_HOLD after the reset");
  b.expect_read(sreg::kAdaptCtrl, 0, "ADAPT_CTRL after the reset");
  PhaseLog log;
  log.poll(b, 80);
  expect_entry(b, log, kPhTset, 0, static_cast<int64_t>(first_strobes) + 64, "TSET after the reset");
}

TB_TEST(reset_mid_schedule) { reset_mid_schedule(b); }
TB_TEST(reset_mid_schedule_ap) { reset_mid_schedule(b); }

// ============================================================================
// APB access begun in reset
// ============================================================================

// The setup cycle falls lead cycles before the first cycle out of reset and
// the master holds the access phase. The access completes with an error in
// the second cycle out of reset and has no effect.
static void begun_in_reset(Bench& b, int lead, bool write) {
  b.set_mode(kOff);
  b.in.rst_n = false;
  b.run(4);
  const uint64_t release = b.cycle + static_cast<uint64_t>(std::max(lead, 2)) - 2 + 1;
  const uint64_t first = release + 2;
  const uint64_t setup = first - static_cast<uint64_t>(lead);

  bool completed = false;
  while (!completed) {
    const uint64_t now = b.cycle;
    b.in.rst_n = now >= release;
    b.in.psel = now >= setup;
    b.in.penable = now > setup;
    b.in.pwrite = write;
    b.in.paddr = write ? reg::kCtrl : reg::kId;
    b.in.pwdata = 0xF;
    b.in.pstrb = 0xF;
    b.step();
    if (b.out.pready) {
      completed = true;
      b.check(now == first + 1, "access begun " + std::to_string(lead) + " cycles before the first cycle out of reset completed at offset " +
                                     std::to_string(static_cast<int64_t>(now) - static_cast<int64_t>(first)));
      b.check(b.out.pslverr, "access begun in reset completed without PSLVERR");
      b.check(b.out.prdata == 0, "access begun in reset returned data");
    }
    if (now > first + 8) b.fail("access begun in reset not answered");
  }
  b.in.psel = false;
  b.in.penable = false;
  b.run(2);
  b.expect_read(reg::kCtrl, 0, "CTRL after an access begun in reset");
}

static void apb_reset_begun(Bench& b) {
  for (int lead : {1, 2, 3, 6}) {
    begun_in_reset(b, lead, true);
    begun_in_reset(b, lead, false);
  }

  // access phase without a setup cycle, out of reset
  b.in.psel = true;
  b.in.penable = true;
  b.in.pwrite = true;
  b.in.paddr = reg::kCtrl;
  b.in.pwdata = 0xF;
  b.in.pstrb = 0xF;
  b.step();
  b.check(!b.out.pready, "access phase without setup answered at once");
  b.step();
  b.check(b.out.pready && b.out.pslverr, "access phase without setup not answered with an error");
  b.in.psel = false;
  b.in.penable = false;
  b.run(2);
  b.expect_read(reg::kCtrl, 0, "CTRL after an access phase without setup");

  // setup in the first cycle out of reset is a normal transfer
  b.in.rst_n = false;
  b.run(3);
  b.in.rst_n = true;
  b.run(2);
  const ApbResult r = b.apb(true, reg::kCtrl, 0x5);
  b.check(!r.error && r.waits == 0, "write set up in the first cycle out of reset");
  b.expect_read(reg::kCtrl, 0x5, "CTRL written in the first cycle out of reset");
}

TB_TEST(apb_reset_begun) { apb_reset_begun(b); }
TB_TEST(apb_reset_begun_ap) { apb_reset_begun(b); }

// ============================================================================
// New registers: reset values, fields, access and commit
// ============================================================================

namespace {

struct NewReg {
  uint16_t addr;
  char access;   // W read-write, R read-only, C counter
  uint32_t reset;
  uint32_t mask;
};

std::vector<NewReg> new_registers() {
  std::vector<NewReg> r = {
      {sreg::kAdaptCtrl, 'W', 0x00000000, 0x0000033F},    {sreg::kCancStep, 'W', 0x000D0C06, 0x001F1F1F},
      {sreg::kFfeStep, 'W', 0x00050B08, 0x001F1F1F},      {sreg::kCancStepLive, 'R', 0x000D0C06, 0},
      {sreg::kFfeStepLive, 'R', 0x00050B08, 0},           {sreg::kSchedHold, 'W', 0x10000040, 0xFFFFFFFF},
      {sreg::kSchedSettle, 'W', 0x01000100, 0xFFFFFFFF},  {sreg::kFfeInit, 'W', 0x00004000, 0x000FFFFF},
      {sreg::kExportMse, 'W', 0x00000C00, 0x00FFFFFF},    {sreg::kExportDwell, 'W', 0x00004000, 0x0000FFFF},
      {sreg::kSuperStatus, 'R', 0x00000000, 0},           {sreg::kExportLimCnt, 'C', 0, 0xFFFF},
  };
  for (int p = 0; p < kPairs; ++p) r.push_back({static_cast<uint16_t>(reg::pair_base(p) + sreg::kSatDfe), 'C', 0, 0xFFFF});
  return r;
}

}  // namespace

static void regs_new(Bench& b) {
  bring_up(b, kApBuild ? k5G : k10G);
  const std::vector<NewReg> regs = new_registers();
  for (const NewReg& r : regs) b.expect_read(r.addr, r.reset, "reset value");

  for (const NewReg& r : regs) {
    const std::string at = "register " + hex(r.addr);
    if (r.access == 'R') {
      const ApbResult w = b.apb(true, r.addr, 0xFFFFFFFF);
      b.check(w.error, at + ": write to a read-only register without PSLVERR");
      b.expect_read(r.addr, r.reset, at + " after a refused write");
      continue;
    }
    if (r.access == 'C') {
      b.write(r.addr, 0);
      b.expect_read(r.addr, 0, at + " after a clearing write");
      continue;
    }
    b.write(r.addr, 0xFFFFFFFF);
    b.expect_read(r.addr, r.mask, at + " written with ones");
    b.write(r.addr, 0);
    b.expect_read(r.addr, 0, at + " written with zeros");
    uint32_t value = 0;
    for (uint8_t strb : {0x5, 0xA, 0x1, 0x8, 0x0}) {
      const uint32_t data = static_cast<uint32_t>(b.rng());
      const ApbResult w = b.apb(true, r.addr, data, strb);
      b.check(!w.error, at + ": byte write refused");
      value = byte_merge(value, data, strb, r.mask);
      b.expect_read(r.addr, value, at + " after a write with strobes " + std::to_string(strb));
    }
    b.write(r.addr, r.reset);
  }

  // unmapped words beside the new registers
  for (uint16_t addr : {0x06C, 0x0FC, 0x13C, 0x17C, 0x1BC, 0x1FC}) {
    b.check(b.apb(false, addr, 0).error, "read of unmapped " + hex(addr) + " without PSLVERR");
    b.check(b.apb(true, addr, 0xFFFFFFFF).error, "write of unmapped " + hex(addr) + " without PSLVERR");
  }

  // interrupt bits 8 to 17
  b.write(reg::kIrqEnable, 0xFFFFFFFF);
  b.expect_read(reg::kIrqEnable, reg::kIrqAll, "IRQ_ENABLE written with ones");
  b.write(reg::kIrqEnable, 0);

  // shadowed step sizes: the live copies change at the commit strobe
  b.write(sreg::kCancStep, 0x00030405);
  b.write(sreg::kFfeStep, 0x00101209);
  b.expect_read(sreg::kCancStep, 0x00030405, "CANC_STEP shadow");
  b.expect_read(sreg::kCancStepLive, 0x000D0C06, "CANC_STEP_LIVE before the commit");
  b.expect_read(sreg::kFfeStepLive, 0x00050B08, "FFE_STEP_LIVE before the commit");
  b.write(reg::kCommit, 1);
  b.run(6);
  b.expect_read(sreg::kCancStepLive, 0x00030405, "CANC_STEP_LIVE after the commit");
  b.expect_read(sreg::kFfeStepLive, 0x00101209, "FFE_STEP_LIVE after the commit");
  b.expect_read(reg::kLoopStepLive, 0x000A1008, "LOOP_STEP_LIVE after the commit");

  // a commit without pstrb[0] does nothing
  b.write(sreg::kCancStep, 0x00010101);
  b.apb(true, reg::kCommit, 1, 0xE);
  b.run(6);
  b.expect_read(sreg::kCancStepLive, 0x00030405, "CANC_STEP_LIVE after a commit without pstrb[0]");
}

TB_TEST(regs_new) { regs_new(b); }
TB_TEST(regs_new_ap) { regs_new(b); }

// ============================================================================
// Bus write and coefficient update in one cycle
// ============================================================================

// One strobe per clock. COEF_ADDR, COEF_WDATA and COMMIT take two clocks
// each, so the commit access is five clocks after the first setup and the
// commit strobe s the next clock. The request is raised in s + 1, is on the
// bus in s + 2 and lands at the end of s + 3. A read command set up in r
// reads the word in r + 3, read_delay - 1 clocks after the landing cycle.
static void collide(Bench& b, uint64_t first_cycle, uint32_t word, int block_taps, int32_t value,
                    int read_delay, const std::string& what) {
  const uint64_t land = b.cycle + 9;
  const int block = static_cast<int>((land - first_cycle) % 8);
  if (block_taps > 0) word += static_cast<uint32_t>(block * block_taps + static_cast<int>(b.rng() % block_taps));

  b.write(reg::kCoefAddr, word);
  b.write(reg::kCoefWdata, static_cast<uint32_t>(value));
  b.write(reg::kCommit, 1);
  b.check(b.cycle == land - 3, what + ": APB timing differs from the plan");

  // a read sampled in a later update cycle of the same word returns the written value
  if (read_delay > 1) b.run(read_delay - 1);
  b.write(reg::kCoefCmd, 1);
  const uint32_t seen = b.read(reg::kCoefRdata);
  if (seen != static_cast<uint32_t>(value))
    b.fail(what + " word " + hex(word) + ": wrote " + hex(static_cast<uint32_t>(value)) + " in an update cycle, read " + hex(seen));
}

static void coef_collision_adapt(Bench& b) {
  b.set_mode(kOff);
  b.set_rate(single_clock_rate());
  b.reset(3);
  b.wait_out_of_reset();
  const uint64_t first_cycle = b.cycle - 1;
  super_channel(b);
  const int echo_taps = kApBuild ? 128 : 256;
  const int next_taps = kApBuild ? 32 : 64;

  // cancellers adapt on QUIET vectors, one block of eight per clock
  b.write(sreg::kAdaptCtrl, sreg::kEchoEn | sreg::kNextEn);
  b.set_mode(kQuiet);
  b.run_strobes(300);
  for (int trial = 0; trial < 8; ++trial) {
    const int p = static_cast<int>(b.rng() % kPairs);
    const int32_t value = static_cast<int32_t>(b.rng() % (1 << 19)) - (1 << 18);
    if (trial % 2 == 0) {
      collide(b, first_cycle, reg::echo_word(p, 0), echo_taps / 8, value, 9, "echo");
    } else {
      const int j = static_cast<int>(b.rng() % 3);
      collide(b, first_cycle, reg::next_word(p, j, 0), next_taps / 8, value, 9, "NEXT");
    }
    b.run_strobes(20);
  }

  // FFE and DFE adapt on every TRAIN vector
  b.write(sreg::kAdaptCtrl, sreg::kFfeEn | sreg::kDfeEn);
  b.set_mode(kTrain);
  b.run_strobes(300);
  for (int trial = 0; trial < 8; ++trial) {
    const int p = static_cast<int>(b.rng() % kPairs);
    if (trial % 2 == 0) {
      const int32_t value = static_cast<int32_t>(b.rng() % (1 << 21)) - (1 << 20);
      collide(b, first_cycle, reg::ffe_word(p, static_cast<int>(b.rng() % 24)), 0, value, 2, "FFE");
    } else {
      const int32_t value = static_cast<int32_t>(b.rng() % (1 << 17)) - (1 << 16);
      collide(b, first_cycle, sreg::dfe_word(p, 1 + static_cast<int>(b.rng() % 48)), 0, value, 2, "DFE");
    }
    b.run_strobes(20);
  }
}

TB_TEST(coef_collision_adapt) { coef_collision_adapt(b); }
TB_TEST(coef_collision_adapt_ap) { coef_collision_adapt(b); }

// ============================================================================
// Update saturation counted in the pair counters
// ============================================================================

// With every step shift at 0 one update moves a tap by the whole gradient,
// which overshoots the stored range within a few vectors in either
// direction. The counts are compared with the model in every cycle.
static void sat_update_counts(Bench& b) {
  bring_up(b, single_clock_rate());
  super_channel(b);
  b.write(reg::kIrqEnable, reg::kIrqSaturation);
  b.write(sreg::kCancStep, 0);
  b.write(sreg::kFfeStep, 0);
  b.write(reg::kCommit, 1);
  b.run(4);

  b.write(sreg::kAdaptCtrl, sreg::kEchoEn | sreg::kNextEn);
  b.set_mode(kQuiet);
  b.run_strobes(400);

  b.write(sreg::kAdaptCtrl, sreg::kFfeEn | sreg::kDfeEn);
  b.set_mode(kTrain);
  b.run_strobes(400);
  b.write(sreg::kAdaptCtrl, 0);
  b.run(40);

  uint32_t echo = 0;
  uint32_t next = 0;
  uint32_t ffe = 0;
  uint32_t dfe = 0;
  for (int p = 0; p < kPairs; ++p) {
    echo += read_counter(b, reg::pair_base(p) + reg::kSatEcho);
    next += read_counter(b, reg::pair_base(p) + reg::kSatNext);
    ffe += read_counter(b, reg::pair_base(p) + reg::kSatFfe);
    dfe += read_counter(b, reg::pair_base(p) + sreg::kSatDfe);
  }
  b.figure("sat_echo_events", echo, "");
  b.figure("sat_next_events", next, "");
  b.figure("sat_ffe_events", ffe, "");
  b.figure("sat_dfe_events", dfe, "");
  b.check(echo > 0 && next > 0 && ffe > 0 && dfe > 0, "a canceller or equalizer at its limit raised no saturation event");
  b.check((b.read(reg::kIrqStatus) & reg::kIrqSaturation) != 0, "SATURATION status not set");

  for (int p = 0; p < kPairs; ++p) b.write(reg::pair_base(p) + sreg::kSatDfe, 0);
  for (int p = 0; p < kPairs; ++p) b.check(read_counter(b, reg::pair_base(p) + sreg::kSatDfe) == 0, "SAT_DFE not cleared");
}

TB_TEST(sat_update_counts) { sat_update_counts(b); }
TB_TEST(sat_update_counts_ap) { sat_update_counts(b); }

// ============================================================================
// DFE summing-point clamps around a flush
// ============================================================================

// Tap 1 of every pair at the largest filter value and a silent input make
// q = sat12(Yu - R) clamp on every TRAIN vector, each raising sat_dfe in
// c_adc + 20. DFE_SHIFT 31 rounds every update step to 0, so the taps hold.
// The strobe that samples the new rate also samples QUIET, so in the flush
// cycle f a clamping TRAIN vector stands at every stage from c_adc + 16 to
// c_adc + 20. The clamps of c_adc + 20 < f are counted, the one of f is
// dropped by the register file and the vectors in flight raise none
// (Interface Specification, sections 2.2 and 11).
static void dfe_clamp_flush(Bench& b) {
  const int rate = single_clock_rate();
  const int new_rate = k2G5;
  bring_up(b, rate);
  b.afe_enabled = false;
  b.write(sreg::kFfeStep, (31u << 16) | (b.read(sreg::kFfeStepLive) & 0xFFFFu));
  b.write(reg::kCommit, 1);
  b.run(8);
  for (int p = 0; p < kPairs; ++p) b.coef_write(sreg::dfe_word(p, 1), 0x7FFF00u);
  b.write(sreg::kAdaptCtrl, sreg::kDfeEn);
  b.set_mode(kQuiet);
  b.run_strobes(64);
  for (int p = 0; p < kPairs; ++p) b.write(reg::pair_base(p) + sreg::kSatDfe, 0);
  b.run(8);
  for (int p = 0; p < kPairs; ++p)
    b.check(read_counter(b, reg::pair_base(p) + sreg::kSatDfe) == 0, "SAT_DFE counted in QUIET");

  // TRAIN strobes up to the one before the rate change
  std::vector<uint64_t> train;
  b.hook = [&](Bench& x) {
    if (x.out.tx_ready && x.in.mode == kTrain) train.push_back(x.cycle);
  };
  b.set_mode(kTrain);
  b.run_strobes(40);
  b.set_rate(new_rate);
  b.set_mode(kQuiet);
  b.step();
  const uint64_t flush = b.cycle;
  b.run(64);
  b.hook = nullptr;
  b.check(b.rate() == new_rate, "rate change not taken");
  for (uint64_t age = 16; age <= 20; ++age)
    b.check(std::find(train.begin(), train.end(), flush - age) != train.end(),
            "no TRAIN vector at c_adc + " + std::to_string(age) + " in the flush cycle");

  uint32_t expect = 0;
  for (uint64_t c : train) expect += c + 20 < flush ? 1 : 0;
  b.check(expect >= 16, "too few TRAIN vectors before the flush");
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t seen = read_counter(b, reg::pair_base(p) + sreg::kSatDfe);
    b.check(seen == expect, "pair " + std::to_string(p) + " SAT_DFE " + std::to_string(seen) + ", expected " + std::to_string(expect) +
                                " from " + std::to_string(train.size()) + " TRAIN vectors");
  }
  b.figure("sat_dfe_counted", expect, "");
  b.figure("train_vectors", static_cast<double>(train.size()), "");
}

TB_TEST(dfe_clamp_flush) { dfe_clamp_flush(b); }
TB_TEST(dfe_clamp_flush_ap) { dfe_clamp_flush(b); }

}  // namespace tb
