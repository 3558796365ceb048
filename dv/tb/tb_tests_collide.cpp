// ============================================================================
// tb_tests_collide.cpp : committed writes against initialization and loop writes
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>

#include "tb_regmap.h"
#include "tb_super.h"

namespace tb {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  value &= (width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1);
  return static_cast<int32_t>((value ^ sign) - sign);
}

uint32_t read_word(Bench& b, uint32_t word) {
  b.write(reg::kCoefAddr, word);
  b.write(reg::kCoefCmd, 1);
  return b.read(reg::kCoefRdata);
}

// One strobe per clock and no wait states. COEF_ADDR, COEF_WDATA and COMMIT
// take two clocks each, so the commit strobe s is the sixth clock after the
// first setup and the write lands at the end of s + 3. Returns that cycle.
uint64_t commit_write(Bench& b, uint32_t word, uint32_t value, const std::string& what) {
  const uint64_t land = b.cycle + 9;
  b.write(reg::kCoefAddr, word);
  b.write(reg::kCoefWdata, value);
  b.write(reg::kCommit, 1);
  b.check(b.cycle == land - 3, what + ": APB timing differs from the plan");
  return land;
}

void run_until_cycle(Bench& b, uint64_t cycle) {
  while (b.cycle < cycle) b.step();
}

}  // namespace

// ============================================================================
// Bus write and equalizer initialization in one cycle
// ============================================================================

// With HOLDOFF 1 the strobe c that samples TRAIN after QUIET enters HOLD and
// strobe c + 1 enters TSET, so the initialization is written at the end of
// c + 2. The TRAIN strobe is placed so that the committed write lands from
// three cycles before to three cycles after the initialization. The written
// value is kept when it lands in the initialization cycle or later.
static void init_bus_collision(Bench& b) {
  bring_up(b, single_clock_rate());
  super_channel(b);
  const int32_t ffe_init = static_cast<int32_t>(b.rng() % (1u << 19)) - (1 << 18);
  b.write(sreg::kFfeInit, static_cast<uint32_t>(ffe_init) & 0xFFFFF);
  b.write(sreg::kSchedHold, (1u << 16) | 1u);
  b.write(sreg::kSchedSettle, (2000u << 16) | 1u);
  b.write(sreg::kAdaptCtrl, sreg::kSchedEn | sreg::kFfeEn | sreg::kDfeEn);
  b.set_mode(kQuiet);
  b.run_strobes(40);

  int bus_wins = 0;
  int init_wins = 0;
  for (int trial = 0; trial < 28; ++trial) {
    const bool ffe = trial % 2 == 0;
    const int offset = (trial / 2) % 7 - 3;
    const int p = static_cast<int>(b.rng() % kPairs);
    const int tap = ffe ? ((trial / 2) % 3 == 0 ? 6 : static_cast<int>(b.rng() % 24)) : 1 + static_cast<int>(b.rng() % 48);
    const uint32_t word = ffe ? reg::ffe_word(p, tap) : sreg::dfe_word(p, tap);
    const int width = ffe ? 28 : 24;
    const int32_t init_value = (ffe && tap == 6) ? ffe_init * 256 : 0;
    int32_t value = init_value;
    while (value == init_value) value = sign_extend(static_cast<uint32_t>(b.rng()), width);

    // TRAIN from the strobe that places the initialization
    const uint64_t train_at = b.cycle + 4 + static_cast<uint64_t>(offset + 3);
    b.hook = [train_at](Bench& bench) {
      if (bench.cycle == train_at) bench.set_mode(kTrain);
    };
    const std::string what = std::string(ffe ? "FFE" : "DFE") + " word " + hex(word) + " offset " + std::to_string(offset);
    const uint64_t land = commit_write(b, word, static_cast<uint32_t>(value), what);
    const uint64_t init_cycle = train_at + 2;
    run_until_cycle(b, std::max(land, init_cycle) + 2);
    b.hook = nullptr;

    // read in TSET, where neither equalizer updates
    const int phase = status_phase(b.read(sreg::kSuperStatus));
    b.check(phase == kPhTset, what + ": schedule phase " + std::to_string(phase) + ", expected TSET");
    const int32_t expected = offset <= 0 ? value : init_value;
    const uint32_t seen = read_word(b, word);
    if (seen != static_cast<uint32_t>(expected))
      b.fail(what + ": read " + hex(seen) + ", expected " + hex(static_cast<uint32_t>(expected)));
    if (offset <= 0) ++bus_wins;
    else ++init_wins;

    b.set_mode(kQuiet);
    b.run_strobes(16);
  }
  b.figure("bus_wins", bus_wins, "");
  b.figure("init_wins", init_wins, "");
}

TB_TEST(init_bus_collision) { init_bus_collision(b); }

// ============================================================================
// Bus write of PH and IN in a cycle of the timing loop update
// ============================================================================

