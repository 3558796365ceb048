// ============================================================================
// tb_tests_diag_ctrl.cpp : cable diagnostics, aborts, starts and collisions
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tb_regmap.h"
#include "tb_super.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kEchoTaps = kApBuild ? 128 : 256;
constexpr int kNextTaps = kApBuild ? 32 : 64;
constexpr int kSnapWords = 4 * (kEchoTaps + 3 * kNextTaps + 28) + 1;
constexpr int kPairWords = kEchoTaps + 3 * kNextTaps + 28;
constexpr uint32_t kGaReset = 0x100000;

// A scan that ends or is aborted in c reports diag_done in c + 1, IRQ_STATUS
// shows it from c + 2 and irq_o follows the status one cycle later.
constexpr uint64_t kEndToIrq = 3;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

// ============================================================================
// Expected results
// ============================================================================

struct DiagExpect {
  uint32_t result = 0;
  uint32_t dist = 0;
  uint32_t peak = 0;
  uint32_t hyb = 0;
  uint32_t ga = 0;
};

using EchoVector = std::vector<int32_t>;   // filter bits Fe[k] of one pair
using EchoSet = std::array<EchoVector, kPairs>;

const DiagExpect kAborted = {reg::kClassAborted, 0, 0, 0, 0};

// Interface Specification, section 16.2, on the whole tap vector
DiagExpect expected_result(const EchoVector& fe, uint32_t ga, const reg::DiagSetting& set, bool polarity) {
  const int hyb_first = static_cast<int>(set.window & 0x3F);
  const int hyb_last = std::max(hyb_first, static_cast<int>((set.window >> 8) & 0x3F));
  const int skip = static_cast<int>((set.window >> 16) & 0xFF);
  const int cal = static_cast<int8_t>(static_cast<uint8_t>(set.window >> 24));
  const int shift = static_cast<int>((set.scale >> 16) & 7);
  const int64_t gain = (ga >> 8) & 0xFFFF;
  const int taps = static_cast<int>(fe.size());

  int hyb = hyb_first;
  for (int k = hyb_first + 1; k <= hyb_last; ++k)
    if (std::abs(fe[k]) > std::abs(fe[hyb])) hyb = k;
  const int origin = hyb + cal;
  const int first = std::max(0, origin + skip);
  auto seg = [&](int k) { return std::min(7, (k - origin) >> shift); };
  auto mismatch = [&](int k) { return (static_cast<int64_t>(set.th[seg(k)] & 0xFFFF) * gain + 2048) >> 12; };
  auto fault = [&](int k) { return (static_cast<int64_t>(set.th[seg(k)] >> 16) * gain + 2048) >> 12; };

  DiagExpect e;
  e.ga = ga;
  e.hyb = static_cast<uint32_t>(fe[hyb]);
  int begin = first;
  while (begin < taps && std::abs(fe[begin]) <= mismatch(begin)) ++begin;
  if (begin >= taps) {
    e.result = reg::kClassClear | (static_cast<uint32_t>(hyb) << 16);
    return e;
  }
  int end = begin;
  while (end + 1 < taps && std::abs(fe[end + 1]) > mismatch(end + 1)) ++end;
  int peak = begin;
  for (int k = begin + 1; k <= end; ++k)
    if (std::abs(fe[k]) > std::abs(fe[peak])) peak = k;

  const bool neg = (fe[peak] < 0) != polarity;
  const bool big = std::abs(fe[peak]) > fault(peak);
  const int cls = big ? (neg ? reg::kClassShort : reg::kClassOpen) : (neg ? reg::kClassLow : reg::kClassHigh);
  e.result = static_cast<uint32_t>(cls) | (end == taps - 1 ? 0x10u : 0u) | (begin == first ? 0x20u : 0u) |
             (static_cast<uint32_t>(peak) << 8) | (static_cast<uint32_t>(hyb) << 16);
  const int64_t dist = (static_cast<int64_t>(peak - origin) * (set.scale & 0xFFFF) + 128) >> 8;
  e.dist = static_cast<uint32_t>(std::min<int64_t>(dist, 65535));
  e.peak = static_cast<uint32_t>(fe[peak]);
  return e;
}

// ============================================================================
// Cycles of a scan
// ============================================================================

// One pair on a bus free for the diagnostic, counted from the start cycle u
// (Interface Specification, sections 14.1 and 16.4). A read presented in c
// is taken in c and answered in c + 5. The GA read is presented in u + 1 and
// the window reads after it, one per cycle.
struct ScanCycles {
  int first;         // first scanned tap f
  uint64_t scan;     // b - u
  uint64_t result;   // e - u
};

ScanCycles one_pair_cycles(const reg::DiagSetting& set, int hyb) {
  const int hyb_first = static_cast<int>(set.window & 0x3F);
  const int hyb_last = std::max(hyb_first, static_cast<int>((set.window >> 8) & 0x3F));
  const int skip = static_cast<int>((set.window >> 16) & 0xFF);
  const int cal = static_cast<int8_t>(static_cast<uint8_t>(set.window >> 24));
  const uint64_t ga_answer = 1 + 5;
  const uint64_t window_answer = 1 + static_cast<uint64_t>(hyb_last - hyb_first + 1) + 5;
  ScanCycles c;
  c.first = std::max(0, hyb + cal + skip);
  c.scan = std::max(window_answer + 3, ga_answer + 17);
  c.result = c.first > kEchoTaps - 1 ? c.scan : c.scan + static_cast<uint64_t>(kEchoTaps - 1 - c.first) + 5 + 4;
  return c;
}

// ============================================================================
// Bench helpers
// ============================================================================

// irq_o edges with DIAG_DONE the only enabled bit
class DiagWatch {
 public:
  explicit DiagWatch(Bench& bench) : b(bench) {
    base_ = b.hook;
    b.hook = [this](Bench& x) {
      if (base_) base_(x);
      if (x.out.irq && !level_) rises.push_back(x.cycle);
      level_ = x.out.irq;
      if (at) at(x);
    };
  }
  ~DiagWatch() { b.hook = base_; }

  Bench& b;
  std::vector<uint64_t> rises;
  std::function<void(Bench&)> at;   // extra per-cycle action

  void enable() {
    b.write(reg::kIrqStatus, reg::kIrqAll);
    b.write(reg::kIrqEnable, reg::kIrqDiagDone);
  }

  // clears DIAG_DONE and forgets the edges seen so far
  void clear() {
    b.write(reg::kIrqStatus, reg::kIrqDiagDone);
    b.run(2);
    rises.clear();
  }

 private:
  std::function<void(Bench&)> base_;
  bool level_ = false;
};

int diag_rate_set(Bench& b) { return b.rate() == k10G ? 0 : (b.rate() == k5G ? 1 : 2); }

// Writes DIAG_CTRL with START; returns the start cycle u = a + 1.
uint64_t start_scan(Bench& b, uint32_t pairs, bool polarity = false) {
  b.write(reg::kDiagCtrl, reg::kDiagStart | reg::diag_pairs(pairs) | (polarity ? reg::kDiagPolarity : 0u));
  return b.cycle;
}

// The read set up in the start cycle still shows BUSY clear, so the poll
// begins one cycle later. Two more cycles let DIAG_DONE reach irq_o.
uint32_t wait_idle(Bench& b, uint64_t limit, const std::string& what) {
  b.step();
  const uint64_t end = b.cycle + limit;
  for (;;) {
    const uint32_t status = b.read(reg::kDiagStatus);
    if (!(status & reg::kDiagBusy)) {
      b.run(2);
      return status;
    }
    if (b.cycle > end) b.fail(what + ": BUSY still set " + std::to_string(limit) + " cycles on");
  }
}

void wait_pair(Bench& b, int pair, uint64_t limit, const std::string& what) {
  const uint64_t end = b.cycle + limit;
  for (;;) {
    const uint32_t status = b.read(reg::kDiagStatus);
    if ((status & reg::kDiagBusy) && reg::diag_status_pair(status) == pair) return;
    if (b.cycle > end) b.fail(what + ": pair " + std::to_string(pair) + " never in scan, DIAG_STATUS " + hex(status));
  }
}

