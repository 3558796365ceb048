// ============================================================================
// tb_tests_cycles.cpp : precoder tap 1 limit and port cycles of the bus
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "tb_regmap.h"
#include "tb_super.h"

namespace tb {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

std::vector<int> build_rates() {
  if (kApBuild) return {k5G, k2G5};
  return {k10G, k5G, k2G5};
}

// COEF_ADDR without auto-increment, COEF_WDATA and COMMIT
void commit_write(Bench& b, uint32_t word, uint32_t value) {
  b.write(reg::kCoefAddr, word);
  b.write(reg::kCoefWdata, value);
  b.write(reg::kCommit, 1);
}

uint32_t read_word(Bench& b, uint32_t word) {
  b.write(reg::kCoefAddr, word);
  b.write(reg::kCoefCmd, 1);
  return b.read(reg::kCoefRdata);
}

// the commit strobe, the first strobe cycle after the COMMIT access, with the
// bench stopped right after it
uint64_t commit_strobe(Bench& b) {
  for (int i = 0; i < 16; ++i) {
    b.step();
    if (b.out.tx_ready) return b.cycle - 1;
  }
  b.fail("no strobe within 16 cycles of the COMMIT access");
}

void run_until_cycle(Bench& b, uint64_t cycle) {
  if (b.cycle > cycle) b.fail("cycle " + std::to_string(cycle) + " already passed, bench at " + std::to_string(b.cycle));
  while (b.cycle < cycle) b.step();
}

// Interface Specification, section 8.2: the low 16 bits, tap 1 limited
int limited_tap1(uint32_t word, bool& limited) {
  const int coef = static_cast<int16_t>(word & 0xFFFF);
  limited = coef >= 16384 || coef <= -16384;
  if (coef >= 16384) return 16383;
  if (coef <= -16384) return -16383;
  return coef;
}

}  // namespace

// ============================================================================
// Bus write of precoder tap 1 at and beyond the limit
// ============================================================================