// SCHED_EN is clear, so the loop follows TIM_EN alone and updates PH and IN
// at the end of every clock of a TRAIN link at one strobe per clock. A read
// command set up in s + 1 reads the word in s + 4, the cycle after the
// landing, before that cycle's update is written. A second read later shows
// that the loop kept moving the word.
static void timing_bus_collision(Bench& b) {
  bring_up(b, single_clock_rate());
  super_channel(b);
  for (int p = 0; p < kPairs; ++p) {
    b.write(reg::kCoefAddr, reg::ffe_word(p, 6));
    b.write(reg::kCoefWdata, (1u << 11) << 8);
    b.write(reg::kCommit, 1);
    b.run(6);
  }
  b.write(reg::kTimStep, (12u << 16) | (4u << 8) | 8u);
  b.write(reg::kCommit, 1);
  b.in.master = false;
  b.write(reg::kTimLimit, 4);
  b.set_mode(kTrain);
  b.write(reg::kCtrl, reg::kCtrlTim);
  b.run_strobes(200);

  int moved = 0;
  for (int trial = 0; trial < 16; ++trial) {
    const bool integ = trial % 2 == 1;
    const uint32_t word = integ ? reg::kIntegWord : reg::kPhaseWord;
    const int32_t value = integ ? static_cast<int32_t>(b.rng() % 8192) - 4096
                                : static_cast<int32_t>(b.rng() % (1u << 21)) - (1 << 20);
    const std::string what = std::string(integ ? "IN" : "PH") + " trial " + std::to_string(trial);
    commit_write(b, word, static_cast<uint32_t>(value), what);
    b.run(1);
    b.write(reg::kCoefCmd, 1);
    const uint32_t seen = b.read(reg::kCoefRdata);
    if (seen != static_cast<uint32_t>(value))
      b.fail(what + ": wrote " + hex(static_cast<uint32_t>(value)) + " in an update cycle, read " + hex(seen));
    b.run(20);
    if (read_word(b, word) != static_cast<uint32_t>(value)) ++moved;
    b.run_strobes(40);
  }
  b.figure("words_moved_after_write", moved, "");
  b.check(moved >= 12, "the loop left the written word unchanged in " + std::to_string(16 - moved) + " of 16 trials");
}

TB_TEST(timing_bus_collision) { timing_bus_collision(b); }

// ============================================================================
// Bus write and load word on one precoder tap
// ============================================================================

// A starter word opens a set, and every trial then uses a tap whose valid bit
// is clear. The load word transfers from four cycles before to four cycles
// after the cycle in which the committed write lands. An earlier word is
// overwritten by the bus. A later one is a duplicate, dropped with
// load_error. In the landing cycle itself the word is written first and the
// bus write lands over it, as the model orders the two, so the word raises no
// error.
static void thp_bus_load_collision(Bench& b) {
  bring_up(b, single_clock_rate());
  std::map<uint64_t, LoadWord> words;
  // queued one cycle ahead, so the load driver offers it in its own cycle
  b.hook = [&words](Bench& bench) {
    const auto it = words.find(bench.cycle + 1);
    if (it != words.end()) bench.load_push(it->second);
  };

  // open a set on pair 3
  words[b.cycle + 2] = LoadWord{3, 48, 100, false};
  b.run(4);
  b.check(b.out.ld_ready, "ld_ready_o low outside DATA");

  int duplicates = 0;
  for (int trial = 0; trial < 27; ++trial) {
    const int offset = trial % 9 - 4;
    const int p = trial % 3;
    const int tap = 1 + trial / 3 * 3 + p;
    const int load_coef = static_cast<int>(b.rng() % 8001) - 4000;
    int bus_coef = load_coef;
    while (bus_coef == load_coef) bus_coef = static_cast<int>(b.rng() % 8001) - 4000;
    const uint32_t word = reg::thp_word(p, tap);
    const std::string what = "pair " + std::to_string(p) + " tap " + std::to_string(tap) + " offset " + std::to_string(offset);

    const uint32_t errors_before = read_counter(b, reg::kLoadErrCnt);
    const uint64_t accepted_before = b.load_accepted;
    words[b.cycle + 5 + static_cast<uint64_t>(offset + 4)] = LoadWord{p, tap, load_coef, false};
    const uint64_t land = commit_write(b, word, static_cast<uint32_t>(bus_coef) & 0xFFFF, what);
    run_until_cycle(b, land + 8);

    const uint32_t seen = read_word(b, word);
    if (seen != static_cast<uint32_t>(bus_coef))
      b.fail(what + ": tap read " + hex(seen) + ", bus wrote " + hex(static_cast<uint32_t>(bus_coef)) + ", load word " +
             hex(static_cast<uint32_t>(load_coef)));
    const uint32_t errors = read_counter(b, reg::kLoadErrCnt) - errors_before;
    const uint32_t expected = offset > 0 ? 1u : 0u;
    b.check(errors == expected, what + ": LOAD_ERR_CNT rose by " + std::to_string(errors) + ", expected " + std::to_string(expected));
    b.check(b.load_accepted == accepted_before + 1, what + ": load word not taken");
    duplicates += static_cast<int>(errors);
  }

  // close the set
  words[b.cycle + 2] = LoadWord{3, 47, 0, true};
  b.run(8);
  b.hook = nullptr;
  b.figure("duplicates", duplicates, "");
}

TB_TEST(thp_bus_load_collision) { thp_bus_load_collision(b); }

}  // namespace tb