void expect_result(Bench& b, int pair, const DiagExpect& e, const std::string& what) {
  const uint16_t base = reg::diag_result_base(pair);
  const uint16_t offsets[5] = {reg::kDiagResult, reg::kDiagDist, reg::kDiagPeak, reg::kDiagHyb, reg::kDiagGa};
  const uint32_t values[5] = {e.result, e.dist, e.peak, e.hyb, e.ga};
  const char* names[5] = {"DIAG_RESULT", "DIAG_DIST", "DIAG_PEAK", "DIAG_HYB", "DIAG_GA"};
  for (int i = 0; i < 5; ++i) {
    const uint32_t seen = b.read(static_cast<uint16_t>(base + offsets[i]));
    if (seen != values[i])
      b.fail(what + ": pair " + std::to_string(pair) + " " + names[i] + " " + hex(seen) + ", expected " + hex(values[i]));
  }
}

void expect_status(Bench& b, uint32_t expected, const std::string& what) {
  const uint32_t seen = b.read(reg::kDiagStatus);
  if (seen != expected) b.fail(what + ": DIAG_STATUS " + hex(seen) + ", expected " + hex(expected));
}

void expect_done_at(Bench& b, const DiagWatch& w, uint64_t cycle, const std::string& what) {
  while (b.cycle <= cycle + 1) b.step();
  if (w.rises.size() != 1)
    b.fail(what + ": irq_o rose " + std::to_string(w.rises.size()) + " times, expected once, in cycle " + std::to_string(cycle));
  if (w.rises[0] != cycle)
    b.fail(what + ": irq_o rose in cycle " + std::to_string(w.rises[0]) + ", expected " + std::to_string(cycle));
}

void run_until(Bench& b, uint64_t cycle) {
  if (b.cycle > cycle) b.fail("cycle " + std::to_string(cycle) + " already passed, bench at " + std::to_string(b.cycle));
  while (b.cycle < cycle) b.step();
}

// ============================================================================
// Tap sets
// ============================================================================

// A hybrid response around tap 8, inside the reset window of every rate,
// and per pair one reflection of another class: open, short, high and low
// impedance at the reset thresholds and unit gain.
EchoSet fault_taps(Bench& b) {
  static const int32_t kPeak[kPairs] = {40000, -40000, 5000, -5000};
  EchoSet set;
  for (int p = 0; p < kPairs; ++p) {
    EchoVector& fe = set[p];
    fe.assign(kEchoTaps, 0);
    fe[7] = 12000;
    fe[8] = 50000 - 3000 * p;
    fe[9] = -21000;
    fe[10] = 6000;
    const int at = 30 + 9 * p + static_cast<int>(b.rng() % 5);
    fe[at - 1] = kPeak[p] / 5;
    fe[at] = kPeak[p];
    fe[at + 1] = kPeak[p] / 2;
  }
  return set;
}

void load_taps(Bench& b, int pair, const EchoVector& fe, const EchoVector* before = nullptr) {
  for (int k = 0; k < static_cast<int>(fe.size()); ++k) {
    const int32_t old = before ? (*before)[k] : 0;
    if (fe[k] != old) b.coef_write(reg::echo_word(pair, k), (static_cast<uint32_t>(fe[k]) << 8) | (b.rng() & 0xFF));
  }
}

void load_taps(Bench& b, const EchoSet& set) {
  for (int p = 0; p < kPairs; ++p) load_taps(b, p, set[p]);
}

DiagExpect expected_now(Bench& b, const EchoSet& set, int pair, bool polarity = false, uint32_t ga = kGaReset) {
  return expected_result(set[pair], ga, reg::diag_reset(diag_rate_set(b)), polarity);
}

// ============================================================================
// Linked DATA with the recovery enabled
// ============================================================================

// 30 m case at one strobe per clock, every loop and adaptation off, short
// recovery counts as in the recovery tests. Returns the filter bits of the
// loaded echo taps.
EchoSet rec_link(Bench& b, CaseFile& c, std::array<uint32_t, kPairs>& ga) {
  const int rate = single_clock_rate();
  c = load_case(b, 30, rate);
  bring_up(b, rate);
  use_channel(b, c, false);
  b.coef_load_case(c, kApBuild);
  enter_data(b, c, true);
  b.run_strobes(3 * 2048 / kLanes);
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t mse = b.read(reg::pair_base(p) + reg::kMse) & 0xFFFFFF;
    if (mse < 2 || mse > reg::kMseCeilMax / 4)
      b.fail("pair " + std::to_string(p) + " MSE " + std::to_string(mse) + " on the 30 m link, the scenario needs 2 to " +
             std::to_string(reg::kMseCeilMax / 4));
  }

  b.write(reg::kRecCeil, reg::kMseCeilMax);
  b.write(reg::kRecDiv, (8u << 16) | 8u);
  b.write(reg::kRecSat, (64u << 16) | 1024u);
  b.write(reg::kRecSnap, (16u << 16) | 8u);
  b.write(reg::kRecVerify, (16u << 16) | 64u);
  b.write(reg::kRecRetrain, (32u << 16) | 256u);
  b.write(reg::kRecLimit, (255u << 16) | 8192u);

  EchoSet set;
  for (int p = 0; p < kPairs; ++p) {
    set[p].assign(kEchoTaps, 0);
    for (int k = 0; k < kEchoTaps; ++k) {
      const auto it = c.coef.find(reg::echo_word(p, k));
      if (it != c.coef.end()) set[p][k] = static_cast<int32_t>(static_cast<int64_t>(static_cast<uint64_t>(it->second) << 38) >> 46);
    }
    const auto it = c.coef.find(reg::agc_word(p));
    ga[p] = it != c.coef.end() && it->second != 0 ? static_cast<uint32_t>(it->second) & 0xFFFFFF : kGaReset;
  }
  return set;
}

void rec_enable(Bench& b) {
  b.write(reg::kAdaptCtrl, reg::kRecEn);
  for (int i = 0; i < 64 && reg::rec_state(b.read(reg::kRecStatus)) != reg::kStateWatch; ++i) continue;
  b.check(reg::rec_state(b.read(reg::kRecStatus)) == reg::kStateWatch, "WATCH not entered with REC_EN set in DATA");
}

bool bank_valid(uint32_t status) {
  return reg::bank_state(status, 0) == reg::kBankValid || reg::bank_state(status, 1) == reg::kBankValid;
}

void wait_valid_bank(Bench& b) {
  const uint64_t end = b.cycle + 4104 + 8 + kSnapWords + 2048;
  while (!bank_valid(b.read(reg::kCkptStatus)))
    if (b.cycle > end) b.fail("no VALID bank before the divergence");
}

// OF[p] moved by one phase code after the promotion; returns the phase code
// the rollback restores
uint16_t move_offset(Bench& b, int pair) {
  const uint32_t offset = b.coef_read(reg::offset_word(pair));
  b.coef_write(reg::offset_word(pair), offset + 4096u);
  const uint32_t common = b.coef_read(reg::kPhaseWord);
  return static_cast<uint16_t>(((offset + common) >> 12) & 0x3FF);
}

// MSE_CEIL below every pair's MSE from the returned cycle on; one strobe per
// clock, so the divergence is declared DIV_COUNT - 1 cycles later and the
// rb_start of the ROLLBACK entry goes out DIV_COUNT cycles later
uint64_t ceiling_low(Bench& b) {
  b.write(reg::kRecCeil, 1);
  return b.cycle;
}

}  // namespace

// ============================================================================
// Abort by a rate change, start in a flush cycle
// ============================================================================

