// ============================================================================
// tb_tests_ctrl.cpp : error, reset and register scenarios
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <set>

#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

// ============================================================================
// Helpers
// ============================================================================

// short synthetic channel for scenarios that need traffic but no case file
static void simple_channel(Bench& b) {
  Channel& ch = b.channel;
  ch.osr = 1;
  for (int p = 0; p < kPairs; ++p) {
    ch.echo[p].h = {12.0, 6.0, -2.0, 1.0};
    ch.cable[p].h = {0.0, 10.0, 4.0, -1.0};
    for (int q = 0; q < kPairs; ++q) ch.next[p][q].h = (q == p) ? std::vector<double>{} : std::vector<double>{1.0, 0.5};
  }
  ch.noise_rms = 1.0;
  b.afe->reset_cache();
}

static std::array<std::array<int, kThpTaps + 1>, kPairs> random_taps(Bench& b) {
  std::array<std::array<int, kThpTaps + 1>, kPairs> taps{};
  for (auto& t : taps)
    for (int k = 1; k <= kThpTaps; ++k) t[k] = static_cast<int>(b.rng() % 1601) - 800;
  return taps;
}

static uint32_t sign_extend32(uint32_t value, int width) {
  if (width >= 32) return value;
  const uint32_t m = 1u << (width - 1);
  value &= (1u << width) - 1;
  return (value ^ m) - m;
}

// coefficient bus map of the Interface Specification, section 8.2
bool spec_cbus_mapped(uint32_t addr) {
  if (addr > 0x1FFF) return false;
  if (addr >= 0x1000) return addr == 0x1000 || addr == 0x1001;
  const uint32_t off = addr & 0x3FF;
  const int echo_taps = kApBuild ? 128 : 256;
  const int next_taps = kApBuild ? 32 : 64;
  if (off < 0x100) return static_cast<int>(off) < echo_taps;
  if (off < 0x1C0) return static_cast<int>((off - 0x100) % 0x40) < next_taps;
  if (off < 0x1C0 + 24) return true;
  if (off >= 0x1E0 && off < 0x1E0 + 24) return true;
  if (off >= 0x201 && off <= 0x230) return true;
  if (off >= 0x301 && off <= 0x330) return true;
  if (off >= 0x341 && off <= 0x370) return true;
  return off == 0x240 || off == 0x241 || off == 0x242 || off == 0x250;
}

static int cbus_width(uint32_t addr) {
  if (addr >= 0x1000) return 32;
  const uint32_t off = addr & 0x3FF;
  if (off < 0x1C0) return 26;
  if (off < 0x200) return 28;
  if (off < 0x240) return 16;
  if (off == 0x250) return 32;
  return 24;  // loop states and DFE taps
}

struct RegInfo {
  uint16_t addr;
  char access;   // R read-only, W read-write, O write-only, C counter
  uint32_t reset;
  uint32_t fields;
};

static std::vector<RegInfo> spec_registers() {
  const uint32_t status_reset = kApBuild ? 1u : 0u;
  const uint32_t build = kApBuild ? 0x00802001u : 0x01004000u;
  std::vector<RegInfo> r = {
      {reg::kId, 'R', 0x444B0100, 0xFFFFFFFF},        {reg::kBuild, 'R', build, 0xFFFFFFFF},
      {reg::kStatus, 'R', status_reset, 0x1FF},       {reg::kCtrl, 'W', 0, 0xF},
      {reg::kCommit, 'O', 0, 0x1},                    {reg::kLoopStep, 'W', 0x000A1008, 0x000F1F0F},
      {reg::kTimStep, 'W', 0x000E140C, 0x001F1F1F},   {reg::kLoopStepLive, 'R', 0x000A1008, 0x000F1F0F},
      {reg::kTimStepLive, 'R', 0x000E140C, 0x001F1F1F}, {reg::kAgcTarget, 'W', 0x640, 0xFFFF},
      {reg::kImpCfg, 'W', 0x00400000, 0xFFFF03FF},    {reg::kTimLimit, 'W', 2, 0x7},
      {reg::kMseTarget, 'W', 0xD9A, 0xFFFFFF},        {reg::kCoefAddr, 'W', 0, 0x80001FFF},
      {reg::kCoefWdata, 'W', 0, 0xFFFFFFFF},          {reg::kCoefRdata, 'R', 0, 0xFFFFFFFF},
      {reg::kCoefCmd, 'O', 0, 0x1},                   {reg::kIrqStatus, 'C', 0, 0xFFFFF},
      {reg::kIrqEnable, 'W', 0, 0xFFFFF},              {reg::kUnderrunCnt, 'C', 0, 0xFFFF},
      {reg::kLoadErrCnt, 'C', 0, 0xFFFF},             {reg::kTimSatCnt, 'C', 0, 0xFFFF},
      {0x034, 'W', 0x00000000, 0x0000033F},           {0x038, 'W', 0x000D0C06, 0x001F1F1F},
      {0x03C, 'W', 0x00050B08, 0x001F1F1F},           {0x058, 'R', 0x000D0C06, 0x001F1F1F},
      {0x05C, 'R', 0x00050B08, 0x001F1F1F},           {0x070, 'W', 0x10000040, 0xFFFFFFFF},
      {0x074, 'W', 0x01000100, 0xFFFFFFFF},           {0x078, 'W', 0x00004000, 0x000FFFFF},
      {0x07C, 'W', 0x00000C00, 0x00FFFFFF},           {0x080, 'W', 0x00004000, 0x0000FFFF},
      {0x084, 'R', 0x00000000, 0x000F1F07},           {0x088, 'C', 0, 0xFFFF},
      {0x08C, 'R', 0x00000000, 0x0000003F},           {0x090, 'W', 0x00000000, 0x07FF3FFF},
      {0x094, 'R', 0x00000000, 0x0000001F},           {0x098, 'W', 0x000011EC, 0x00071FFF},
      {0x09C, 'W', 0x20000100, 0xFFFFFFFF},           {0x0A0, 'W', 0x00400400, 0xFFFFFFFF},
      {0x0A4, 'W', 0x10000400, 0xFFFFFFFF},           {0x0A8, 'W', 0x40000800, 0xFFFFFFFF},
      {0x0AC, 'W', 0x40001000, 0xFFFFFFFF},           {0x0B0, 'W', 0x00802000, 0x00FFFFFF},
  };
  for (uint16_t addr = 0x0B4; addr <= 0x0D4; addr += 4) r.push_back({addr, 'C', 0, 0xFFFF});
  r.push_back({0x0D8, 'W', 0x01002000, 0xFFFFFFFF});
  r.push_back({0x0DC, 'W', 0x05A00360, 0x0FFF0FFF});
  r.push_back({0x0E0, 'W', 0x08000307, 0x3FFF0F07});
  r.push_back({0x0E4, 'C', 0, 0xFFFF});
  r.push_back({0x0E8, 'C', 0, 0xFFFF});
  r.push_back({0x0EC, 'R', 0, 0x000F0FFF});
  for (int p = 0; p < kPairs; ++p) {
    const uint16_t base = reg::pair_base(p);
    for (uint16_t off = 0x00; off <= 0x20; off += 4) r.push_back({static_cast<uint16_t>(base + off), 'C', 0, 0xFFFF});
    r.push_back({static_cast<uint16_t>(base + reg::kMse), 'R', 0, 0xFFFFFF});
    r.push_back({static_cast<uint16_t>(base + reg::kSnrMargin), 'R', 0xD9A, 0xFFFFFF});
    r.push_back({static_cast<uint16_t>(base + reg::kPhase), 'R', 0, 0x3FF});
    r.push_back({static_cast<uint16_t>(base + 0x30), 'C', 0, 0xFFFF});
    r.push_back({static_cast<uint16_t>(base + 0x34), 'R', 0, 0xFFFFFF});
    r.push_back({static_cast<uint16_t>(base + 0x38), 'R', 0, 0xFFFFFFFF});
  }

  // cable diagnostics, Interface Specification, section 16.3
  r.push_back({reg::kDiagCtrl, 'W', 0, 0x1F0});
  r.push_back({reg::kDiagStatus, 'R', 0, 0x131});
  r.push_back({reg::kDiagErrCnt, 'C', 0, 0xFFFF});
  for (int p = 0; p < kPairs; ++p) {
    const uint16_t base = reg::diag_result_base(p);
    r.push_back({static_cast<uint16_t>(base + reg::kDiagResult), 'R', 0, 0x00FFFF37});
    r.push_back({static_cast<uint16_t>(base + reg::kDiagDist), 'R', 0, 0xFFFF});
    r.push_back({static_cast<uint16_t>(base + reg::kDiagPeak), 'R', 0, 0xFFFFFFFF});
    r.push_back({static_cast<uint16_t>(base + reg::kDiagHyb), 'R', 0, 0xFFFFFFFF});
    r.push_back({static_cast<uint16_t>(base + reg::kDiagGa), 'R', 0, 0xFFFFFF});
  }
  for (int rate = 0; rate < 3; ++rate) {
    const reg::DiagSetting set = reg::diag_reset(rate);
    const uint16_t base = reg::diag_set_base(rate);
    r.push_back({static_cast<uint16_t>(base + reg::kDiagWindow), 'W', set.window, 0xFFFF3F3F});
    r.push_back({static_cast<uint16_t>(base + reg::kDiagScale), 'W', set.scale, 0x0007FFFF});
    for (int s = 0; s < 8; ++s)
      r.push_back({static_cast<uint16_t>(base + reg::kDiagTh0 + 4 * s), 'W', set.th[s], 0xFFFFFFFF});
  }
  return r;
}