// Every pair gets a complete set of small taps from the load stream, then
// tap 1 of each pair is written over the bus. A limited write reads back as
// 16383 or -16383, counts once in LOAD_ERR_CNT and sets LOAD_ERROR. The
// write requested on the bus in cycle s + 2 after the commit strobe s lands
// at the end of s + 3, its load_error is reported in s + 4 and irq_o follows
// the status bit from s + 6. At the DATA entry the precoder must use the
// limited value, checked every cycle against the model and the reference
// precoder.
static void thp_bus_b1_limit(Bench& b) {
  bring_up(b, kApBuild ? k5G : k10G);
  b.write(reg::kIrqEnable, reg::kIrqLoadError);

  TapSet taps{};
  for (auto& t : taps)
    for (int k = 2; k <= kThpTaps; ++k) t[k] = static_cast<int>(b.rng() % 401) - 200;
  b.load_taps(taps);
  b.load_wait();

  // per round, the words written to tap 1 of pairs 0 to 3
  const std::vector<std::array<uint32_t, kPairs>> rounds = {
      {16383u, 16384u, 0x7FFFu, static_cast<uint32_t>(-16383)},
      {static_cast<uint32_t>(-16384), 0x8000u, 0xFFFF4000u, 0x0001C001u},
      {0x00013FFFu, 0x12344000u, static_cast<uint32_t>(-20000), 20000u},
  };
  uint32_t expected_count = 0;
  int limited_writes = 0;
  for (size_t round = 0; round < rounds.size(); ++round) {
    b.set_mode(kQuiet);
    b.run_strobes(2);
    b.write(reg::kIrqStatus, reg::kIrqAll);
    b.run(4);
    b.check(!b.out.irq, "irq_o high after clearing IRQ_STATUS");

    for (int p = 0; p < kPairs; ++p) {
      const uint32_t word = rounds[round][p];
      bool limited = false;
      taps[p][1] = limited_tap1(word, limited);
      const uint32_t count_before = read_counter(b, reg::kLoadErrCnt);
      commit_write(b, reg::thp_word(p, 1), word);
      const uint64_t s = commit_strobe(b);
      run_until_cycle(b, s + 6);
      const bool irq_early = b.out.irq;   // outputs of s + 5
      b.step();
      const bool irq_due = b.out.irq;     // outputs of s + 6
      const std::string what = "round " + std::to_string(round) + " pair " + std::to_string(p) + " word " + hex(word);
      b.check(!irq_early, what + ": irq_o high in s + 5");
      b.check(irq_due == limited, what + ": irq_o " + std::to_string(irq_due) + " in s + 6, limited " + std::to_string(limited));
      if (limited) {
        ++expected_count;
        ++limited_writes;
        b.write(reg::kIrqStatus, reg::kIrqLoadError);
      }
      const uint32_t count = read_counter(b, reg::kLoadErrCnt);
      b.check(count == count_before + (limited ? 1u : 0u),
              what + ": LOAD_ERR_CNT " + std::to_string(count) + " after " + std::to_string(count_before));
      const uint32_t back = read_word(b, reg::thp_word(p, 1));
      b.check(back == static_cast<uint32_t>(taps[p][1]), what + ": tap 1 reads back " + hex(back) + ", expected " +
                                                               hex(static_cast<uint32_t>(taps[p][1])));
    }
    b.check(read_counter(b, reg::kLoadErrCnt) == expected_count, "LOAD_ERR_CNT after round " + std::to_string(round));

    // the last change ready after 64 clocks, STATUS one cycle behind
    b.run(72);
    const uint32_t status = b.read(reg::kStatus);
    b.check(((status >> 4) & 0xF) == 0xF, "STATUS ready bits " + hex(status) + " before the DATA entry");

    b.tx_live_taps = taps;
    b.tx_check = true;
    b.set_mode(kData);
    b.run_strobes(600);
    b.check(!b.out.full_retrain, "full_retrain_o after a DATA entry with every set ready");
  }
  b.set_mode(kQuiet);
  b.run_strobes(4);
  b.figure("limited_writes", limited_writes, "");
  b.figure("dac_vectors_checked", static_cast<double>(b.tx_checked), "");
  b.check(b.tx_checked > 1000, "transmit scoreboard saw too few vectors");
}

TB_TEST(thp_bus_b1_limit) { thp_bus_b1_limit(b); }

// ============================================================================
// Committed write: landing cycle at the ports
// ============================================================================

// The timing loop is off, so the phase word of pair p shows bits 21:12 of
// PH + OF[p] and changes only by the bus write of OF[p]. The write of the
// commit strobe s lands at the end of s + 3 and phase_o shows it from s + 4.
static void cbus_commit_cycles(Bench& b) {
  for (int rate : build_rates()) {
    bring_up(b, rate);
    for (int trial = 0; trial < 8; ++trial) {
      const int p = trial % kPairs;
      const uint16_t before = b.out.phase[p];
      const uint32_t code = (before + 1 + static_cast<uint32_t>(b.rng() % 1000)) & 0x3FF;
      const uint32_t value = (code << 12) | static_cast<uint32_t>(b.rng() & 0xFFF);
      b.run(b.rng() % 4);
      commit_write(b, reg::offset_word(p), value);
      const uint64_t s = commit_strobe(b);
      uint64_t changed = 0;
      for (int i = 0; i < 12 && changed == 0; ++i) {
        b.step();
        if (b.out.phase[p] != before) changed = b.cycle - 1;
      }
      const std::string what = std::string(rate_name(rate)) + " trial " + std::to_string(trial);
      b.check(changed != 0, what + ": phase_o[" + std::to_string(p) + "] never changed after the commit");
      if (trial == 0)
        b.figure(std::string("phase_change_after_commit_strobe_") + rate_name(rate), static_cast<double>(changed - s), "cycles");
      b.check(changed == s + 4, what + ": phase_o changed in cycle s + " + std::to_string(changed - s) + ", expected s + 4");
      b.check(b.out.phase[p] == code, what + ": phase_o " + std::to_string(b.out.phase[p]) + ", expected " + std::to_string(code));
    }
  }
}