// A refused rate (code 3) flushes nothing and leaves the scan running. A rate
// change sampled in strobe x flushes in c = x + 1: pairs 0 and 1 keep their
// results, 2 and 3 read aborted, and diag_done in c + 1 shows on irq_o from
// c + 3. The next scan uses the 2.5G set. A start whose cycle is the flush
// cycle of the change back aborts every selected pair at once.
static void abort_rate(Bench& b) {
  const int fast = single_clock_rate();
  bring_up(b, fast);
  DiagWatch w(b);
  w.enable();
  const EchoSet taps = fault_taps(b);
  load_taps(b, taps);

  // refused rate in mid-scan
  start_scan(b, 0xF);
  wait_pair(b, 1, 2000, "scan before a refused rate");
  b.set_rate(kRateNone);
  b.run(6);
  b.set_rate(fast);
  const uint32_t refused = wait_idle(b, 4000, "scan with a refused rate");
  b.check(!(refused & reg::kDiagAborted), "a refused rate aborted the scan");
  b.check((b.read(reg::kIrqStatus) & reg::kIrqRateRefused) != 0, "rate code 3 not refused");
  for (int p = 0; p < kPairs; ++p) expect_result(b, p, expected_now(b, taps, p), "refused rate");
  w.clear();

  // rate change in mid-scan
  start_scan(b, 0xF);
  wait_pair(b, 2, 2000, "scan before the rate change");
  uint64_t flush = 0;
  w.at = [&](Bench& x) {
    if (flush == 0) {
      x.set_rate(k2G5);
      flush = x.cycle + 1;
    }
  };
  b.step();
  w.at = nullptr;
  expect_done_at(b, w, flush + kEndToIrq, "abort by a rate change");
  b.check(b.rate() == k2G5, "rate change not taken");
  expect_status(b, reg::kDiagAborted, "abort by a rate change");
  for (int p = 0; p < 2; ++p) expect_result(b, p, expected_result(taps[p], kGaReset, reg::diag_reset(fast == k10G ? 0 : 1), false),
                                            "pair finished before the rate change");
  for (int p = 2; p < kPairs; ++p) expect_result(b, p, kAborted, "pair cut by the rate change");
  b.check(read_counter(b, reg::kDiagErrCnt) == 0, "DIAG_ERR_CNT counted an abort");
  w.clear();

  // a whole scan at 2.5G with its own set
  start_scan(b, 0xF, true);
  const uint32_t slow = wait_idle(b, 4000, "scan at 2.5G");
  b.check(slow == 0, "scan at 2.5G ended with DIAG_STATUS " + hex(slow));
  for (int p = 0; p < kPairs; ++p) expect_result(b, p, expected_now(b, taps, p, true), "scan at 2.5G");
  w.clear();

  // start in the flush cycle: the rate is sampled in the access cycle
  const int period = strobe_period(k2G5);
  uint64_t strobe = 0;
  w.at = [&](Bench& x) {
    if (x.out.tx_ready) strobe = x.cycle;
  };
  b.run(8);
  const uint64_t access = strobe + 2 * static_cast<uint64_t>(period);
  run_until(b, access - 1);
  b.set_rate(fast);
  const uint64_t start = start_scan(b, 0x6);
  w.at = nullptr;
  b.check(start == access + 1, "start cycle not the flush cycle");
  b.check(b.rate() == fast, "rate change back not taken");
  expect_done_at(b, w, start + kEndToIrq, "start in the flush cycle");
  expect_status(b, reg::kDiagAborted, "start in the flush cycle");
  expect_result(b, 1, kAborted, "start in the flush cycle");
  expect_result(b, 2, kAborted, "start in the flush cycle");
  expect_result(b, 0, expected_result(taps[0], kGaReset, reg::diag_reset(2), true), "pair not selected");
  b.figure("abort_to_irq", static_cast<double>(w.rises[0] - start), "cycles");
}

TB_TEST(diag_abort_rate) { abort_rate(b); }
TB_TEST(diag_abort_rate_ap) { abort_rate(b); }

// ============================================================================
// Flush at the end of a scan
// ============================================================================

// Every flush here comes from a change away from the one-strobe-per-clock
// rate, so a rate set in cycle x flushes in x + 1. A one-pair scan of pair 3
// started in u has its result cycle e = u + L. diag_done and diag_error are
// reported in a flush cycle too, which a clear of DIAG_DONE with its access
// cycle in e + 2 shows: the clear wins unless an event falls in e + 2.
static void flush_end(Bench& b) {
  const int fast = single_clock_rate();
  const int slow = kApBuild ? k2G5 : k5G;
  const reg::DiagSetting fast_set = reg::diag_reset(kApBuild ? 1 : 0);
  bring_up(b, fast);
  DiagWatch w(b);
  w.enable();
  const EchoSet taps = fault_taps(b);
  load_taps(b, taps);
  const uint64_t length = one_pair_cycles(fast_set, 8).result;
  auto finished = [&](int p) { return expected_result(taps[p], kGaReset, fast_set, false); };
  auto flush_in = [&](uint64_t cycle) {
    w.at = [slow, cycle](Bench& x) {
      if (x.cycle + 1 == cycle) x.set_rate(slow);
    };
  };
  auto back_to_fast = [&](const std::string& what) {
    w.at = nullptr;
    b.check(b.rate() == slow, what + ": rate change not taken");
    w.clear();
    change_rate(b, fast);
    w.clear();
  };

  // flush in the last result cycle: the scan finishes normally
  uint64_t u = b.cycle + 2;
  flush_in(u + length);
  b.check(start_scan(b, 0x8) == u, "APB write timing");
  expect_done_at(b, w, u + length + kEndToIrq, "flush in the last result cycle");
  expect_status(b, 0, "flush in the last result cycle");
  expect_result(b, 3, finished(3), "flush in the last result cycle");
  back_to_fast("flush in the last result cycle");

  // flush in the result cycle of pair 2: its result kept, pair 3 aborted
  u = b.cycle + 2;
  flush_in(u + length);
  b.check(start_scan(b, 0xC) == u, "APB write timing");
  expect_done_at(b, w, u + length + kEndToIrq, "flush in the result cycle of pair 2");
  expect_status(b, reg::kDiagAborted, "flush in the result cycle of pair 2");
  expect_result(b, 2, finished(2), "flush in the result cycle of pair 2");
  expect_result(b, 3, kAborted, "flush in the result cycle of pair 2");
  back_to_fast("flush in the result cycle of pair 2");

  // flush in e + 1: diag_done falls in the flush cycle, and the clear in
  // e + 2 takes DIAG_DONE away again
  u = b.cycle + 2;
  flush_in(u + length + 1);
  b.check(start_scan(b, 0x8) == u, "APB write timing");
  run_until(b, u + length + 1);
  b.write(reg::kIrqStatus, reg::kIrqDiagDone);
  expect_done_at(b, w, u + length + kEndToIrq, "diag_done in the flush cycle");
  b.check(!(b.read(reg::kIrqStatus) & reg::kIrqDiagDone), "DIAG_DONE set after its clear in e + 2 with no event there");
  expect_status(b, 0, "diag_done in the flush cycle");
  expect_result(b, 3, finished(3), "diag_done in the flush cycle");
  back_to_fast("diag_done in the flush cycle");

  // start in the flush cycle e + 1 after the end: taken and aborted at once,
  // and its diag_done in e + 2 outlasts the clear there
  u = b.cycle + 2;
  flush_in(u + length + 1);
  b.check(start_scan(b, 0x8) == u, "APB write timing");
  run_until(b, u + length - 1);
  b.check(start_scan(b, 0x6, true) == u + length + 1, "start cycle not the flush cycle after the end");
  b.write(reg::kIrqStatus, reg::kIrqDiagDone);
  expect_done_at(b, w, u + length + kEndToIrq, "start in the flush cycle after the end");
  b.check((b.read(reg::kIrqStatus) & reg::kIrqDiagDone) != 0, "no diag_done in e + 2 for the start in the flush cycle");
  expect_status(b, reg::kDiagAborted, "start in the flush cycle after the end");
  expect_result(b, 3, finished(3), "start in the flush cycle after the end");
  expect_result(b, 1, kAborted, "start in the flush cycle after the end");
  expect_result(b, 2, kAborted, "start in the flush cycle after the end");
  b.check(read_counter(b, reg::kDiagErrCnt) == 0, "DIAG_ERR_CNT counted a start in the flush cycle after the end");
  back_to_fast("start in the flush cycle after the end");

  // start while busy in f - 1, whose diag_error falls in the flush cycle f,
  // and in f itself: counted once either way, and the scan aborted in f
  for (int offset : {1, 0}) {
    const std::string what = offset ? "diag_error in the flush cycle" : "start while busy in the flush cycle";
    start_scan(b, 0xF);
    wait_pair(b, 1, 2000, what);
    const uint64_t busy_start = b.cycle + 2;
    flush_in(busy_start + static_cast<uint64_t>(offset));
    b.check(start_scan(b, 0x1) == busy_start, "APB write timing");
    expect_done_at(b, w, busy_start + static_cast<uint64_t>(offset) + kEndToIrq, what);
    expect_status(b, reg::kDiagAborted, what);
    expect_result(b, 0, finished(0), what);
    for (int p = 1; p < kPairs; ++p) expect_result(b, p, kAborted, what);
    b.check(read_counter(b, reg::kDiagErrCnt) == 1, what + ": start while busy not counted once");
    b.write(reg::kDiagErrCnt, 0);
    back_to_fast(what);
  }
}