static const RegInfo* find_register(const std::vector<RegInfo>& regs, uint16_t addr) {
  for (const RegInfo& r : regs)
    if (r.addr == (addr & 0xFFC)) return &r;
  return nullptr;
}

static void expect_error(Bench& b, bool write, uint16_t addr, uint32_t data, uint8_t strb, const std::string& what) {
  const ApbResult r = b.apb(write, addr, data, strb);
  if (!r.error) b.fail(what + ": no PSLVERR");
  if (r.data != 0) b.fail(what + ": prdata not 0 with PSLVERR");
}

// ============================================================================
// Errors
// ============================================================================

TB_TEST(adc_missing) {
  bring_up(b, k10G);
  simple_channel(b);
  b.partner.set_mode(PartnerMode::kPam2);
  b.write(reg::kIrqEnable, reg::kIrqAdcMissing);

  std::array<int, kPairs> expected{};
  std::set<int64_t> drops;
  int64_t base = b.adc_vectors;
  uint8_t mask = 0;
  b.adc_drop = [&](int64_t vector) -> uint8_t {
    if (!drops.count(vector)) return 0;
    if (b.in.mode != kOff)
      for (int p = 0; p < kPairs; ++p)
        if (mask & (1 << p)) ++expected[p];
    return mask;
  };

  // in OFF: not counted
  base = b.adc_vectors;
  mask = 0x5;
  drops = {base + 20, base + 30};
  b.run(120);
  for (int p = 0; p < kPairs; ++p) b.check(read_counter(b, reg::pair_base(p) + reg::kAdcMiss) == 0, "missing vector counted in OFF");
  b.check(b.read(reg::kIrqStatus) == 0, "interrupt status set by a missing vector in OFF");

  b.set_mode(kTrain);
  b.run(40);
  for (uint8_t m : {0x2, 0x8, 0xF, 0x1}) {
    mask = m;
    base = b.adc_vectors;
    drops = {base + 10, base + 11, base + 25};
    b.run(80);
  }
  b.run(40);
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t seen = read_counter(b, reg::pair_base(p) + reg::kAdcMiss);
    b.check(seen == static_cast<uint32_t>(expected[p]),
            "ADC_MISS_CNT pair " + std::to_string(p) + " " + std::to_string(seen) + ", expected " + std::to_string(expected[p]));
  }
  b.check((b.read(reg::kIrqStatus) & reg::kIrqAdcMissing) != 0, "ADC_MISSING status not set");
  b.check(b.out.irq, "irq_o low with ADC_MISSING enabled");
  b.write(reg::kIrqStatus, reg::kIrqAdcMissing);
  b.run(4);
  b.check(!b.out.irq, "irq_o still high after clearing ADC_MISSING");

  // counter clear needs pstrb[0]
  b.apb(true, reg::pair_base(3) + reg::kAdcMiss, 0, 0xE);
  b.check(read_counter(b, reg::pair_base(3) + reg::kAdcMiss) == static_cast<uint32_t>(expected[3]), "counter cleared without pstrb[0]");
  b.write(reg::pair_base(3) + reg::kAdcMiss, 0x1234);
  b.check(read_counter(b, reg::pair_base(3) + reg::kAdcMiss) == 0, "counter not cleared by a write");
}