TB_TEST(cbus_commit_cycles) { cbus_commit_cycles(b); }

// ============================================================================
// Read command: the cycle the word is read in and the access length
// ============================================================================

// With zero ADC input and the AGC enabled alone, GA grows by
// (lanes * AGC_TARGET) >> AGC_SHIFT at the end of every clock. A committed
// write of GA at the strobe s lands at the end of s + 3, where it wins over
// that cycle's update, so GA stands at V + d * (t - s - 4) in cycle t > s + 3.
// A read command set up in r (taken in r, or in s + 1 when r falls in the
// pending window) reads in r + 3 and completes in r + 5, four wait cycles.
static void cbus_read_cycles(Bench& b) {
  bring_up(b, single_clock_rate());
  b.afe_enabled = false;
  b.adc_override = [](int, int64_t, int& sample) {
    sample = 0;
    return true;
  };
  b.write(reg::kCtrl, reg::kCtrlAgc);
  b.run(20);
  const int64_t step = (kLanes * 0x640) >> 8;

  for (int trial = 0; trial < 12; ++trial) {
    const int p = trial % kPairs;
    const int64_t start = 0x100000 + static_cast<int64_t>(b.rng() % 0x1000);
    b.write(reg::kCoefAddr, reg::agc_word(p));
    b.write(reg::kCoefWdata, static_cast<uint32_t>(start));
    b.write(reg::kCommit, 1);
    const uint64_t s = b.cycle;
    b.check(b.out.tx_ready, "COMMIT access not in a strobe cycle at one strobe per clock");

    // setup in the commit strobe, inside the pending window, or after it
    b.run(static_cast<uint64_t>(trial % 6));
    const uint64_t setup = b.cycle;
    const ApbResult r = b.apb(true, reg::kCoefCmd, 1);
    const uint64_t taken = setup <= s ? s + 1 : setup;
    const int waits = static_cast<int>(taken - setup) + 4;
    const int64_t expect = start + step * static_cast<int64_t>(taken - s - 1);
    const std::string what = "trial " + std::to_string(trial) + " setup s " + (setup >= s ? "+ " : "- ") +
                             std::to_string(setup >= s ? setup - s : s - setup);
    b.check(!r.error, what + ": read command failed");
    b.check(r.waits == waits, what + ": COEF_CMD waited " + std::to_string(r.waits) + " cycles, expected " + std::to_string(waits));
    const uint32_t seen = b.read(reg::kCoefRdata);
    b.check(static_cast<int64_t>(seen) == expect, what + ": GA read " + std::to_string(seen) + ", expected " +
                                                      std::to_string(expect) + " for a read in cycle r + 3");
    if (trial == 1) b.figure("coef_cmd_waits", r.waits, "cycles");
  }
}

TB_TEST(cbus_read_cycles) { cbus_read_cycles(b); }

// ============================================================================
// Adaptation controls: a register write reaches them two cycles later
// ============================================================================