TB_TEST(diag_flush_end) { flush_end(b); }
TB_TEST(diag_flush_end_ap) { flush_end(b); }

// ============================================================================
// Abort by a mode change, start in its cycle, abort in a result cycle
// ============================================================================

// One strobe per clock, so a mode sampled in strobe x is current from
// c = x + 1, the abort cycle.
static void abort_mode(Bench& b) {
  bring_up(b, single_clock_rate());
  DiagWatch w(b);
  w.enable();
  const EchoSet taps = fault_taps(b);
  load_taps(b, taps);

  // mode change in mid-scan
  start_scan(b, 0xF);
  wait_pair(b, 2, 2000, "scan before QUIET");
  uint64_t abort = 0;
  w.at = [&](Bench& x) {
    if (abort == 0) {
      x.set_mode(kQuiet);
      abort = x.cycle + 1;
    }
  };
  b.step();
  w.at = nullptr;
  expect_done_at(b, w, abort + kEndToIrq, "abort by a mode change");
  expect_status(b, reg::kDiagAborted, "abort by a mode change");
  for (int p = 0; p < 2; ++p) expect_result(b, p, expected_now(b, taps, p), "pair finished before QUIET");
  for (int p = 2; p < kPairs; ++p) expect_result(b, p, kAborted, "pair cut by QUIET");
  w.clear();

  // the same mode sampled again is no change; the length of a one-pair scan
  const uint64_t one = start_scan(b, 0x8);
  const uint32_t same = wait_idle(b, 2000, "scan in QUIET");
  b.check(same == 0, "scan in QUIET ended with DIAG_STATUS " + hex(same));
  expect_result(b, 3, expected_now(b, taps, 3), "scan in QUIET");
  b.check(w.rises.size() == 1, "no DIAG_DONE after a scan in QUIET");
  const uint64_t length = w.rises[0] - kEndToIrq - one;
  b.figure("one_pair_scan", static_cast<double>(length), "cycles");
  const uint64_t stated = one_pair_cycles(reg::diag_reset(diag_rate_set(b)), 8).result;
  b.check(length == stated, "one-pair scan ended in u + " + std::to_string(length) + ", expected u + " + std::to_string(stated));
  w.clear();

  // start in the abort cycle, BUSY clear
  uint64_t access = b.cycle + 1;
  w.at = [&](Bench& x) {
    if (x.cycle == access) x.set_mode(kTrain);
  };
  const uint64_t start = start_scan(b, 0xA);
  w.at = nullptr;
  b.check(start == access + 1, "APB write timing");
  expect_done_at(b, w, start + kEndToIrq, "start in the abort cycle");
  expect_status(b, reg::kDiagAborted, "start in the abort cycle");
  expect_result(b, 1, kAborted, "start in the abort cycle");
  expect_result(b, 3, kAborted, "start in the abort cycle");
  expect_result(b, 0, expected_now(b, taps, 0), "pair not selected");
  expect_result(b, 2, kAborted, "pair not selected");
  b.check(read_counter(b, reg::kDiagErrCnt) == 0, "DIAG_ERR_CNT counted a start in an abort cycle");
  w.clear();

  // start in the abort cycle, BUSY set: an error, and the scan aborted
  start_scan(b, 0xF);
  wait_pair(b, 1, 2000, "scan before the second start");
  access = b.cycle + 1;
  w.at = [&](Bench& x) {
    if (x.cycle == access) x.set_mode(kQuiet);
  };
  const uint64_t busy_start = start_scan(b, 0x1, true);
  w.at = nullptr;
  expect_done_at(b, w, busy_start + kEndToIrq, "start while busy in the abort cycle");
  expect_status(b, reg::kDiagAborted, "start while busy in the abort cycle");
  expect_result(b, 0, expected_now(b, taps, 0), "pair finished before the second start");
  for (int p = 1; p < kPairs; ++p) expect_result(b, p, kAborted, "start while busy in the abort cycle");
  b.check(read_counter(b, reg::kDiagErrCnt) == 1, "start while busy in the abort cycle not counted once");
  b.write(reg::kDiagErrCnt, 0);
  w.clear();

  // Every pair has its hybrid peak at tap 8, so each one-pair scan on a free
  // bus has the same length. An abort in the result cycle of pair 2 keeps its
  // result and aborts pair 3.
  int next_mode = kTrain;
  auto abort_in = [&](uint64_t cycle) {
    w.at = [&, cycle](Bench& x) {
      if (x.cycle + 1 == cycle) x.set_mode(next_mode);
    };
  };
  const uint64_t two = b.cycle + 2;
  abort_in(two + length);
  b.check(start_scan(b, 0xC) == two, "APB write timing");
  expect_done_at(b, w, two + length + kEndToIrq, "abort in the result cycle of pair 2");
  w.at = nullptr;
  expect_status(b, reg::kDiagAborted, "abort in the result cycle of pair 2");
  expect_result(b, 2, expected_now(b, taps, 2), "abort in the result cycle of pair 2");
  expect_result(b, 3, kAborted, "abort in the result cycle of pair 2");
  w.clear();

  // an abort in the result cycle of the last pair lets it finish
  next_mode = kQuiet;
  const uint64_t last = b.cycle + 2;
  abort_in(last + length);
  b.check(start_scan(b, 0x8) == last, "APB write timing");
  expect_done_at(b, w, last + length + kEndToIrq, "abort in the last result cycle");
  w.at = nullptr;
  expect_status(b, 0, "abort in the last result cycle");
  expect_result(b, 3, expected_now(b, taps, 3), "abort in the last result cycle");
  w.clear();

  // a start with no pair in an abort cycle writes no pair aborted, so it
  // clears the ABORTED left by the scan before and does not set it
  next_mode = kTrain;
  const uint64_t cut = b.cycle + 2;
  abort_in(cut + 40);
  b.check(start_scan(b, 0x1) == cut, "APB write timing");
  expect_done_at(b, w, cut + 40 + kEndToIrq, "abort of pair 0");
  w.at = nullptr;
  expect_status(b, reg::kDiagAborted, "abort of pair 0");
  w.clear();
  access = b.cycle + 1;
  w.at = [&](Bench& x) {
    if (x.cycle == access) x.set_mode(kQuiet);
  };
  const uint64_t empty = start_scan(b, 0);
  w.at = nullptr;
  b.check(empty == access + 1, "APB write timing");
  expect_done_at(b, w, empty + kEndToIrq, "start with no pair in the abort cycle");
  expect_status(b, 0, "start with no pair in the abort cycle");
  for (int p = 1; p < kPairs; ++p) b.check(reg::diag_class(b.read(reg::diag_result_base(p) + reg::kDiagResult)) != reg::kClassNone,
                                           "a pair lost its result to a start with no pair");
  expect_result(b, 0, kAborted, "start with no pair in the abort cycle");
}

TB_TEST(diag_abort_mode) { abort_mode(b); }
TB_TEST(diag_abort_mode_ap) { abort_mode(b); }

// ============================================================================
// Start while busy, start at the end, result read in the result cycle
// ============================================================================