TB_TEST(adc_offstrobe) {
  bring_up(b, k5G);
  simple_channel(b);
  b.write(reg::kIrqEnable, reg::kIrqAdcOffstrobe);

  std::array<int, kPairs> expected{};
  std::set<uint64_t> cycles;
  uint8_t mask = 0;
  b.adc_offstrobe = [&](uint64_t c) -> uint8_t {
    if (!cycles.count(c)) return 0;
    if (b.mode() != kOff)
      for (int p = 0; p < kPairs; ++p)
        if (mask & (1 << p)) ++expected[p];
    return mask;
  };

  mask = 0xF;
  for (int i = 0; i < 6; ++i) cycles.insert(b.cycle + 20 + 7 * i);
  b.run(100);
  for (int p = 0; p < kPairs; ++p) b.check(read_counter(b, reg::pair_base(p) + reg::kAdcOff) == 0, "off-strobe valid counted in OFF");

  b.set_mode(kQuiet);
  b.run(20);
  for (uint8_t m : {0x1, 0x6, 0xF, 0x8}) {
    mask = m;
    cycles.clear();
    for (int i = 0; i < 5; ++i) cycles.insert(b.cycle + 10 + 3 * i + (i % 2));
    b.run(60);
  }
  b.run(30);
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t seen = read_counter(b, reg::pair_base(p) + reg::kAdcOff);
    b.check(seen == static_cast<uint32_t>(expected[p]),
            "ADC_OFF_CNT pair " + std::to_string(p) + " " + std::to_string(seen) + ", expected " + std::to_string(expected[p]));
  }
  b.check((b.read(reg::kIrqStatus) & reg::kIrqAdcOffstrobe) != 0, "ADC_OFFSTROBE status not set");
  b.check(b.out.irq, "irq_o low with ADC_OFFSTROBE enabled");
}

TB_TEST(underrun) {
  bring_up(b, k10G);
  simple_channel(b);
  const auto taps = random_taps(b);
  b.load_taps(taps);
  b.load_wait();
  b.tx_live_taps = taps;
  b.tx_check = true;
  b.write(reg::kIrqEnable, reg::kIrqUnderrun);

  std::set<int64_t> vectors;
  b.underrun_at = [&](int64_t v) { return vectors.count(v) != 0; };

  auto burst = [&](int count) {
    vectors.clear();
    const int64_t base = static_cast<int64_t>(b.tx_vectors);
    for (int i = 0; i < count; ++i) vectors.insert(base + 10 + 3 * i + (i % 3 == 0 ? 1 : 0));
    b.run(40 + 4 * count);
  };

  burst(5);
  b.check(read_counter(b, reg::kUnderrunCnt) == 0, "underrun counted in OFF");
  b.check(b.underruns == 0, "testbench counted underruns in OFF");

  for (int mode : {kQuiet, kTrain, kData}) {
    b.set_mode(mode);
    b.run(8);
    burst(7);
  }
  b.run(200);
  const uint32_t seen = read_counter(b, reg::kUnderrunCnt);
  b.check(seen == b.underruns, "UNDERRUN_CNT " + std::to_string(seen) + ", expected " + std::to_string(b.underruns));
  b.check((b.read(reg::kIrqStatus) & reg::kIrqUnderrun) != 0, "UNDERRUN status not set");
  b.check(b.out.irq, "irq_o low with UNDERRUN enabled");
  b.check(b.tx_checked > 300, "transmit scoreboard saw too few vectors");
  b.figure("underruns", static_cast<double>(b.underruns), "");
}

TB_TEST(load_faults) {
  bring_up(b, k10G);
  simple_channel(b);
  b.load_valid_prob = 0.6;

  auto taps = random_taps(b);
  std::vector<LoadWord> words;
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k)
      if (!(p == 2 && k == 1) && !(p == 3 && k == 17)) words.push_back({p, k, taps[p][k], false});
  std::shuffle(words.begin(), words.end(), b.rng);

  // duplicates after their originals keep the first value
  int errors = 0;
  for (int i = 0; i < 3; ++i) {
    const LoadWord w = words[5 + 20 * i];
    words.insert(words.begin() + 6 + 20 * i + i, {w.pair, w.tap, w.coef + 77, false});
    ++errors;
  }
  words.insert(words.begin() + 3, {0, 0, 100, false});
  words.insert(words.begin() + 50, {1, 49, 100, false});
  words.insert(words.begin() + 90, {3, 63, 100, false});
  words.insert(words.begin() + 120, {2, 1, -16384, false});
  errors += 4;
  words.back().last = true;
  for (const LoadWord& w : words) b.load_push(w);
  b.load_wait(40000);
  b.run(72);

  taps[2] = {};
  taps[3] = {};
  const uint32_t status = b.read(reg::kStatus);
  b.check(((status >> 4) & 0xF) == 0x3, "STATUS set-ready bits " + std::to_string((status >> 4) & 0xF) + ", expected 3");
  const uint32_t count = read_counter(b, reg::kLoadErrCnt);
  b.check(count == static_cast<uint32_t>(errors), "LOAD_ERR_CNT " + std::to_string(count) + ", expected " + std::to_string(errors));
  b.check((b.read(reg::kIrqStatus) & reg::kIrqLoadError) != 0, "LOAD_ERROR status not set");
  b.check(!b.out.full_retrain, "full_retrain_o before DATA entry");

  // DATA entry: pairs 2 and 3 get the zero set
  b.tx_live_taps = taps;
  b.tx_check = true;
  b.set_mode(kData);
  b.run(400);
  b.check(b.out.full_retrain, "full_retrain_o low after a DATA entry with incomplete sets");
  b.check((b.read(reg::kIrqStatus) & reg::kIrqThpIncomplete) != 0, "THP_INCOMPLETE status not set");
  b.check((b.read(reg::kStatus) & 0x100) != 0, "STATUS full-retrain bit not set");

  b.set_mode(kQuiet);
  b.run(8);
  b.check(!b.out.full_retrain, "full_retrain_o still high after QUIET");

  // A complete set whose pair 3 changed less than 64 clocks before the DATA
  // entry. The duplicates at the end are dropped and change nothing.
  auto fresh = random_taps(b);
  b.load_valid_prob = 1.0;
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) b.load_push({p, k, fresh[p][k], false});
  for (int i = 0; i < 20; ++i) b.load_push({3, 1 + i, fresh[3][1 + i], i == 19});
  b.load_wait();
  b.tx_live_taps = fresh;
  b.tx_live_taps[3] = {};
  b.set_mode(kData);
  b.run(200);
  b.check(b.out.full_retrain, "DATA entry within 64 clocks of a change did not raise full_retrain_o");
  b.check(((b.read(reg::kStatus) >> 4) & 0xF) == 0xF, "complete set not ready 200 clocks after its last change");
  b.check(read_counter(b, reg::kLoadErrCnt) == static_cast<uint32_t>(errors + 20), "duplicates of the second set not counted");

  // and once more after the set is ready
  b.set_mode(kOff);
  b.run(80);
  b.tx_live_taps = fresh;
  b.set_mode(kData);
  b.run(400);
  b.check(!b.out.full_retrain, "full_retrain_o with every set ready");
  b.check(b.tx_checked > 500, "transmit scoreboard saw too few vectors");
}