// TRAIN with the schedule off and a zero input: every soft value is 0 while
// DFE_EN is clear. DFE tap 48 holds 0.5, and with DFE_SHIFT 31 every DFE
// update rounds to 0. After 48 symbols of +9 decisions the slicer input with
// DFE_EN set is -R, R = (9 * 4096 + 32) >> 6 = 576, and later +-576 as the
// decisions 48 symbols back flip. DFE_EN is read in c_adc + 16, and the
// control follows ADAPT_CTRL from t + 2 after a write completing in t, so the
// first soft value changed by a write is on the port in t + 6.
static void adapt_ctrl_cycles(Bench& b) {
  bring_up(b, single_clock_rate());
  b.afe_enabled = false;
  b.adc_override = [](int, int64_t, int& sample) {
    sample = 0;
    return true;
  };
  b.write(sreg::kFfeStep, 0x001F0B08u);
  b.write(reg::kCommit, 1);
  for (int p = 0; p < kPairs; ++p) b.coef_write(sreg::dfe_word(p, 48), 4096u << 8);
  b.set_mode(kTrain);
  b.run_strobes(200);

  auto soft_value = [&](int& value) {
    value = b.out.rx_soft[0][0];
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l)
        if (b.out.rx_soft[p][l] != value) return false;
    return b.out.rx_valid;
  };

  for (int trial = 0; trial < 6; ++trial) {
    for (bool enable : {true, false}) {
      b.run(b.rng() % 5);
      b.write(sreg::kAdaptCtrl, enable ? sreg::kDfeEn : 0u);
      const uint64_t t = b.cycle - 1;
      uint64_t first = 0;
      int first_value = 0;
      while (b.cycle < t + 10) {
        b.step();
        const uint64_t now = b.cycle - 1;
        int value = 0;
        if (!soft_value(value)) b.fail("soft values differ across pairs or no vector in cycle " + std::to_string(now));
        const bool dfe_value = value == -576 || value == 576;
        const bool old_value = enable ? value == 0 : dfe_value;
        const bool new_value = enable ? value == -576 : value == 0;
        if (first == 0 && new_value) {
          first = now;
          first_value = value;
        } else if (first == 0 && !old_value) {
          b.fail("soft value " + std::to_string(value) + " in cycle t + " + std::to_string(now - t));
        }
      }
      const std::string what = std::string(enable ? "DFE_EN set" : "DFE_EN cleared") + " trial " + std::to_string(trial);
      b.check(first != 0, what + ": the write did not change the soft values within 9 cycles");
      b.check(first == t + 6, what + ": first soft value " + std::to_string(first_value) + " in cycle t + " +
                                  std::to_string(first - t) + ", expected t + 6");
      if (trial == 0) b.figure(enable ? "dfe_en_set_to_port" : "dfe_en_clear_to_port", static_cast<double>(first - t), "cycles");
      // 48 symbols of +9 decisions before the next enable
      b.run_strobes(enable ? 4 : 64);
    }
  }
  for (int p = 0; p < kPairs; ++p)
    b.check(read_word(b, sreg::dfe_word(p, 48)) == (4096u << 8), "DFE tap 48 moved with DFE_SHIFT 31");
}

TB_TEST(adapt_ctrl_cycles) { adapt_ctrl_cycles(b); }

// ============================================================================
// STATUS ready bits one cycle behind the set
// ============================================================================

// A bus write to tap 5 of pair 2 landing at the end of L = s + 3 is a change
// in cycle L: the set is not ready in L to L + 63 and ready from L + 64.
// STATUS read with its setup in cycle x shows the sets ready in x - 1.
static void status_ready_cycle(Bench& b) {
  for (int rate : {single_clock_rate(), static_cast<int>(k2G5)}) {
    bring_up(b, rate);
    TapSet taps{};
    for (auto& t : taps)
      for (int k = 1; k <= kThpTaps; ++k) t[k] = static_cast<int>(b.rng() % 201) - 100;
    b.load_taps(taps);
    b.load_wait();
    b.run(80);
    for (int offset : {0, 1, 2, 63, 64, 65, 66}) {
      commit_write(b, reg::thp_word(2, 5), static_cast<uint32_t>(b.rng() % 201) - 100u);
      const uint64_t land = commit_strobe(b) + 3;
      run_until_cycle(b, land + static_cast<uint64_t>(offset));
      const uint32_t status = b.read(reg::kStatus);
      const uint32_t ready = (status >> 4) & 0xF;
      const uint32_t expect = (offset == 0 || offset >= 65) ? 0xFu : 0xBu;
      b.check(ready == expect, std::string(rate_name(rate)) + ": STATUS ready bits " + hex(ready) + " read with setup in L + " +
                                   std::to_string(offset) + ", expected " + hex(expect));
      b.run(80);
    }
  }
}

TB_TEST(status_ready_cycle) { status_ready_cycle(b); }

}  // namespace tb