// A start while BUSY is set is ignored and counted, and DIAG_CTRL takes the
// written fields without changing the running scan. With the length L of a
// one-pair scan on a free bus, a scan started in u has its result cycle
// e = u + L: a read set up in e returns the old result and one set up in
// e + 1 the new one, BUSY reads set in e and clear in e + 1, a start in e is
// an error, and a start in e + 1 is taken.
static void start_busy(Bench& b) {
  bring_up(b, single_clock_rate());
  DiagWatch w(b);
  w.enable();
  EchoSet taps = fault_taps(b);
  load_taps(b, taps);

  start_scan(b, 0xF);
  wait_pair(b, 1, 2000, "scan before the start while busy");
  start_scan(b, 0x5, true);
  b.check(b.read(reg::kDiagCtrl) == (reg::diag_pairs(0x5) | reg::kDiagPolarity), "DIAG_CTRL not written while busy");
  const uint32_t end = wait_idle(b, 4000, "scan with a start while busy");
  b.check(end == 0, "scan with a start while busy ended with DIAG_STATUS " + hex(end));
  for (int p = 0; p < kPairs; ++p) expect_result(b, p, expected_now(b, taps, p), "scan with a start while busy");
  b.check(read_counter(b, reg::kDiagErrCnt) == 1, "start while busy not counted once");
  b.check(w.rises.size() == 1, "DIAG_DONE not raised once for a scan with a start while busy");
  w.clear();

  // length of a one-pair scan
  const uint64_t first = start_scan(b, 0x8);
  wait_idle(b, 2000, "one-pair scan");
  b.check(w.rises.size() == 1, "no DIAG_DONE after a one-pair scan");
  const uint64_t length = w.rises[0] - kEndToIrq - first;
  b.figure("one_pair_scan", static_cast<double>(length), "cycles");
  const uint64_t stated = one_pair_cycles(reg::diag_reset(diag_rate_set(b)), 8).result;
  b.check(length == stated, "one-pair scan ended in u + " + std::to_string(length) + ", expected u + " + std::to_string(stated));
  const DiagExpect old_result = expected_now(b, taps, 3);
  w.clear();

  // new reflection on pair 3, same hybrid peak and so the same length
  EchoVector changed = taps[3];
  for (int k = 20; k < kEchoTaps; ++k) changed[k] = 0;
  changed[kEchoTaps - 2] = 30000;
  changed[kEchoTaps - 1] = -30000;
  load_taps(b, 3, changed, &taps[3]);
  const DiagExpect new_result = expected_result(changed, kGaReset, reg::diag_reset(diag_rate_set(b)), false);
  b.check(new_result.result != old_result.result, "test taps give the same result twice");
  b.check(reg::diag_cut(new_result.result), "test taps do not reach the last tap");

  // A: the read set up in e returns the old result
  uint64_t u = start_scan(b, 0x8);
  run_until(b, u + length);
  b.check(b.read(reg::diag_result_base(3) + reg::kDiagResult) == old_result.result,
          "read set up in the result cycle not the old value");
  wait_idle(b, 2000, "scan of the new reflection");
  expect_result(b, 3, new_result, "scan of the new reflection");
  w.clear();

  // B: the first reflection back, the read set up in e + 1 returns it
  load_taps(b, 3, taps[3], &changed);
  u = start_scan(b, 0x8);
  run_until(b, u + length + 1);
  b.check(b.read(reg::diag_result_base(3) + reg::kDiagResult) == old_result.result,
          "read set up after the result cycle not the new value");
  w.clear();

  // C and D: DIAG_STATUS set up in e and in e + 1
  u = start_scan(b, 0x8);
  run_until(b, u + length);
  const uint32_t status_e = b.read(reg::kDiagStatus);
  b.check(status_e == (reg::kDiagBusy | (3u << 4)), "DIAG_STATUS set up in the last result cycle " + hex(status_e));
  w.clear();
  u = start_scan(b, 0x8);
  run_until(b, u + length + 1);
  const uint32_t status_after = b.read(reg::kDiagStatus);
  b.check(status_after == 0, "DIAG_STATUS set up after the last result cycle " + hex(status_after));
  w.clear();

  // start in the last result cycle: an error, the scan ends normally
  u = start_scan(b, 0x8);
  run_until(b, u + length - 2);
  const uint64_t late = start_scan(b, 0x1);
  b.check(late == u + length, "APB write timing");
  expect_done_at(b, w, u + length + kEndToIrq, "start in the last result cycle");
  b.check(read_counter(b, reg::kDiagErrCnt) == 2, "start in the last result cycle not counted");
  expect_status(b, 0, "start in the last result cycle");
  expect_result(b, 3, old_result, "start in the last result cycle");
  b.run(2 * length);
  b.check(w.rises.size() == 1, "start in the last result cycle was taken");
  w.clear();

  // start in the cycle after the end is taken
  u = start_scan(b, 0x8);
  run_until(b, u + length - 1);
  const uint64_t next = start_scan(b, 0x1, true);
  b.check(next == u + length + 1, "APB write timing");
  b.step();
  b.check(b.read(reg::kDiagStatus) & reg::kDiagBusy, "start in the cycle after the end not taken");
  wait_idle(b, 2000, "scan started in the cycle after the end");
  b.check(read_counter(b, reg::kDiagErrCnt) == 2, "start in the cycle after the end counted as an error");
  expect_result(b, 0, expected_now(b, taps, 0, true), "scan started in the cycle after the end");
  b.check(w.rises.size() == 1 && w.rises[0] == u + length + kEndToIrq, "DIAG_DONE of the scan before not on irq_o in e + 3");

  // counter clear needs pstrb_i[0]
  b.check(!b.apb(true, reg::kDiagErrCnt, 0, 0xE).error, "DIAG_ERR_CNT write without pstrb_i[0] refused");
  b.check(read_counter(b, reg::kDiagErrCnt) == 2, "DIAG_ERR_CNT cleared without pstrb_i[0]");
  b.write(reg::kDiagErrCnt, 0x55);
  b.check(read_counter(b, reg::kDiagErrCnt) == 0, "DIAG_ERR_CNT not cleared by a write");
}

TB_TEST(diag_start_busy) { start_busy(b); }
TB_TEST(diag_start_busy_ap) { start_busy(b); }

// ============================================================================
// Collisions with the APB window
// ============================================================================