TB_TEST(load_in_data) {
  bring_up(b, k10G);
  simple_channel(b);
  const auto taps = random_taps(b);
  b.load_taps(taps);
  b.load_wait();
  b.run(72);
  b.tx_live_taps = taps;
  b.tx_check = true;
  b.set_mode(kData);
  b.run_strobes(2);

  // offered in DATA: never accepted
  const auto other = random_taps(b);
  for (int k = 1; k <= kThpTaps; ++k) b.load_push({0, k, other[0][k], k == kThpTaps});
  const uint64_t accepted = b.load_accepted;
  for (int i = 0; i < 300; ++i) {
    b.step();
    b.check(!b.out.ld_ready, "ld_ready_o high in DATA");
  }
  b.check(b.load_accepted == accepted, "load word accepted in DATA");
  b.check(((b.read(reg::kStatus) >> 4) & 0xF) == 0xF, "sets changed by words offered in DATA");

  // leaving DATA lets them in as a new set holding pair 0 only
  b.set_mode(kQuiet);
  b.load_wait();
  b.run(72);
  b.check(((b.read(reg::kStatus) >> 4) & 0xF) == 0x1, "new set after DATA does not hold exactly pair 0");
}

TB_TEST(apb_unmapped) {
  bring_up(b, kApBuild ? k5G : k10G);
  const auto regs = spec_registers();

  std::vector<uint32_t> before;
  for (const RegInfo& r : regs) before.push_back(b.read(r.addr));

  int unmapped = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    const RegInfo* r = find_register(regs, static_cast<uint16_t>(addr));
    const uint16_t a = static_cast<uint16_t>(addr | (b.rng() & 3));
    if (!r) {
      expect_error(b, false, a, 0, 0, "read of unmapped " + std::to_string(addr));
      expect_error(b, true, a, static_cast<uint32_t>(b.rng()), 0xF, "write of unmapped " + std::to_string(addr));
      ++unmapped;
    } else if (r->access == 'R') {
      expect_error(b, true, a, static_cast<uint32_t>(b.rng()), 0xF, "write of read-only " + std::to_string(addr));
      expect_error(b, true, a, 0, 0x0, "write with no strobes of read-only " + std::to_string(addr));
    } else {
      const ApbResult res = b.apb(false, a, 0);
      b.check(!res.error, "read of mapped register " + std::to_string(addr) + " failed");
      if (r->access == 'O') b.check(res.data == 0, "write-only register " + std::to_string(addr) + " reads non-zero");
    }
  }

  // coefficient window with an unmapped word address
  for (uint32_t word : {0x0200u, 0x0231u, 0x0243u, 0x0251u, 0x0300u, 0x03FFu, 0x1002u, 0x1FFFu, 0x0080u, 0x0120u, 0x01E0u}) {
    if (spec_cbus_mapped(word)) continue;
    b.write(reg::kCoefAddr, word);
    expect_error(b, true, reg::kCoefWdata, 0x1234, 0xF, "COEF_WDATA with unmapped word " + std::to_string(word));
    expect_error(b, true, reg::kCoefCmd, 1, 0xF, "COEF_CMD read with unmapped word " + std::to_string(word));
  }
  b.write(reg::kCoefAddr, 0);
  b.write(reg::kCommit, 1);
  b.run(8);

  // no effect
  for (size_t i = 0; i < regs.size(); ++i) {
    const uint32_t now = b.read(regs[i].addr);
    uint32_t expect = before[i];
    if (regs[i].addr == reg::kCoefAddr) expect = 0;
    if (regs[i].addr == reg::kCoefWdata) continue;
    b.check(now == expect, "register " + std::to_string(regs[i].addr) + " changed by an erroneous access");
  }
  b.check(b.coef_read(reg::echo_word(0, 0)) == 0, "coefficient written through an unmapped access");
  b.figure("unmapped_addresses", unmapped, "");
}

// ============================================================================
// Rate changes
// ============================================================================

// Rate changes with traffic in QUIET, refused rates in between
TB_TEST(rate_change) {
  bring_up(b, kApBuild ? k5G : k10G);
  simple_channel(b);
  b.partner.set_mode(PartnerMode::kPam2);
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 5), (1u << 11) << 8);
  b.set_mode(kQuiet);
  b.run(100);

  const std::vector<int> sequence = kApBuild ? std::vector<int>{k2G5, kRateNone, k5G, k10G, k2G5, kRateNone}
                                             : std::vector<int>{k2G5, kRateNone, k5G, kRateNone, k10G, k5G};
  int current = b.rate();
  for (int rate : sequence) {
    b.write(reg::kIrqStatus, 0xFF);
    b.set_rate(rate);
    b.run(200);
    const bool refused = rate == kRateNone || (kApBuild && rate == k10G);
    if (!refused) current = rate;
    const uint32_t status = b.read(reg::kStatus);
    b.check(static_cast<int>(status & 3) == current,
            std::string("STATUS rate ") + std::to_string(status & 3) + " after asking for " + rate_name(rate));
    const bool event = (b.read(reg::kIrqStatus) & reg::kIrqRateRefused) != 0;
    b.check(event == refused, std::string("RATE_REFUSED ") + (event ? "set" : "not set") + " after asking for " + rate_name(rate));
    if (refused) {
      b.write(reg::kIrqStatus, reg::kIrqRateRefused);
      b.run(200);
      b.check((b.read(reg::kIrqStatus) & reg::kIrqRateRefused) == 0, "RATE_REFUSED fired twice for one refused value");
    }
  }
  b.figure("rates_visited", static_cast<double>(sequence.size()), "");
}