// Read commands and committed writes run through a four-pair scan. Every
// read command completes after four wait cycles and returns the word,
// because the window comes first on the bus. A write to pair 3 lands long
// before the scan reaches pair 3 and shows in its result, and a write to
// pair 0 after its result cycle does not. A committed write lands on the
// scanned reflection peak of pair 1 from well before to well after the scan
// reads it: the result switches once, from the new value to the old one.
static void apb_collision(Bench& b) {
  bring_up(b, single_clock_rate());
  DiagWatch w(b);
  w.enable();
  EchoSet taps = fault_taps(b);
  load_taps(b, taps);
  std::vector<std::pair<uint32_t, uint32_t>> words;
  for (int i = 0; i < 6; ++i) {
    const uint32_t word = reg::next_word(i % kPairs, i % 3, 3 + i);
    const uint32_t value = static_cast<uint32_t>(b.rng()) & 0x3FFFFFF;
    b.coef_write(word, value);
    words.push_back({word, value});
  }

  start_scan(b, 0xF);
  int reads = 0;
  for (int round = 0; round < (kApBuild ? 1 : 2); ++round) {
    for (const auto& word : words) {
      b.write(reg::kCoefAddr, word.first);
      const ApbResult r = b.apb(true, reg::kCoefCmd, 1);
      b.check(!r.error && r.waits == 4, "read command during a scan waited " + std::to_string(r.waits) + " cycles, expected 4");
      const uint32_t seen = b.read(reg::kCoefRdata);
      const uint32_t expect = static_cast<uint32_t>((static_cast<int32_t>(word.second << 6)) >> 6);
      b.check(seen == expect, "read command during a scan returned " + hex(seen) + ", expected " + hex(expect));
      ++reads;
    }
  }
  wait_pair(b, 1, 2000, "scan during window traffic");

  // pair 3 ahead of the scan, pair 0 behind it
  EchoVector ahead = taps[3];
  ahead[50] = -60000;
  load_taps(b, 3, ahead, &taps[3]);
  EchoVector behind = taps[0];
  behind[45] = -60000;
  load_taps(b, 0, behind, &taps[0]);
  const EchoSet scanned = taps;
  taps[3] = ahead;
  taps[0] = behind;
  const uint32_t end = wait_idle(b, 4000, "scan with window traffic");
  b.check(end == 0, "scan with window traffic ended with DIAG_STATUS " + hex(end));
  expect_result(b, 0, expected_now(b, scanned, 0), "pair 0 written after its scan");
  expect_result(b, 1, expected_now(b, taps, 1), "scan with window traffic");
  expect_result(b, 2, expected_now(b, taps, 2), "scan with window traffic");
  expect_result(b, 3, expected_now(b, taps, 3), "pair 3 written before its scan");
  b.figure("window_reads_in_scan", reads, "");
  w.clear();

  // committed write on the read of the reflection peak of pair 1
  const int peak = reg::diag_tap(expected_now(b, taps, 1).result);
  const int32_t old_value = taps[1][peak];
  const int32_t new_value = -old_value / 8;
  EchoVector after = taps[1];
  after[peak] = new_value;
  const DiagExpect old_result = expected_now(b, taps, 1);
  const DiagExpect new_result = expected_result(after, kGaReset, reg::diag_reset(diag_rate_set(b)), false);
  b.check(old_result.result != new_result.result, "test values give the same result");

  // outcome with the COMMIT access set up at u + offset: 1 new tap, 0 old
  auto trial = [&](int offset) {
    b.write(reg::kCoefAddr, reg::echo_word(1, peak));
    b.write(reg::kCoefWdata, (static_cast<uint32_t>(new_value) << 8) | (b.rng() & 0xFF));
    const uint64_t u = start_scan(b, 0x2);
    run_until(b, u + static_cast<uint64_t>(offset));
    b.write(reg::kCommit, 1);
    wait_idle(b, 2000, "scan with a committed write");
    const uint32_t result = b.read(reg::diag_result_base(1) + reg::kDiagResult);
    const int outcome = result == new_result.result ? 1 : (result == old_result.result ? 0 : -1);
    b.check(outcome >= 0, "result " + hex(result) + " with the write at offset " + std::to_string(offset) +
                              " is neither the old nor the new tap's");
    b.coef_write(reg::echo_word(1, peak), (static_cast<uint32_t>(old_value) << 8) | (b.rng() & 0xFF));
    return outcome;
  };

  // coarse steps, then single cycles inside the step that switched
  int low = -1;
  int previous = 1;
  for (int offset = 0; offset <= 96; offset += 8) {
    const int outcome = trial(offset);
    b.check(outcome <= previous, "result went back to the new tap at offset " + std::to_string(offset));
    if (outcome < previous) low = offset - 8;
    previous = outcome;
  }
  b.check(low >= 0, "no switch from the new to the old tap between offsets 0 and 96");
  int switch_at = low + 8;
  for (int offset = low + 1; offset < low + 8; ++offset) {
    if (trial(offset) == 0) {
      switch_at = offset;
      break;
    }
  }
  b.figure("commit_offset_old_value", switch_at, "cycles");

  // The peak read is taken in A = u + b + (m - f) and reads the word in
  // A + 3. The COMMIT access set up in u + x lands at the end of u + x + 5,
  // and its bus cycle granted in u + x + 3 delays the peak read by one when
  // it comes no later than the peak read's own grant. The old value is read
  // from x = A - u - 1 on.
  const ScanCycles cycles = one_pair_cycles(reg::diag_reset(diag_rate_set(b)), 8);
  const int stated = static_cast<int>(cycles.scan) + (peak - cycles.first) - 1;
  b.check(switch_at == stated, "old value read from offset " + std::to_string(switch_at) + ", expected " + std::to_string(stated));
}

TB_TEST(diag_apb_collision) { apb_collision(b); }
TB_TEST(diag_apb_collision_ap) { apb_collision(b); }

// ============================================================================
// Block reset in mid-scan
// ============================================================================

// A reset clears every result, DIAG_STATUS, DIAG_ERR_CNT and DIAG_DONE and
// raises nothing later. A read and a start set up in the first cycle out of
// reset are taken, the start on zero echo taps after the reset.
static void reset_midscan(Bench& b) {
  const int rate = single_clock_rate();
  bring_up(b, rate);
  DiagWatch w(b);
  w.enable();
  const EchoSet taps = fault_taps(b);
  load_taps(b, taps);
  start_scan(b, 0xF);
  wait_idle(b, 4000, "scan before the reset");
  for (int p = 0; p < kPairs; ++p) expect_result(b, p, expected_now(b, taps, p), "scan before the reset");
  start_scan(b, 0xF);
  start_scan(b, 0x5, true);
  b.run(2);
  b.check(read_counter(b, reg::kDiagErrCnt) == 1, "start while busy not counted before the reset");

  for (int round = 0; round < 2; ++round) {
    wait_pair(b, round == 0 ? 2 : 1, 4000, "scan before the reset");
    b.in.rst_n = false;
    b.run(1 + b.rng() % 4);
    b.in.rst_n = true;
    b.step();
    b.step();

    // first cycle out of reset: setup of a result read or of a start
    b.in.psel = true;
    b.in.penable = false;
    b.in.pwrite = round == 1;
    b.in.paddr = round == 0 ? reg::diag_result_base(2) : reg::kDiagCtrl;
    b.in.pwdata = reg::kDiagStart | reg::diag_pairs(0xF);
    b.in.pstrb = 0xF;
    b.step();
    b.check(b.out.tx_ready || b.out.ld_ready, "setup cycle not the first cycle out of reset");
    b.in.penable = true;
    b.step();
    b.check(b.out.pready && !b.out.pslverr, "access set up in the first cycle out of reset did not complete at once");
    if (round == 0) b.check(b.out.prdata == 0, "DIAG_RESULT of pair 2 not 0 in the first access after reset");
    b.in.psel = false;
    b.in.penable = false;
    const uint64_t start = b.cycle;

    if (round == 0) {
      for (int p = 0; p < kPairs; ++p) expect_result(b, p, DiagExpect{}, "after the reset");
      expect_status(b, 0, "after the reset");
      b.check(read_counter(b, reg::kDiagErrCnt) == 0, "DIAG_ERR_CNT not cleared by the reset");
      b.check(b.read(reg::kDiagCtrl) == 0, "DIAG_CTRL not cleared by the reset");
      for (int r = 0; r < 3; ++r) {
        const reg::DiagSetting set = reg::diag_reset(r);
        b.check(b.read(reg::diag_set_base(r) + reg::kDiagWindow) == set.window, "DIAG_WINDOW not at reset");
        b.check(b.read(reg::diag_set_base(r) + reg::kDiagScale) == set.scale, "DIAG_SCALE not at reset");
      }
      b.run(3 * kEchoTaps);
      b.check(b.read(reg::kIrqStatus) == 0, "an event was raised after the reset");
      load_taps(b, taps);
      b.write(reg::kIrqEnable, reg::kIrqDiagDone);
      start_scan(b, 0xF);
    } else {
      b.step();
      b.check(b.read(reg::kDiagStatus) & reg::kDiagBusy, "start in the first access after reset not taken");
      wait_idle(b, 4000, "scan started in the first access after reset");
      const EchoSet zero = [] {
        EchoSet z;
        for (auto& v : z) v.assign(kEchoTaps, 0);
        return z;
      }();
      for (int p = 0; p < kPairs; ++p) expect_result(b, p, expected_now(b, zero, p), "scan of the cleared taps");
      b.check((b.read(reg::kIrqStatus) & reg::kIrqDiagDone) != 0, "no DIAG_DONE after the scan started after reset");
      b.figure("scan_after_reset", static_cast<double>(b.cycle - start), "cycles");
    }
  }
}