// ============================================================================
// Reset
// ============================================================================

TB_TEST(reset_midtraffic) {
  const CaseFile c = load_case(b, 30, k10G);
  bring_up(b, k10G);
  use_channel(b, c, false);
  b.coef_load_case(c, false);
  b.write(reg::kCtrl, reg::kCtrlDc);
  enter_data(b, c, true);
  b.run_strobes(2000);

  // reset with load words and traffic in flight
  const auto taps = random_taps(b);
  b.set_mode(kQuiet);
  b.run(20);
  b.load_valid_prob = 0.3;
  b.load_taps(taps);
  b.run(40);
  b.in.rst_n = false;
  const int hold = 1 + static_cast<int>(b.rng() % 4);
  for (int i = 0; i < hold; ++i) {
    b.step();
    b.check(!b.out.tx_ready && !b.out.ld_ready && !b.out.pready && !b.out.dac_valid && !b.out.rx_valid && !b.out.irq,
            "an output not at its reset value in reset");
    for (int p = 0; p < kPairs; ++p) b.check(b.out.phase[p] == 0, "phase_o not 0 in reset");
  }
  b.in.rst_n = true;
  b.set_mode(kOff);
  b.tx_check = false;
  b.load_valid_prob = 1.0;
  b.wait_out_of_reset();
  b.load_wait();

  // everything cleared
  b.check(b.read(reg::kCtrl) == 0, "CTRL not cleared");
  b.check((b.read(reg::kStatus) & 0x10F) == 0, "STATUS not cleared");
  for (int p = 0; p < kPairs; ++p) {
    b.check(b.coef_read(reg::echo_word(p, 3)) == 0, "echo tap survived reset");
    b.check(b.coef_read(reg::ffe_word(p, 6)) == 0, "FFE tap survived reset");
    b.check(b.coef_read(reg::dc_word(p)) == 0, "DC state survived reset");
  }

  // the tail of the set left after reset forms an incomplete new set
  b.run(72);
  b.check(((b.read(reg::kStatus) >> 4) & 0xF) != 0xF, "a set split by reset reads as complete");

  // link up again
  b.coef_load_case(c, false);
  enter_data(b, c, true);
  const int64_t first = b.adc_vectors;
  b.run_strobes(8000);
  const RxStats s = analyze_data(b, c, first + 100, true);
  b.figure("symbol_errors_after_reset", static_cast<double>(s.errors), "");
  b.check(s.errors == 0, std::to_string(s.errors) + " symbol errors after reset");
}

TB_TEST(reset_first_cycle) {
  b.set_mode(kOff);
  b.in.rst_n = false;
  b.run(5);

  // offers stay up through reset
  b.load_push({1, 5, 321, false});
  b.in.rst_n = true;
  const uint64_t high = b.cycle;
  b.step();
  b.check(!b.out.tx_ready && !b.out.ld_ready, "ready one cycle after reset release");
  b.check(b.load_accepted == 0, "load word taken in reset");
  b.step();
  b.check(!b.out.tx_ready && !b.out.ld_ready, "ready two cycles after reset release");

  // first cycle out of reset: APB setup, a load word and an ADC vector
  bool seen_adc = false;
  b.adc_override = [&](int pair, int64_t, int& sample) {
    sample = pair == 0 ? 100 : 0;
    seen_adc = true;
    return true;
  };
  b.in.psel = true;
  b.in.penable = false;
  b.in.pwrite = false;
  b.in.paddr = reg::kId;
  const uint64_t first = b.cycle;
  b.check(first == high + 2, "cycle bookkeeping");
  b.step();
  b.check(b.out.tx_ready, "tx_ready_o low in the first cycle out of reset");
  b.check(b.out.ld_ready, "ld_ready_o low in the first cycle out of reset");
  b.check(b.load_accepted == 1, "load word not taken in the first cycle out of reset");
  b.check(seen_adc, "no ADC vector in the first cycle out of reset");
  b.adc_override = nullptr;

  b.in.penable = true;
  b.step();
  b.check(b.out.pready, "APB access set up in the first cycle out of reset did not complete at once");
  b.check(b.out.prdata == 0x444B0100, "ID read in the first cycle out of reset");
  b.in.psel = false;
  b.in.penable = false;

  // receive output of that vector and the DAC vector of that strobe
  bool rx_first = false;
  bool dac_first = false;
  for (int i = 0; i < 30; ++i) {
    b.step();
    const uint64_t c = b.cycle - 1;
    if (b.out.rx_valid && !rx_first) {
      rx_first = true;
      b.check(c == first + 20, "first rx_valid_o at cycle offset " + std::to_string(c - first) + ", expected 20");
    }
    if (b.out.dac_valid && !dac_first) {
      dac_first = true;
      b.check(c == first + 4, "first dac_valid_o at cycle offset " + std::to_string(c - first) + ", expected 4");
    }
  }
  b.check(rx_first && dac_first, "no receive or DAC output after the first cycle out of reset");
}

TB_TEST(reset_held_apb) {
  b.set_mode(kOff);
  b.in.rst_n = false;
  b.run(4);

  // An access set up before the first cycle out of reset is not taken. The
  // specification does not say whether its access phase then completes, so
  // the outcome is compared with the model and reported, and must not write.
  b.in.rst_n = true;
  b.step();
  b.in.psel = true;
  b.in.penable = false;
  b.in.pwrite = true;
  b.in.paddr = reg::kCtrl;
  b.in.pwdata = 0xF;
  b.in.pstrb = 0xF;
  b.step();
  b.check(!b.out.pready, "pready_o high before the first cycle out of reset");
  b.in.penable = true;
  int waits = 0;
  bool completed = false;
  for (; waits < 16 && !completed; ++waits) {
    b.step();
    completed = b.out.pready;
  }
  b.in.psel = false;
  b.in.penable = false;
  b.run(2);
  b.note(completed ? "access held over reset release completed after " + std::to_string(waits) + " cycles"
                   : "access held over reset release never completed (abandoned after 16 cycles)");
  b.expect_read(reg::kCtrl, 0, "CTRL after a write set up in reset");
  b.expect_read(reg::kId, 0x444B0100, "ID after the held access");
}

// ============================================================================
// Registers
// ============================================================================