TB_TEST(diag_reset_midscan) { reset_midscan(b); }
TB_TEST(diag_reset_midscan_ap) { reset_midscan(b); }

// ============================================================================
// Scan against a snapshot
// ============================================================================

// A scan started while a snapshot runs gets no bus cycle until the snapshot
// has issued its last read, so it ends after the snapshot. The snapshot
// keeps its cycles: CKPT_STATUS shows it running from t + 1 through its
// completion in t + W + 4, read here every other cycle, and it completes
// with no abandon.
static void snapshot_collision(Bench& b) {
  CaseFile c;
  std::array<uint32_t, kPairs> ga{};
  const EchoSet taps = rec_link(b, c, ga);
  DiagWatch w(b);
  w.enable();
  rec_enable(b);

  uint64_t seen_first = 0;
  for (int i = 0; i < 4000 && seen_first == 0; ++i) {
    const uint64_t setup = b.cycle;
    if (b.read(reg::kCkptStatus) & reg::kCkptSnapRunning) seen_first = setup;
  }
  b.check(seen_first != 0, "no snapshot started in WATCH");
  start_scan(b, 0xF);
  b.step();
  uint64_t seen_last = 0;
  for (;;) {
    const uint64_t setup = b.cycle;
    if (!(b.read(reg::kCkptStatus) & reg::kCkptSnapRunning)) break;
    seen_last = setup;
    b.check(setup < seen_first + kSnapWords + 16, "snapshot still running " + std::to_string(kSnapWords + 16) + " cycles on");
  }
  const uint64_t run = seen_last - seen_first;
  b.figure("snapshot_seen_running", static_cast<double>(run + 1), "cycles");
  b.check(run >= static_cast<uint64_t>(kSnapWords + 1) && run <= static_cast<uint64_t>(kSnapWords + 3),
          "snapshot seen running " + std::to_string(run + 1) + " cycles, expected " + std::to_string(kSnapWords + 4) +
              " read every other cycle");
  b.check(read_counter(b, reg::kSnapDoneCnt) == 1, "snapshot not completed once");
  b.check(read_counter(b, reg::kSnapAbandonCnt) == 0, "snapshot abandoned");
  b.check(w.rises.empty(), "scan ended while the snapshot ran");

  const uint32_t end = wait_idle(b, 4 * kSnapWords, "scan after the snapshot");
  b.check(end == 0, "scan after the snapshot ended with DIAG_STATUS " + hex(end));
  b.check(w.rises.size() == 1 && w.rises[0] > seen_last, "DIAG_DONE not raised once after the snapshot");
  for (int p = 0; p < kPairs; ++p)
    expect_result(b, p, expected_result(taps[p], ga[p], reg::diag_reset(diag_rate_set(b)), false), "scan after the snapshot");
}

TB_TEST(diag_snapshot_collision) { snapshot_collision(b); }
TB_TEST(diag_snapshot_collision_ap) { snapshot_collision(b); }

// ============================================================================
// Abort by a rollback, scan during a rollback
// ============================================================================

// The divergence is declared at D with one strobe per clock and the rb_start
// goes out in t = D + 1, the abort cycle: diag_done shows on irq_o from
// t + 3. The rollback writes word k in t + 3 + k on a free bus, so OF[p],
// the last word of pair p, shows on phase_o from t + 6 + (p + 1) * Wp - 1,
// also with a second scan started while it runs. That scan gets the bus
// after the rollback and reads the restored taps.
static void abort_rollback(Bench& b) {
  CaseFile c;
  std::array<uint32_t, kPairs> ga{};
  const EchoSet taps = rec_link(b, c, ga);
  rec_enable(b);
  wait_valid_bank(b);
  const int pairs[2] = {0, 3};
  uint16_t restored[2];
  for (int i = 0; i < 2; ++i) restored[i] = move_offset(b, pairs[i]);
  b.run(8);
  for (int i = 0; i < 2; ++i) b.check(b.out.phase[pairs[i]] != restored[i], "phase_o did not move with the offset");

  DiagWatch w(b);
  w.enable();
  uint64_t changed[2] = {0, 0};
  uint64_t from = 0;
  w.at = [&](Bench& x) {
    for (int i = 0; i < 2; ++i)
      if (from != 0 && changed[i] == 0 && x.cycle > from && x.out.phase[pairs[i]] == restored[i]) changed[i] = x.cycle;
  };
  start_scan(b, 0xF);
  wait_pair(b, 1, 4000, "scan before the divergence");
  from = ceiling_low(b);
  const uint64_t rb_start = from + 8;
  expect_done_at(b, w, rb_start + kEndToIrq, "abort by the rollback start");
  expect_status(b, reg::kDiagAborted, "abort by the rollback start");
  expect_result(b, 0, expected_result(taps[0], ga[0], reg::diag_reset(diag_rate_set(b)), false), "pair finished before the rollback");
  for (int p = 1; p < kPairs; ++p) expect_result(b, p, kAborted, "pair cut by the rollback");
  b.check(reg::rec_state(b.read(reg::kRecStatus)) == reg::kStateRollback, "ROLLBACK not entered");
  b.write(reg::kRecCeil, reg::kMseCeilMax);
  w.clear();

  // a scan started in the rollback waits for the bus
  start_scan(b, 0x9);
  const uint64_t last_write = rb_start + 3 + kSnapWords - 1;
  while (b.cycle < last_write + 8) b.step();
  for (int i = 0; i < 2; ++i) {
    const uint64_t expect = rb_start + 6 + static_cast<uint64_t>((pairs[i] + 1) * kPairWords - 1);
    const std::string what = "OF[" + std::to_string(pairs[i]) + "]";
    b.check(changed[i] != 0, what + " never restored on phase_o");
    b.check(changed[i] == expect, what + " restored on phase_o in t + " + std::to_string(changed[i] - rb_start) +
                                      ", expected t + " + std::to_string(expect - rb_start));
  }
  b.check(w.rises.empty(), "scan started in the rollback ended before the rollback's last write");
  const uint32_t end = wait_idle(b, 4 * kSnapWords, "scan started in the rollback");
  b.check(end == 0, "scan started in the rollback ended with DIAG_STATUS " + hex(end));
  for (int p : {0, 3})
    expect_result(b, p, expected_result(taps[p], ga[p], reg::diag_reset(diag_rate_set(b)), false), "scan started in the rollback");
  b.figure("of3_restored_after_rb_start", static_cast<double>(changed[1] - rb_start), "cycles");
}

TB_TEST(diag_abort_rollback) { abort_rollback(b); }
TB_TEST(diag_abort_rollback_ap) { abort_rollback(b); }

// ============================================================================
// Start in the rollback start cycle
// ============================================================================

// The DIAG_CTRL access is placed so that the start cycle is the cycle of the
// rb_start. Every selected pair reads aborted, diag_done shows on irq_o from
// u + 3, BUSY is never set, and the rollback restores OF[3] in its own cycle.
static void start_rollback(Bench& b) {
  CaseFile c;
  std::array<uint32_t, kPairs> ga{};
  const EchoSet taps = rec_link(b, c, ga);
  rec_enable(b);
  wait_valid_bank(b);
  const uint16_t restored = move_offset(b, 3);
  b.run(8);

  DiagWatch w(b);
  w.enable();
  start_scan(b, 0x1);
  wait_idle(b, 4000, "scan before the divergence");
  const DiagExpect pair0 = expected_result(taps[0], ga[0], reg::diag_reset(diag_rate_set(b)), false);
  expect_result(b, 0, pair0, "scan before the divergence");
  w.clear();

  uint64_t changed = 0;
  uint64_t from = 0;
  bool busy_seen = false;
  w.at = [&](Bench& x) {
    if (from != 0 && changed == 0 && x.cycle > from && x.out.phase[3] == restored) changed = x.cycle;
  };
  from = ceiling_low(b);
  const uint64_t rb_start = from + 8;
  run_until(b, rb_start - 2);
  const uint64_t start = start_scan(b, 0xE);
  b.check(start == rb_start, "start cycle not the rb_start cycle");
  for (int i = 0; i < 4; ++i) busy_seen = busy_seen || (b.read(reg::kDiagStatus) & reg::kDiagBusy);
  b.check(!busy_seen, "BUSY set by a start in the rb_start cycle");
  b.check(w.rises.size() == 1 && w.rises[0] == start + kEndToIrq, "DIAG_DONE of a start in the rb_start cycle not on irq_o in u + 3");
  expect_status(b, reg::kDiagAborted, "start in the rb_start cycle");
  expect_result(b, 0, pair0, "pair not selected");
  for (int p = 1; p < kPairs; ++p) expect_result(b, p, kAborted, "start in the rb_start cycle");
  b.check(reg::rec_state(b.read(reg::kRecStatus)) == reg::kStateRollback, "ROLLBACK not entered");
  b.write(reg::kRecCeil, reg::kMseCeilMax);

  const uint64_t expect = rb_start + 6 + static_cast<uint64_t>(4 * kPairWords - 1);
  while (b.cycle < expect + 4) b.step();
  b.check(changed == expect, "OF[3] restored on phase_o in t + " + std::to_string(changed - rb_start) + ", expected t + " +
                                 std::to_string(expect - rb_start));
  b.check(read_counter(b, reg::kDiagErrCnt) == 0, "DIAG_ERR_CNT counted a start in the rb_start cycle");
}