TB_TEST(reg_reset_values) {
  bring_up(b, kApBuild ? k5G : k10G);
  for (const RegInfo& r : spec_registers()) {
    char what[64];
    std::snprintf(what, sizeof what, "reset value of 0x%03X", r.addr);
    b.expect_read(r.addr, r.reset, what);
  }

  // coefficients zero, loop states at their reset values
  for (int p = 0; p < kPairs; ++p) {
    for (uint32_t w : {reg::echo_word(p, 0), reg::echo_word(p, 100), reg::next_word(p, 2, 5), reg::ffe_word(p, 6),
                       reg::thp_word(p, 1), reg::thp_word(p, 48), reg::dc_word(p), reg::blw_word(p), reg::offset_word(p)})
      b.check(b.coef_read(w) == 0, "coefficient word " + std::to_string(w) + " not zero after reset");
    b.check(b.coef_read(reg::agc_word(p)) == 0x100000, "AGC gain not 0x100000 after reset");
  }
  b.check(b.coef_read(reg::kPhaseWord) == 0 && b.coef_read(reg::kIntegWord) == 0, "timing state not zero after reset");
}

TB_TEST(apb_protocol) {
  bring_up(b, k2G5);
  const auto regs = spec_registers();
  std::map<uint16_t, uint32_t> shadow;
  for (const RegInfo& r : regs)
    if (r.access == 'W') shadow[r.addr] = r.reset;

  auto bytes = [](uint8_t strb) {
    uint32_t m = 0;
    for (int i = 0; i < 4; ++i)
      if (strb & (1 << i)) m |= 0xFFu << (8 * i);
    return m;
  };

  // random RW traffic, back to back and with idle cycles, with strobes
  const std::vector<uint16_t> rw = {reg::kCtrl, reg::kLoopStep, reg::kTimStep, reg::kAgcTarget, reg::kImpCfg,
                                    reg::kTimLimit, reg::kMseTarget, reg::kIrqEnable};
  for (int idle : {0, 2}) {
    b.apb_idle_max = idle;
    for (int i = 0; i < 300; ++i) {
      const uint16_t addr = rw[b.rng() % rw.size()];
      const RegInfo* info = find_register(regs, addr);
      if (b.rng() & 1) {
        const uint32_t data = static_cast<uint32_t>(b.rng());
        const uint8_t strb = static_cast<uint8_t>(b.rng() & 0xF);
        const ApbResult r = b.apb(true, addr, addr == reg::kCtrl ? (data & ~0x7u) : data, strb);
        b.check(!r.error && r.data == 0, "RW write returned an error or data");
        const uint32_t m = bytes(strb);
        const uint32_t value = addr == reg::kCtrl ? (data & ~0x7u) : data;
        shadow[addr] = (shadow[addr] & ~m) | (value & m);
      } else {
        const ApbResult r = b.apb(false, addr, 0);
        b.check(!r.error, "RW read returned an error");
        if ((r.data & info->fields) != (shadow[addr] & info->fields)) {
          char text[128];
          std::snprintf(text, sizeof text, "read of 0x%03X: 0x%08X, expected fields 0x%08X", addr, r.data, shadow[addr] & info->fields);
          b.fail(text);
        }
      }
    }
  }
  b.apb_idle_max = 0;

  // COMMIT and counters act only with pstrb[0]
  b.write(reg::kLoopStep, 0x00030507);
  b.apb(true, reg::kCommit, 1, 0xE);
  b.run(12);
  b.check(b.read(reg::kLoopStepLive) == 0x000A1008, "COMMIT without pstrb[0] acted");
  b.apb(true, reg::kCommit, 1, 0x1);
  b.run(12);
  b.check(b.read(reg::kLoopStepLive) == 0x00030507, "COMMIT with pstrb[0] did not act");

  // wait states: a read command and a window access behind a committed write
  int cmd_waits = 0;
  int window_waits = 0;
  for (int i = 0; i < 8; ++i) {
    b.write(reg::kCoefAddr, reg::ffe_word(i % 4, i) | reg::kCoefAutoInc);
    b.write(reg::kCoefWdata, 0x100 * (i + 1));
    b.write(reg::kCommit, 1);
    window_waits += b.apb(true, reg::kCoefWdata, 0x100 * (i + 2)).waits;
    b.write(reg::kCommit, 1);
    b.write(reg::kCoefAddr, reg::ffe_word(i % 4, i));
    const ApbResult r = b.apb(true, reg::kCoefCmd, 1);
    cmd_waits += r.waits;
    b.check(!r.error, "read command failed");
    b.check(b.read(reg::kCoefRdata) == 0x100u * (i + 1), "read back of the first committed word");
    b.write(reg::kCoefAddr, reg::ffe_word(i % 4, i + 1));
    b.apb(true, reg::kCoefCmd, 1);
    b.check(b.read(reg::kCoefRdata) == 0x100u * (i + 2), "read back of the auto-incremented word");
  }
  b.figure("coef_cmd_waits", cmd_waits, "cycles");
  b.figure("window_waits", window_waits, "cycles");
  b.check(cmd_waits >= 8, "COEF_CMD read completed without waiting for the bus");
  b.check(window_waits > 0, "window access never waited behind a committed write at 2.5G");

  // PSLVERR cases
  expect_error(b, false, 0x06C, 0, 0, "unmapped read");
  expect_error(b, true, 0x0FC, 1, 0xF, "unmapped write");
  expect_error(b, true, reg::kId, 1, 0xF, "write to ID");
  expect_error(b, true, reg::kStatus, 0, 0x0, "write to STATUS with no strobes");
  b.write(reg::kCoefAddr, 0x0260);
  expect_error(b, true, reg::kCoefWdata, 5, 0xF, "COEF_WDATA with an unmapped word address");
  expect_error(b, true, reg::kCoefCmd, 1, 0xF, "COEF_CMD with an unmapped word address");
  b.write(reg::kCoefAddr, 0);

  // mapped reads after errors still work, back to back
  b.expect_read(reg::kId, 0x444B0100, "ID");
  b.expect_read(reg::kLoopStepLive, 0x00030507, "LOOP_STEP_LIVE");
}

static void commit_rates_run(Bench& b, const std::vector<int>& rates) {
  for (int rate : rates) {
    bring_up(b, rate);
    for (int trial = 0; trial < 6; ++trial) {
      const uint32_t step = ((b.rng() % 16) << 16) | ((b.rng() % 32) << 8) | (b.rng() % 16);
      const uint32_t old = b.read(reg::kLoopStepLive);
      b.write(reg::kLoopStep, step);
      b.run(b.rng() % 4);
      b.check(b.read(reg::kLoopStepLive) == old, "live step changed without a commit");

      // two commits before the strobe act as one
      const uint32_t word = reg::ffe_word(trial % 4, 3 + trial);
      const uint32_t value = static_cast<uint32_t>(b.rng()) & 0xFFFFFFF;
      b.write(reg::kCoefAddr, word | reg::kCoefAutoInc);
      b.write(reg::kCoefWdata, value);
      b.write(reg::kCommit, 1);
      b.write(reg::kCommit, 1);
      b.run(10);
      b.check(b.read(reg::kLoopStepLive) == step, std::string("live step not committed at ") + rate_name(rate));
      const uint32_t addr = b.read(reg::kCoefAddr) & 0x1FFF;
      b.check(addr == word + 1, std::string("COEF_ADDR advanced by ") + std::to_string(addr - word) + " after two commits at " + rate_name(rate));
      b.write(reg::kCoefAddr, word);
      b.write(reg::kCoefCmd, 1);
      b.check(b.read(reg::kCoefRdata) == sign_extend32(value, 28), std::string("committed word wrong at ") + rate_name(rate));
    }
  }
}

// A window access set up from the cycle after the COMMIT access up to the
// commit strobe completes in the second cycle after that strobe, and one set
// up later does not wait.
static void commit_b2b_run(Bench& b, const std::vector<int>& rates) {
  std::set<uint64_t> strobes;
  b.hook = [&](Bench& bench) {
    if (bench.out.tx_ready) strobes.insert(bench.cycle);
  };
  for (int rate : rates) {
    bring_up(b, rate);
    b.coef_settle = false;
    for (int trial = 0; trial < 12; ++trial) {
      const uint32_t word = reg::ffe_word(trial % 4, trial);
      b.write(reg::kCoefAddr, word | reg::kCoefAutoInc);
      b.write(reg::kCoefWdata, 0x1000u + trial);
      b.run(trial % 4);
      b.write(reg::kCommit, 1);
      const uint64_t done = b.cycle - 1;
      const uint64_t setup = b.cycle;
      const ApbResult r = b.apb(true, reg::kCoefWdata, 0x2000u + trial);
      b.check(!r.error, "window write after COMMIT failed");
      const uint64_t strobe = *strobes.upper_bound(done);
      const int expected = setup <= strobe ? static_cast<int>(strobe - setup + 1) : 0;
      b.check(r.waits == expected, std::string("at ") + rate_name(rate) + " the access set up in cycle " + std::to_string(setup) +
                                       " behind the commit strobe in cycle " + std::to_string(strobe) + " waited " +
                                       std::to_string(r.waits) + " cycles, expected " + std::to_string(expected));
      b.write(reg::kCommit, 1);
      b.run(8);
      b.write(reg::kCoefAddr, word);
      b.write(reg::kCoefCmd, 1);
      b.check(b.read(reg::kCoefRdata) == 0x1000u + trial, "first committed word lost");
      b.write(reg::kCoefAddr, word + 1);
      b.write(reg::kCoefCmd, 1);
      b.check(b.read(reg::kCoefRdata) == 0x2000u + trial, "second committed word lost");
    }
  }
}

TB_TEST(commit_b2b) {
  if (kApBuild) commit_b2b_run(b, {k5G, k2G5});
  else commit_b2b_run(b, {k10G, k5G, k2G5});
}

TB_TEST(commit_rates) {
  if (kApBuild) commit_rates_run(b, {k5G, k2G5});
  else commit_rates_run(b, {k10G, k5G, k2G5});
}

TB_TEST(coef_rw) {
  bring_up(b, kApBuild ? k5G : k10G);
  std::vector<uint32_t> words;
  for (int p = 0; p < kPairs; ++p) {
    for (int k : {0, 1, 63, 127, 128, 200, 255}) words.push_back(reg::echo_word(p, k));
    for (int j = 0; j < 3; ++j)
      for (int k : {0, 7, 31, 32, 63}) words.push_back(reg::next_word(p, j, k));
    for (int k : {0, 6, 23}) words.push_back(reg::ffe_word(p, k));
    for (int k : {1, 2, 24, 47, 48}) words.push_back(reg::thp_word(p, k));
    for (uint32_t w : {reg::agc_word(p), reg::dc_word(p), reg::blw_word(p), reg::offset_word(p)}) words.push_back(w);
  }
  words.push_back(reg::kPhaseWord);
  words.push_back(reg::kIntegWord);

  std::map<uint32_t, uint32_t> expect;
  int refused = 0;
  for (uint32_t w : words) {
    const uint32_t value = static_cast<uint32_t>(b.rng());
    if (!spec_cbus_mapped(w)) {
      b.write(reg::kCoefAddr, w);
      expect_error(b, true, reg::kCoefWdata, value, 0xF, "COEF_WDATA to unmapped word " + std::to_string(w));
      ++refused;
      continue;
    }
    b.coef_write(w, value);
    const int width = cbus_width(w);
    expect[w] = ((w & 0x3FF) == 0x240 && w < 0x1000) ? (value & 0xFFFFFF) : sign_extend32(value, width);

    // precoder tap 1 is limited to [-16383, 16383] on a bus write
    if (w < 0x1000 && (w & 0x3FF) == 0x201) {
      const int32_t coef = static_cast<int32_t>(expect[w]);
      if (coef >= 16384) expect[w] = 16383;
      if (coef <= -16384) expect[w] = static_cast<uint32_t>(-16383);
    }
  }
  b.run(8);
  for (const auto& e : expect) {
    const uint32_t seen = b.coef_read(e.first);
    if (seen != e.second) {
      char text[128];
      std::snprintf(text, sizeof text, "word 0x%04X read 0x%08X, expected 0x%08X", e.first, seen, e.second);
      b.fail(text);
    }
  }

  // phase words follow PH + OF
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t sum = expect[reg::kPhaseWord] + expect[reg::offset_word(p)];
    b.check(b.out.phase[p] == ((sum >> 12) & 0x3FF), "phase_o[" + std::to_string(p) + "] is not bits 21:12 of PH + OF");
    b.check((b.read(reg::pair_base(p) + reg::kPhase) & 0x3FF) == ((sum >> 12) & 0x3FF), "PHASE register differs from PH + OF");
  }
  b.figure("words_checked", static_cast<double>(expect.size()), "");
  b.figure("words_refused", refused, "");
}