TB_TEST(diag_start_rollback) { start_rollback(b); }
TB_TEST(diag_start_rollback_ap) { start_rollback(b); }

// ============================================================================
// Random settings, taps, gains and interruptions
// ============================================================================

// Every scan draws new rate sets, gains, taps, pairs and polarity, and some
// scans meet a start while busy, window reads, a mode change, a rate change
// or a reset. An uninterrupted scan must give the result of the rules of
// section 16.2 on every selected pair. An interrupted one must show a run of
// selected pairs with their results followed by aborted pairs, and every
// output is compared with the model in every cycle.
static void diag_random(Bench& b) {
  const std::vector<int> rates = kApBuild ? std::vector<int>{k5G, k2G5} : std::vector<int>{k10G, k5G, k2G5};
  bring_up(b, single_clock_rate());
  auto draw = [&](uint32_t n) { return static_cast<uint32_t>(b.rng() % n); };

  EchoSet taps;
  for (auto& v : taps) v.assign(kEchoTaps, 0);
  std::array<uint32_t, kPairs> ga;
  ga.fill(kGaReset);
  std::array<reg::DiagSetting, 3> sets = {reg::diag_reset(0), reg::diag_reset(1), reg::diag_reset(2)};
  int mode = kOff;
  int counted_errors = 0;
  int scans = 0;
  int interrupted = 0;
  int reflections = 0;

  for (int round = 0; round < 24; ++round) {
    // rate set of the current rate
    reg::DiagSetting& set = sets[diag_rate_set(b)];
    const int cal = draw(6) == 0 ? static_cast<int>(draw(256)) - 128 : static_cast<int>(draw(17)) - 8;
    const int skip = draw(6) == 0 ? 180 + static_cast<int>(draw(76)) : static_cast<int>(draw(40));
    set.window = reg::diag_window(static_cast<int>(draw(20)), static_cast<int>(draw(32)), skip, cal);
    set.scale = (draw(8) << 16) | draw(65536);
    for (int k = 0; k < 8; ++k) {
      const uint32_t mismatch = 200 + draw(6000);
      set.th[k] = (std::min<uint32_t>(65535, mismatch * (2 + draw(7))) << 16) | mismatch;
    }
    const uint16_t base = reg::diag_set_base(diag_rate_set(b));
    b.write(base + reg::kDiagWindow, set.window);
    b.write(base + reg::kDiagScale, set.scale);
    for (int k = 0; k < 8; ++k) b.write(static_cast<uint16_t>(base + reg::kDiagTh0 + 4 * k), set.th[k]);

    // gains and taps
    for (int p = 0; p < kPairs; ++p) {
      if (draw(2)) {
        ga[p] = 0x020000 + draw(0x3E0000);
        b.coef_write(reg::agc_word(p), ga[p]);
      }
      const EchoVector before = taps[p];
      for (int i = 0; i < 12; ++i) {
        const int k = draw(3) == 0 ? static_cast<int>(draw(32)) : static_cast<int>(draw(kEchoTaps));
        const uint32_t kind = draw(4);
        const int32_t range = kind == 0 ? 131071 : (kind == 1 ? 30000 : 8000);
        taps[p][k] = static_cast<int32_t>(draw(2 * static_cast<uint32_t>(range) + 1)) - range;
      }
      load_taps(b, p, taps[p], &before);
    }

    // scan and its interruption
    const uint32_t pairs = draw(8) == 0 ? 0 : 1 + draw(15);
    const bool polarity = draw(2);
    const reg::DiagSetting used = set;
    start_scan(b, pairs, polarity);
    ++scans;
    const uint32_t event = draw(10);

    // A second start two cycles on meets a running scan unless no pair is
    // selected, because a pair takes more than 20 cycles. It repeats the
    // fields, so a start that is taken scans the same.
    if (event == 0) {
      start_scan(b, pairs, polarity);
      if (pairs != 0) ++counted_errors;
    }
    b.run(draw(300));
    bool reset = false;
    if (event == 1) {
      for (int i = 0; i < 4; ++i) b.coef_read(reg::next_word(static_cast<int>(draw(kPairs)), static_cast<int>(draw(3)), static_cast<int>(draw(kNextTaps))));
    } else if (event == 2) {
      mode = mode == kTrain ? kOff : mode + 1;
      b.set_mode(mode);
      ++interrupted;
    } else if (event == 3) {
      int next = rates[draw(static_cast<uint32_t>(rates.size()))];
      if (next == b.rate()) next = rates[(std::find(rates.begin(), rates.end(), next) - rates.begin() + 1) % rates.size()];
      change_rate(b, next);
      ++interrupted;
    } else if (event == 4) {
      b.in.rst_n = false;
      b.run(1 + draw(3));
      b.in.rst_n = true;
      b.wait_out_of_reset();
      for (auto& v : taps) v.assign(kEchoTaps, 0);
      ga.fill(kGaReset);
      sets = {reg::diag_reset(0), reg::diag_reset(1), reg::diag_reset(2)};
      mode = kOff;
      b.set_mode(kOff);
      counted_errors = 0;
      reset = true;
      ++interrupted;
    }
    if (reset) {
      for (int p = 0; p < kPairs; ++p) expect_result(b, p, DiagExpect{}, "after a reset");
      continue;
    }
    const uint32_t status = wait_idle(b, 4 * 4 * kSnapWords, "random scan");

    // results: selected pairs finished in order, then aborted ones
    bool cut = false;
    for (int p = 0; p < kPairs; ++p) {
      if (!((pairs >> p) & 1u)) continue;
      const DiagExpect e = expected_result(taps[p], ga[p], used, polarity);
      const uint32_t seen = b.read(static_cast<uint16_t>(reg::diag_result_base(p) + reg::kDiagResult));
      if (reg::diag_class(seen) == reg::kClassAborted) {
        cut = true;
        expect_result(b, p, kAborted, "random scan, aborted pair");
        continue;
      }
      b.check(!cut, "random scan round " + std::to_string(round) + ": pair " + std::to_string(p) + " finished after an aborted pair");
      expect_result(b, p, e, "random scan round " + std::to_string(round));
      if (reg::diag_class(e.result) >= reg::kClassOpen) ++reflections;
    }
    b.check(cut == ((status & reg::kDiagAborted) != 0), "ABORTED disagrees with the aborted pairs");
    b.check(!cut || event == 2 || event == 3, "scan aborted with no abort cause");
    b.check(read_counter(b, reg::kDiagErrCnt) == static_cast<uint32_t>(counted_errors), "DIAG_ERR_CNT after a start while busy");
  }
  b.figure("scans", scans, "");
  b.figure("interrupted", interrupted, "");
  b.figure("pairs_with_a_reflection", reflections, "");
}

TB_TEST(diag_random) { diag_random(b); }
TB_TEST(diag_random_ap) { diag_random(b); }

}  // namespace tb