TB_TEST(coef_update_collision) {
  bring_up(b, k10G);
  b.afe_enabled = false;
  b.adc_override = [](int, int64_t, int& sample) {
    sample = 0;
    return true;
  };
  b.write(reg::kLoopStep, 0x000A0808);
  b.write(reg::kCommit, 1);
  b.write(reg::kCtrl, reg::kCtrlDc | reg::kCtrlAgc);
  b.run(20);

  // DC: with zero input each vector takes DA - 2 * (DA >>> 8)
  for (int trial = 0; trial < 8; ++trial) {
    const int32_t start = (trial % 2 ? -1 : 1) * static_cast<int32_t>(0x40000 + (b.rng() % 0x3C0000));
    b.coef_write(reg::dc_word(trial % 4), static_cast<uint32_t>(start) & 0xFFFFFF);
    const int32_t seen = static_cast<int32_t>(sign_extend32(b.coef_read(reg::dc_word(trial % 4)), 24));
    int64_t d = start;
    bool found = false;
    for (int k = 0; k < 64 && !found; ++k) {
      if (d == seen) found = true;
      d = d - 2 * (d >> 8);
    }
    b.check(found, "DC state " + std::to_string(seen) + " does not follow the written value " + std::to_string(start));
  }

  // AGC: with zero input the gain rises by (2 * AGC_TARGET) >>> AGC_SHIFT each vector
  for (int trial = 0; trial < 4; ++trial) {
    const uint32_t start = 0x080000 + (b.rng() % 0x100000);
    b.coef_write(reg::agc_word(trial), start);
    const uint32_t seen = b.coef_read(reg::agc_word(trial));
    const uint32_t rise = (2 * 0x640) >> 8;
    b.check(seen >= start && (seen - start) % rise == 0 && (seen - start) / rise < 64,
            "AGC gain " + std::to_string(seen) + " does not follow the written value " + std::to_string(start));
  }
}

// ============================================================================
// Interrupt clears with byte strobes
// ============================================================================

// ADC_MISSING from three strobes with every pair invalid, then ACK_IGNORED
// from one acknowledge without a request
static void raise_missing_and_ack(Bench& b) {
  const int64_t first = b.adc_vectors;
  b.adc_drop = [first](int64_t vector) -> uint8_t { return vector >= first && vector < first + 3 ? 0xF : 0; };
  b.run_strobes(3);
  b.adc_drop = nullptr;

  b.check(!b.out.fr_req, "fr_req_o high before the ignored acknowledge");
  b.in.fr_ack = true;
  b.step();
  b.in.fr_ack = false;
  b.run(30);
}

// Only the bytes with a set strobe are cleared, and only in the IRQ field.
static uint32_t irq_after_clear(uint32_t status, uint32_t wdata, uint8_t strb) {
  uint32_t bytes = 0;
  for (int i = 0; i < 4; ++i)
    if (strb & (1 << i)) bytes |= 0xFFu << (8 * i);
  return status & ~(wdata & bytes & reg::kIrqAll);
}

static void expect_irq(Bench& b, uint32_t expected, uint32_t enabled, const std::string& what) {
  b.expect_read(reg::kIrqStatus, expected, what);
  b.check(b.out.irq == ((expected & enabled) != 0), what + ": irq_o " + std::to_string(b.out.irq));
}

static uint32_t clear_with_strobes(Bench& b, uint32_t status, uint8_t strb) {
  const ApbResult r = b.apb(true, reg::kIrqStatus, reg::kIrqAll, strb);
  b.check(!r.error, "IRQ_STATUS write with strobes " + std::to_string(strb) + " returned PSLVERR");
  return irq_after_clear(status, reg::kIrqAll, strb);
}

TB_TEST(irq_clear_strobe) {
  const uint32_t both = reg::kIrqAdcMissing | reg::kIrqAckIgnored;
  uint32_t enabled = reg::kIrqAll;
  bring_up(b, kApBuild ? k5G : k10G);
  b.write(reg::kIrqEnable, enabled);
  b.set_mode(kTrain);
  b.run_strobes(4);

  // byte 0 alone, then byte 2 alone
  raise_missing_and_ack(b);
  uint32_t expected = both;
  expect_irq(b, expected, enabled, "IRQ_STATUS after a missing vector and an ignored acknowledge");
  expected = clear_with_strobes(b, expected, 0x1);
  expect_irq(b, expected, enabled, "IRQ_STATUS after a write of ones with strobes 0x1");

  raise_missing_and_ack(b);
  expected = both;
  expect_irq(b, expected, enabled, "IRQ_STATUS with both bits raised again");
  expected = clear_with_strobes(b, expected, 0x4);
  expect_irq(b, expected, enabled, "IRQ_STATUS after a write of ones with strobes 0x4");

  // every strobe value
  for (uint8_t strb = 0; strb < 16; ++strb) {
    raise_missing_and_ack(b);
    expected |= both;
    expect_irq(b, expected, enabled, "IRQ_STATUS before the write with strobes " + std::to_string(strb));
    expected = clear_with_strobes(b, expected, strb);
    expect_irq(b, expected, enabled, "IRQ_STATUS after a write of ones with strobes " + std::to_string(strb));
  }

  // An acknowledge in the setup cycle is reported in the access cycle of a
  // clear of byte 2, and the event wins. irq_o follows ACK_IGNORED alone
  // here, so a clear that took effect for one cycle would show on it.
  raise_missing_and_ack(b);
  expected |= both;
  enabled = reg::kIrqAckIgnored;
  b.write(reg::kIrqEnable, enabled);
  b.write_with_ack(reg::kIrqStatus, reg::kIrqAll, 0x4);
  for (int i = 1; i <= 3; ++i) {
    b.step();
    b.check(b.out.irq, "irq_o low " + std::to_string(i) + " cycles after a clear of byte 2 in the cycle of an ignored acknowledge");
  }
  expect_irq(b, expected, enabled, "IRQ_STATUS after a clear of byte 2 in the cycle of an ignored acknowledge");
  expected = clear_with_strobes(b, expected, 0x4);
  expect_irq(b, expected, enabled, "IRQ_STATUS after a clear of byte 2 with no event");
}

// ============================================================================
// Register header
// ============================================================================

}  // namespace tb
