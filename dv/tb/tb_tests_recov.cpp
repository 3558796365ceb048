// ============================================================================
// tb_tests_recov.cpp : recovery from bursts, divergence and store faults
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>

#include "tb_regmap.h"
#include "tb_super.h"
#include "tb_tests.h"

namespace tb {
namespace {

// STATUS full-retrain request
constexpr uint32_t kStatusFullRetrain = 1u << 8;

using reg::bank_state;
using reg::rec_state;

// ============================================================================
// Helpers
// ============================================================================

constexpr int kEchoTaps = kApBuild ? 128 : 256;
constexpr int kNextTaps = kApBuild ? 32 : 64;
constexpr int kWordsPerPair = kEchoTaps + 3 * kNextTaps + 28;

// The MSE estimate falls by e in 1,024 vectors of two lanes (2,048 of one).
// Eight of those are allowed wherever it must settle from far off.
constexpr uint32_t kMseSettle = 16384 / kLanes;

int ckpt_ffe_index(int p, int k) { return p * kWordsPerPair + kEchoTaps + 3 * kNextTaps + k; }

int fast_rate() { return kApBuild ? k5G : k10G; }

double symbols_per_clock(int rate) { return static_cast<double>(kLanes) / strobe_period(rate); }


int valid_bank(uint32_t status) {
  for (int bank = 0; bank < 2; ++bank)
    if (bank_state(status, bank) == reg::kBankValid) return bank;
  return -1;
}

double db(double a, double b) { return 10.0 * std::log10(std::max(a, 1e-12) / std::max(b, 1e-12)); }

std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", v);
  return text;
}

uint32_t mse_reg(Bench& b, int p) { return b.read(reg::pair_base(p) + reg::kMse) & 0xFFFFFF; }
uint32_t ref_reg(Bench& b, int p) { return b.read(reg::pair_base(p) + reg::kMseRef) & 0xFFFFFF; }
int32_t coef_signed(Bench& b, uint32_t word) { return static_cast<int32_t>(b.coef_read(word)); }

// slicer error power of DATA vectors in [first_slot, last_slot), units 2^-14 level squared
double port_mse(Bench& b, int p, int64_t first_slot, int64_t last_slot) {
  double acc = 0.0;
  int64_t count = 0;
  for (const RxRecord& r : b.rx) {
    if (r.mode != kData || r.slot < first_slot || r.slot >= last_slot) continue;
    for (int l = 0; l < kLanes; ++l) {
      const double e = slice_data(r.soft[p][l]).error;
      acc += e * e;
      ++count;
    }
  }
  if (count < 512) b.fail("only " + std::to_string(count) + " DATA symbols in the MSE window");
  return acc / static_cast<double>(count);
}

// ============================================================================
// Recovery settings and link bring-up
// ============================================================================

// Reset values except REF_SETTLE, which can be short because the MSE
// estimate has settled before recovery is enabled.
struct RecSettings {
  uint32_t ceil = 4588;
  uint32_t div_shift = 0;
  uint32_t div_count = 256;
  uint32_t ref_settle = 1024;
  uint32_t sat_window = 1024;
  uint32_t sat_limit = 64;
  uint32_t snap_interval = 1024;
  uint32_t probation = 4096;
  uint32_t verify = 2048;
  uint32_t verify_settle = 16384;
  uint32_t ack_timeout = 4096;
  uint32_t readapt = 16384;
  uint32_t flag_limit = 8192;
  uint32_t episode_limit = 128;
};

void program_recovery(Bench& b, const RecSettings& s) {
  b.write(reg::kRecCeil, (s.div_shift << 16) | s.ceil);
  b.write(reg::kRecDiv, (s.ref_settle << 16) | s.div_count);
  b.write(reg::kRecSat, (s.sat_limit << 16) | s.sat_window);
  b.write(reg::kRecSnap, (s.probation << 16) | s.snap_interval);
  b.write(reg::kRecVerify, (s.verify_settle << 16) | s.verify);
  b.write(reg::kRecRetrain, (s.readapt << 16) | s.ack_timeout);
  b.write(reg::kRecLimit, (s.episode_limit << 16) | s.flag_limit);
}

// The first vectors of DATA leave the MSE estimate well above its steady
// value, so recovery is enabled only once it has settled.
struct LinkSetup {
  int length = 55;
  int rate = fast_rate();
  bool noisy = true;
  uint32_t adapt = sreg::kSchedEn | sreg::kEchoEn | sreg::kNextEn | sreg::kFfeEn;
  uint64_t settle = kMseSettle;
};

// Case coefficients, DATA with the schedule in DTRK, then recovery enabled.
// IMP_THRESH 511 makes every clipped sample an impulse event with a hang-over
// of 64 vectors. The channels never clip on their own.
CaseFile link_up(Bench& b, const LinkSetup& l, const RecSettings& s, const std::function<void()>& before_rec = nullptr) {
  CaseFile c = load_case(b, l.length, l.rate);
  bring_up(b, l.rate);
  use_channel(b, c, l.noisy);
  b.coef_load_case(c, kApBuild);
  b.write(reg::kImpCfg, (64u << 16) | 511u);
  program_recovery(b, s);
  b.write(reg::kAdaptCtrl, l.adapt);
  enter_data(b, c, true);
  b.run_strobes(l.settle);
  if (before_rec) before_rec();
  b.write(reg::kAdaptCtrl, l.adapt | reg::kRecEn);
  return c;
}

uint32_t wait_reg(Bench& b, uint16_t addr, const std::function<bool(uint32_t)>& done, uint64_t limit,
                  const std::string& what, uint64_t poll = 64) {
  const uint64_t end = b.strobes + limit;
  for (;;) {
    const uint32_t v = b.read(addr);
    if (done(v)) return v;
    if (b.strobes >= end) b.fail(what + " not seen within " + std::to_string(limit) + " strobes");
    b.run_strobes(poll);
  }
}

uint32_t wait_count(Bench& b, uint16_t addr, uint32_t at_least, uint64_t limit, const std::string& what, uint64_t poll = 64) {
  return wait_reg(b, addr, [&](uint32_t v) { return (v & 0xFFFF) >= at_least; }, limit, what, poll) & 0xFFFF;
}

// ============================================================================
// Port monitor
// ============================================================================

struct PortLog {
  int64_t irq = -1;            // first cycle with irq_o high since arm
  uint64_t irq_strobes = 0;    // strobes counted by then
  int64_t fr_req = -1;
  int64_t full_retrain = -1;
  int64_t full_retrain_fall = -1;
  int64_t rate_taken = -1;     // strobe cycle that sampled a new rate
  int flush_dac_valid = -1;    // dac_valid_o in the flush cycle after it
  int last_rate = -1;
  std::function<void(Bench&)> extra;

  void arm() { irq = -1; }
};

void watch_ports(Bench& b, PortLog& log) {
  log.last_rate = b.rate();
  b.hook = [&log](Bench& bench) {
    const int64_t now = static_cast<int64_t>(bench.cycle);
    if (log.irq < 0 && bench.out.irq) {
      log.irq = now;
      log.irq_strobes = bench.strobes;
    }
    if (log.fr_req < 0 && bench.out.fr_req) log.fr_req = now;
    if (log.full_retrain < 0 && bench.out.full_retrain) log.full_retrain = now;
    if (log.full_retrain >= 0 && log.full_retrain_fall < 0 && !bench.out.full_retrain) log.full_retrain_fall = now;
    // the flush after a rate change clears the precoder state
    if (bench.rate() != log.last_rate) {
      if (log.rate_taken < 0) log.rate_taken = now;
      log.last_rate = bench.rate();
      for (auto& thp : bench.tx_thp) thp.clear();
    }
    if (log.rate_taken >= 0 && now == log.rate_taken + 1) log.flush_dac_valid = bench.out.dac_valid;
    if (log.extra) log.extra(bench);
  };
}

// only the given interrupt sources reach irq_o, with their status cleared
void irq_only(Bench& b, PortLog& log, uint32_t bits) {
  b.write(reg::kIrqEnable, bits);
  b.write(reg::kIrqStatus, reg::kIrqAll);
  b.run(4);
  log.arm();
}

void run_until(Bench& b, const std::function<bool()>& done, uint64_t cycles, const std::string& what) {
  const uint64_t end = b.cycle + cycles;
  while (!done()) {
    if (b.cycle >= end) b.fail(what + " not seen within " + std::to_string(cycles) + " cycles");
    b.run(16);
  }
}

// ============================================================================
// Impulse burst
// ============================================================================

// Uniform samples of up to 1.5 times full scale are added to one pair. Most
// of them clip, and the hang-over covers the rest.
struct Burst {
  int pair = 1;
  int64_t first = -1;        // symbol number
  int64_t length = 2000;
  double amplitude = 768.0;

  bool active(int pair_seen, int64_t n) const { return first >= 0 && pair_seen == pair && n >= first && n < first + length; }
  int64_t last_slot() const { return (first + length - 1) / kLanes; }
};

void install_burst(Bench& b, Burst& burst) {
  b.afe->config().impulse = [&burst](int pair, int64_t n) {
    if (!burst.active(pair, n)) return 0.0;
    uint64_t h = static_cast<uint64_t>(n + 1) * 0x9E3779B97F4A7C15ull;
    h ^= h >> 31;
    h *= 0xBF58476D1CE4E5B9ull;
    h ^= h >> 29;
    const double u = static_cast<double>(h >> 11) / 9007199254740992.0;
    return burst.amplitude * (2.0 * u - 1.0);
  };
}

// starts the burst a few vectors ahead and returns once its last symbol was presented
void fire_burst(Bench& b, Burst& burst) {
  burst.first = (b.last_slot() + 4) * kLanes;
  run_until(b, [&] { return b.last_slot() > burst.last_slot(); }, 64 + 8 * burst.length, "end of the burst at the ADC");
}

struct PairCounts {
  uint32_t sat = 0;
  uint32_t imp = 0;
  uint32_t clip = 0;
};

PairCounts pair_counts(Bench& b, int p) {
  PairCounts c;
  for (uint16_t r : {reg::kSatCond, reg::kSatEcho, reg::kSatNext, reg::kSatFfe, sreg::kSatDfe})
    c.sat += read_counter(b, reg::pair_base(p) + r);
  c.imp = read_counter(b, reg::pair_base(p) + reg::kImpCnt);
  c.clip = read_counter(b, reg::pair_base(p) + reg::kClipCnt);
  return c;
}

void expect_no_retrain(Bench& b, const PortLog& log) {
  b.check(log.fr_req < 0, "fr_req_o rose at cycle " + std::to_string(log.fr_req));
  b.check(log.full_retrain < 0, "full_retrain_o rose at cycle " + std::to_string(log.full_retrain));
  b.check(read_counter(b, reg::kFastRetrainCnt) == 0, "FAST_RETRAIN_CNT not 0");
  b.check(read_counter(b, reg::kFullRetrainCnt) == 0, "FULL_RETRAIN_CNT not 0");
}

}  // namespace

// ============================================================================
// Impulse burst in DATA
// ============================================================================

// A 2,000-symbol full-scale burst on one pair, once while the first snapshot
// is still in probation (no VALID bank) and once with a VALID bank. SAT_LIMIT
// is 4, so a few saturation cycles counted from the burst would trip the rule.
static void burst_run(Bench& b, bool with_bank) {
  LinkSetup l;
  RecSettings s;
  s.sat_limit = 4;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);

  if (with_bank) {
    wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");
  } else {
    wait_count(b, reg::kSnapDoneCnt, 1, 8000, "first snapshot");
    b.run_strobes(256);
    b.check(read_counter(b, reg::kSnapPromoteCnt) == 0, "first snapshot promoted before the burst");
  }
  const uint32_t ckpt_before = b.read(reg::kCkptStatus);
  b.check(with_bank == (valid_bank(ckpt_before) >= 0), "CKPT_STATUS " + hex(ckpt_before) + " before the burst");

  Burst burst;
  install_burst(b, burst);
  const int p = burst.pair;
  const PairCounts before = pair_counts(b, p);
  const int64_t pre_last = b.last_slot();
  const double port_pre = port_mse(b, p, pre_last - 4096 / kLanes, pre_last);
  const uint32_t reg_pre = mse_reg(b, p);
  const uint32_t abandons_pre = read_counter(b, reg::kSnapAbandonCnt);

  fire_burst(b, burst);
  b.run_strobes(64);
  const uint32_t ckpt_after = b.read(reg::kCkptStatus);
  if (!with_bank) {
    // the flagged strobes of the probation discard the pending set
    b.check(bank_state(ckpt_after, 0) != reg::kBankPending && bank_state(ckpt_after, 1) != reg::kBankPending,
            "the pending set survived the burst, CKPT_STATUS " + hex(ckpt_after));
    b.check(read_counter(b, reg::kSnapPromoteCnt) == 0, "a set was promoted across the burst");
  }
  const int64_t end_slot = burst.last_slot();
  const int64_t mark = end_slot + 10000 / kLanes;
  run_until(b, [&] { return b.last_slot() >= mark; }, 4 * 10000 * strobe_period(l.rate), "10,000 symbols after the burst");
  const uint32_t reg_post = mse_reg(b, p);
  const double port_post = port_mse(b, p, mark - 4096 / kLanes, mark);
  const PairCounts after = pair_counts(b, p);

  b.figure("burst_symbols", static_cast<double>(burst.length), "");
  b.figure("burst_impulse_events", after.imp - before.imp, "");
  b.figure("burst_clipped_vectors", after.clip - before.clip, "");
  b.figure("burst_saturation_events", after.sat - before.sat, "");
  b.figure("mse_reg_pre", reg_pre, "2^-14 level^2");
  b.figure("mse_reg_post", reg_post, "2^-14 level^2");
  b.figure("mse_reg_change", db(reg_post, reg_pre), "dB");
  b.figure("mse_port_change", db(port_post, port_pre), "dB");
  b.figure("snap_abandoned", read_counter(b, reg::kSnapAbandonCnt) - abandons_pre, "");
  if (after.sat == before.sat)
    b.note("the burst raised no saturation event, so the exclusion of flagged vectors from the saturation rule is not exercised here");

  b.check(after.clip > before.clip, "no clipped vector counted on the burst pair");
  b.check(after.imp > before.imp, "no impulse event counted on the burst pair");
  b.check(std::fabs(db(reg_post, reg_pre)) <= 0.5, "MSE register " + std::to_string(reg_post) + " 10,000 symbols after the burst against " +
                                                        std::to_string(reg_pre) + " before it");
  b.check(std::fabs(db(port_post, port_pre)) <= 0.5, "slicer error power at the port " + std::to_string(db(port_post, port_pre)) +
                                                         " dB from its value before the burst");
  expect_no_retrain(b, log);
  b.check(read_counter(b, reg::kRollbackCnt) == 0, "ROLLBACK_CNT not 0 after the burst");
  const uint32_t status = b.read(reg::kRecStatus);
  b.check(rec_state(status) == reg::kStateWatch, "REC_STATUS " + hex(status) + " after the burst, expected WATCH");
  if (with_bank) {
    const uint32_t ckpt = b.read(reg::kCkptStatus);
    b.check(valid_bank(ckpt) >= 0, "no VALID bank after the burst, CKPT_STATUS " + hex(ckpt));
  }
}

TB_TEST(burst_recovery) { burst_run(b, false); }
TB_TEST(burst_recovery_valid) { burst_run(b, true); }

namespace {

// ============================================================================
// Injected divergence
// ============================================================================

// Three quarters of the cursor puts the slicer input off the level grid, so
// the folded error is close to uniform and decision-directed updates cannot
// pull the tap back.
int32_t diverged_cursor(int32_t cursor) { return cursor / 4 * 3; }

struct Injection {
  int64_t cycle = 0;       // first cycle of the coefficient write
  int32_t original = 0;
};

Injection corrupt_cursor(Bench& b, int p) {
  Injection i;
  i.original = coef_signed(b, reg::ffe_word(p, 6));
  i.cycle = static_cast<int64_t>(b.cycle);
  b.coef_write(reg::ffe_word(p, 6), static_cast<uint32_t>(diverged_cursor(i.original)));
  return i;
}

double detection_symbols(const PortLog& log, const Injection& i, int rate) {
  return static_cast<double>(log.irq - i.cycle) * symbols_per_clock(rate);
}

}  // namespace

// An FFE cursor written over the coefficient bus with adaptation running.
TB_TEST(ffe_divergence) {
  LinkSetup l;
  RecSettings s;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");

  const int p = 0;
  const int64_t pre_last = b.last_slot();
  const double port_pre = port_mse(b, p, pre_last - 4096 / kLanes, pre_last);
  const uint32_t reg_pre = mse_reg(b, p);
  irq_only(b, log, reg::kIrqRollback);
  const Injection inj = corrupt_cursor(b, p);
  const double spc = symbols_per_clock(l.rate);

  run_until(b, [&] { return log.irq >= 0; }, static_cast<uint64_t>(65536 / spc), "ROLLBACK interrupt");
  const double detect = detection_symbols(log, inj, l.rate);
  const uint32_t status = b.read(reg::kRecStatus);
  b.check(rec_state(status) == reg::kStateRollback || rec_state(status) == reg::kStateVerify,
          "REC_STATUS " + hex(status) + " after the ROLLBACK interrupt");
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1 after the interrupt");

  const int64_t mark_cycle = inj.cycle + static_cast<int64_t>(20000 / spc);
  run_until(b, [&] { return static_cast<int64_t>(b.cycle) >= mark_cycle; }, static_cast<uint64_t>(30000 / spc), "20,000 symbols");
  const uint32_t reg_post = mse_reg(b, p);
  const int64_t mark = b.last_slot();
  const double port_post = port_mse(b, p, mark - 4096 / kLanes, mark);
  const int32_t cursor = coef_signed(b, reg::ffe_word(p, 6));

  b.figure("detection", detect, "symbols");
  b.figure("mse_reg_pre", reg_pre, "2^-14 level^2");
  b.figure("mse_reg_20k", reg_post, "2^-14 level^2");
  b.figure("mse_reg_change", db(reg_post, reg_pre), "dB");
  b.figure("mse_port_change", db(port_post, port_pre), "dB");
  b.figure("cursor_restored_change", 100.0 * (cursor - inj.original) / inj.original, "%");

  b.check(detect <= 4096.0, "divergence found " + std::to_string(detect) + " symbols after the injection, limit 4,096");
  b.check(std::fabs(db(reg_post, reg_pre)) <= 0.5, "MSE register " + std::to_string(reg_post) + " 20,000 symbols after the injection against " +
                                                        std::to_string(reg_pre) + " before it");
  b.check(std::fabs(db(port_post, port_pre)) <= 0.5, "slicer error power at the port " + std::to_string(db(port_post, port_pre)) +
                                                         " dB from its value before the injection");

  // the window ends in WATCH, and the next promotion closes the episode
  const uint32_t promoted = read_counter(b, reg::kSnapPromoteCnt);
  wait_reg(b, reg::kRecStatus, [](uint32_t v) { return rec_state(v) != reg::kStateVerify && rec_state(v) != reg::kStateRollback; },
           s.verify_settle + s.div_count + 4096, "end of the verify window");
  const uint32_t end_status = b.read(reg::kRecStatus);
  b.check(rec_state(end_status) == reg::kStateWatch, "REC_STATUS " + hex(end_status) + " after the verify window, expected WATCH");
  wait_count(b, reg::kSnapPromoteCnt, promoted + 1, 16384, "promotion after the rollback");
  const uint32_t closed = b.read(reg::kRecStatus);
  b.check(rec_state(closed) == reg::kStateWatch && !(closed & reg::kRecEpisode), "REC_STATUS " + hex(closed) + " after the promotion");
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1 at the end");
  expect_no_retrain(b, log);
}

// ============================================================================
// Impulse burst during a snapshot
// ============================================================================

// Adaptation is off, so every stored word is known. After the first
// promotion an echo tail tap gets a marker value, the next snapshot starts
// and a burst abandons it. A later divergence must restore the bank without
// the marker.
TB_TEST(burst_in_snapshot) {
  LinkSetup l;
  l.adapt = sreg::kSchedEn;
  RecSettings s;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion", 16);
  const uint32_t ckpt_promoted = b.read(reg::kCkptStatus);
  const int bank = valid_bank(ckpt_promoted);
  b.check(bank >= 0, "no VALID bank after the promotion, CKPT_STATUS " + hex(ckpt_promoted));
  b.check(!(ckpt_promoted & reg::kCkptSnapRunning), "snapshot running right after the promotion");

  const uint32_t marker_word = reg::echo_word(2, kEchoTaps - 3);
  const int32_t marker_old = coef_signed(b, marker_word);
  b.coef_write(marker_word, static_cast<uint32_t>(marker_old + 4096));
  const uint32_t abandons = read_counter(b, reg::kSnapAbandonCnt);

  // the next snapshot, polled closely so the burst meets it early
  irq_only(b, log, reg::kIrqSnapAbandoned);
  wait_reg(b, reg::kCkptStatus, [](uint32_t v) { return (v & reg::kCkptSnapRunning) != 0; }, 4 * s.snap_interval, "second snapshot", 1);
  Burst burst;
  burst.pair = 3;
  install_burst(b, burst);
  const int64_t burst_cycle = static_cast<int64_t>(b.cycle);
  fire_burst(b, burst);
  b.run_strobes(256);

  const uint32_t ckpt = b.read(reg::kCkptStatus);
  b.figure("abandon_irq_after_burst_start", static_cast<double>(log.irq - burst_cycle), "cycles");
  b.check(log.irq >= 0, "no SNAP_ABANDONED interrupt");
  b.check(read_counter(b, reg::kSnapAbandonCnt) == abandons + 1, "SNAP_ABANDON_CNT not incremented once by the burst");
  b.check(bank_state(ckpt, bank) == reg::kBankValid, "bank " + std::to_string(bank) + " not VALID after the abandon, CKPT_STATUS " + hex(ckpt));
  b.check(bank_state(ckpt, 1 - bank) != reg::kBankValid, "CKPT_STATUS " + hex(ckpt) + " after the abandon");

  // a divergence now restores the older bank, without the marker
  irq_only(b, log, reg::kIrqRollback);
  const Injection inj = corrupt_cursor(b, 0);
  run_until(b, [&] { return log.irq >= 0; }, 8192, "ROLLBACK interrupt");
  wait_reg(b, reg::kRecStatus, [](uint32_t v) { return rec_state(v) != reg::kStateRollback && rec_state(v) != reg::kStateWatch; },
           8192, "end of the rollback");
  const int32_t marker_now = coef_signed(b, marker_word);
  const int32_t cursor_now = coef_signed(b, reg::ffe_word(0, 6));
  b.figure("detection", detection_symbols(log, inj, l.rate), "symbols");
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1");
  b.check(marker_now == marker_old, "marker tap " + std::to_string(marker_now) + " after the rollback, the VALID bank holds " +
                                        std::to_string(marker_old));
  b.check(cursor_now == inj.original, "cursor " + std::to_string(cursor_now) + " after the rollback, expected " + std::to_string(inj.original));
}

namespace {

// ============================================================================
// Injected snapshot errors
// ============================================================================

// The codeword of the pair 0 FFE cursor is stored with one or two bits
// inverted. Echo tap 10 of pair 0 (earlier in the bank) and FFE tap 7 (the
// word after the cursor) are moved as well before the divergence, so the
// words a rollback wrote can be told from those it did not.
struct EccOutcome {
  int32_t echo_old = 0, echo_now = 0, echo_bad = 0;
  int32_t cursor_old = 0, cursor_now = 0, cursor_bad = 0;
  int32_t next_old = 0, next_now = 0, next_bad = 0;
  uint32_t status = 0;
};

EccOutcome ecc_run(Bench& b, bool two_bits, PortLog& log) {
  LinkSetup l;
  l.adapt = sreg::kSchedEn;
  RecSettings s;
  const uint32_t index = static_cast<uint32_t>(ckpt_ffe_index(0, 6));
  const uint32_t inject = 1u | (two_bits ? 2u : 0u) | (20u << 2) | (21u << 8) | (index << 16);
  link_up(b, l, s, [&] { b.write(reg::kCkptInject, inject); });
  watch_ports(b, log);
  b.check(b.read(reg::kCkptInject) == inject, "CKPT_INJECT reads " + hex(b.read(reg::kCkptInject)));
  wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");

  EccOutcome o;
  const uint32_t echo_word = reg::echo_word(0, 10);
  const uint32_t next_word = reg::ffe_word(0, 7);
  o.echo_old = coef_signed(b, echo_word);
  o.next_old = coef_signed(b, next_word);
  o.echo_bad = o.echo_old + 4096;
  o.next_bad = o.next_old + 4096;
  b.coef_write(echo_word, static_cast<uint32_t>(o.echo_bad));
  b.coef_write(next_word, static_cast<uint32_t>(o.next_bad));
  irq_only(b, log, reg::kIrqRollback);
  const Injection inj = corrupt_cursor(b, 0);
  o.cursor_old = inj.original;
  o.cursor_bad = diverged_cursor(inj.original);

  run_until(b, [&] { return log.irq >= 0; }, 8192, "ROLLBACK interrupt");
  o.status = wait_reg(b, reg::kRecStatus, [](uint32_t v) { return rec_state(v) != reg::kStateRollback && rec_state(v) != reg::kStateWatch; },
                      8192, "end of the rollback");
  o.echo_now = coef_signed(b, echo_word);
  o.cursor_now = coef_signed(b, reg::ffe_word(0, 6));
  o.next_now = coef_signed(b, next_word);
  b.figure("snapshot_index", index, "");
  b.figure("detection", detection_symbols(log, inj, l.rate), "symbols");
  return o;
}

}  // namespace

TB_TEST(ecc_single_rollback) {
  PortLog log;
  const EccOutcome o = ecc_run(b, false, log);
  b.check(rec_state(o.status) == reg::kStateVerify, "REC_STATUS " + hex(o.status) + " after the rollback, expected VERIFY");
  b.check(read_counter(b, reg::kEccCorrCnt) == 1, "ECC_CORR_CNT " + std::to_string(read_counter(b, reg::kEccCorrCnt)) + ", expected 1");
  b.check(read_counter(b, reg::kEccUncorrCnt) == 0, "ECC_UNCORR_CNT not 0");
  b.check(o.cursor_now == o.cursor_old, "cursor " + std::to_string(o.cursor_now) + " after the rollback, stored " + std::to_string(o.cursor_old));
  b.check(o.echo_now == o.echo_old, "echo tap 10 " + std::to_string(o.echo_now) + " after the rollback, stored " + std::to_string(o.echo_old));
  b.check(o.next_now == o.next_old, "FFE tap 7 " + std::to_string(o.next_now) + " after the rollback, stored " + std::to_string(o.next_old));
  b.check(b.read(reg::kIrqStatus) & reg::kIrqEccCorrected, "ECC_CORRECTED interrupt status not set");
  expect_no_retrain(b, log);
}

TB_TEST(ecc_double_rollback) {
  PortLog log;
  const EccOutcome o = ecc_run(b, true, log);
  b.check(rec_state(o.status) == reg::kStateFrReq, "REC_STATUS " + hex(o.status) + " after the rollback, expected FR_REQ");
  b.check(read_counter(b, reg::kEccUncorrCnt) == 1, "ECC_UNCORR_CNT " + std::to_string(read_counter(b, reg::kEccUncorrCnt)) + ", expected 1");
  b.check(read_counter(b, reg::kEccCorrCnt) == 0, "ECC_CORR_CNT not 0");
  b.check(log.fr_req >= 0, "fr_req_o did not rise");
  b.check(read_counter(b, reg::kFastRetrainCnt) == 1, "FAST_RETRAIN_CNT not 1");
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1");
  b.check(o.echo_now == o.echo_old, "echo tap 10 " + std::to_string(o.echo_now) + ", the rollback should have written " +
                                        std::to_string(o.echo_old));
  b.check(o.cursor_now == o.cursor_bad, "cursor " + std::to_string(o.cursor_now) + ", the uncorrectable word should not be written (" +
                                            std::to_string(o.cursor_bad) + ")");
  b.check(o.next_now == o.next_bad, "FFE tap 7 " + std::to_string(o.next_now) + ", the rollback should have ended before it (" +
                                        std::to_string(o.next_bad) + ")");
  b.check(b.read(reg::kIrqStatus) & reg::kIrqEccUncorrected, "ECC_UNCORRECTED interrupt status not set");
}

// ============================================================================
// Rate change while linked
// ============================================================================

// 10G to 2.5G in DATA with a VALID bank (5G to 2.5G in the ap build).
TB_TEST(rate_change_linked) {
  LinkSetup l;
  l.adapt = sreg::kSchedEn;
  RecSettings s;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");
  const uint32_t ckpt_before = b.read(reg::kCkptStatus);
  b.check(valid_bank(ckpt_before) >= 0, "no VALID bank before the rate change");
  b.check(b.read(reg::kRecStatus) & reg::kRecRefValid, "reference not valid before the rate change");
  irq_only(b, log, reg::kIrqFullRetrain);

  b.set_rate(k2G5);
  run_until(b, [&] { return log.rate_taken >= 0; }, 64, "rate change");
  b.run(6);
  const uint32_t ckpt = b.read(reg::kCkptStatus);
  const uint32_t status = b.read(reg::kRecStatus);
  b.figure("full_retrain_after_rate_strobe", static_cast<double>(log.full_retrain - log.rate_taken), "cycles");
  // flush in the cycle after that strobe, full_retrain_o rises at the end of the next one
  b.check(log.full_retrain == log.rate_taken + 3, "full_retrain_o rose at cycle " + std::to_string(log.full_retrain) +
                                                      ", the strobe that took the new rate was cycle " + std::to_string(log.rate_taken));
  b.check(log.flush_dac_valid == 0, "dac_valid_o high in the flush cycle");
  b.check(ckpt == 0, "CKPT_STATUS " + hex(ckpt) + " after the flush, both banks should be EMPTY");
  b.check(rec_state(status) == reg::kStateIdle && !(status & reg::kRecRefValid), "REC_STATUS " + hex(status) + " after the flush");
  for (int p = 0; p < kPairs; ++p) b.check(ref_reg(b, p) == 0, "MSE_REF of pair " + std::to_string(p) + " not 0 after the flush");
  b.check(read_counter(b, reg::kFullRetrainCnt) == 1, "FULL_RETRAIN_CNT not 1");
  b.check(b.read(reg::kStatus) & kStatusFullRetrain, "STATUS full-retrain bit clear");
  b.check(b.read(reg::kIrqStatus) & reg::kIrqFullRetrain, "FULL_RETRAIN interrupt status not set");
  b.check(log.irq >= 0, "irq_o did not rise");
  b.check(read_counter(b, reg::kRollbackCnt) == 0, "ROLLBACK_CNT not 0");

  // held in DATA at the new rate, dropped by QUIET
  b.run_strobes(2000);
  b.check(log.full_retrain_fall < 0, "full_retrain_o fell in DATA at cycle " + std::to_string(log.full_retrain_fall));
  b.set_mode(kQuiet);
  b.run_strobes(2);
  b.check(log.full_retrain_fall >= 0, "full_retrain_o still high after a strobe in QUIET");
}

// ============================================================================
// Review cases
// ============================================================================

// An FFE step 16 times the floor step committed and left in place. The
// first divergence rolls back, the fault stays, and the episode must end in
// a fast-retrain request within the bound of the supervisor, not in a second
// rollback. The time from the commit to the divergence is only reported,
// because the instability grows out of the noise after a varying time and
// has no onset to hold a detection limit against.
static void persistent_fault_run(Bench& b) {
  LinkSetup l;
  RecSettings s;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  const uint32_t promoted = wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");

  const uint32_t live = b.read(sreg::kFfeStepLive);
  const uint32_t floor = (live >> 8) & 0x1F;
  b.check(floor >= 4, "FFE_FLOOR below 4");
  const uint32_t faulty = (live & ~0x1F00u) | ((floor - 4) << 8);
  irq_only(b, log, reg::kIrqRollback);
  const int64_t fault_cycle = static_cast<int64_t>(b.cycle);
  b.write(sreg::kFfeStep, faulty);
  b.write(reg::kCommit, 1);
  b.run(8);
  b.check(b.read(sreg::kFfeStepLive) == faulty, "FFE_STEP_LIVE does not hold the faulty step");

  const uint64_t limit = b.options.long_run ? 400000 : 60000;
  run_until(b, [&] { return log.irq >= 0 || log.fr_req >= 0; }, limit * strobe_period(l.rate), "divergence of the faulty FFE step");
  const double elapsed = static_cast<double>(std::max(log.irq, log.fr_req) - fault_cycle) * symbols_per_clock(l.rate);
  b.figure("fault_to_divergence", elapsed, "symbols");
  b.check(log.irq >= 0, "fr_req_o rose before any rollback");

  const int64_t declared = log.irq - 3;
  const int64_t bound = 4 * (static_cast<int64_t>(s.episode_limit) * 256 + 1) + 8;
  run_until(b, [&] { return log.fr_req >= 0; }, static_cast<uint64_t>(bound + 64), "fr_req_o after the first divergence");
  b.figure("rollback_to_fr_req", static_cast<double>(log.fr_req - declared), "cycles");
  b.figure("bound", static_cast<double>(bound), "cycles");
  b.figure("rollbacks_before_request", read_counter(b, reg::kRollbackCnt), "");
  b.figure("promotions_before_request", read_counter(b, reg::kSnapPromoteCnt) - promoted, "");
  b.check(log.fr_req - declared <= bound, "fr_req_o rose " + std::to_string(log.fr_req - declared) + " cycles after the divergence, bound " +
                                              std::to_string(bound));
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT " + std::to_string(read_counter(b, reg::kRollbackCnt)) + " at the request");
  b.check(read_counter(b, reg::kFastRetrainCnt) == 1, "FAST_RETRAIN_CNT not 1");
  b.run_strobes(4096);
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "a second rollback followed the fast-retrain request");
}

TB_TEST(persistent_fault) { persistent_fault_run(b); }

// The same case with the seed of its row, for which the faulty step stays
// quiet for several thousand symbols after the rollback. The divergence that
// follows must still raise the request, not a second rollback.
TB_TEST(persistent_fault_latent) { persistent_fault_run(b); }

// A fault that comes back after the rollback, once the restored set has been
// promoted. Within EPISODE_LIMIT * 256 strobes of the rollback the second
// divergence must raise the fast-retrain request, and after that window it
// rolls back again.
static void recurring_run(Bench& b, bool expired) {
  LinkSetup l;
  RecSettings s;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  const uint32_t promoted = wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");

  irq_only(b, log, reg::kIrqRollback);
  corrupt_cursor(b, 0);
  run_until(b, [&] { return log.irq >= 0; }, 65536, "first ROLLBACK interrupt");
  const uint64_t rollback = log.irq_strobes;
  const uint64_t window = static_cast<uint64_t>(s.episode_limit) * 256;
  wait_count(b, reg::kSnapPromoteCnt, promoted + 1, 2 * window, "promotion after the rollback", 256);
  const uint32_t status = b.read(reg::kRecStatus);
  b.check(rec_state(status) == reg::kStateWatch && !(status & reg::kRecEpisode), "REC_STATUS " + hex(status) + " after the promotion");
  const double promoted_after = static_cast<double>(b.strobes - rollback);
  b.figure("rollback_to_promotion", promoted_after, "strobes");
  if (expired) {
    b.run_strobes(window + 512 - std::min<uint64_t>(window, b.strobes - rollback));
  } else {
    b.check(b.strobes - rollback + 1024 < window, "promotion only " + std::to_string(window - (b.strobes - rollback)) +
                                                      " strobes before the rollback stops being recent");
  }

  irq_only(b, log, reg::kIrqRollback);
  const uint64_t second = b.strobes;
  corrupt_cursor(b, 0);
  run_until(b, [&] { return log.irq >= 0 || log.fr_req >= 0; }, 65536, "second divergence");
  b.run(64);
  b.figure("rollback_to_second_fault", static_cast<double>(second - rollback), "strobes");
  if (expired) {
    b.check(log.irq >= 0 && log.fr_req < 0, "the divergence after the window did not roll back");
    b.check(read_counter(b, reg::kRollbackCnt) == 2, "ROLLBACK_CNT not 2");
  } else {
    b.check(log.fr_req >= 0 && log.irq < 0, "the divergence within the window did not go to the fast-retrain request");
    b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1");
    b.check(read_counter(b, reg::kFastRetrainCnt) == 1, "FAST_RETRAIN_CNT not 1");
  }
}

TB_TEST(recurring_fault) { recurring_run(b, false); }
TB_TEST(recurring_fault_expired) { recurring_run(b, true); }

// AWGN rising slowly in power while the link stays in DATA. Snapshots keep
// being promoted during the ramp. The reference must never rise, so the
// drift is declared a divergence once the MSE passes twice the reference.
TB_TEST(slow_drift) {
  LinkSetup l;
  RecSettings s;
  const CaseFile c = link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion");
  b.run_strobes(512);

  std::array<uint32_t, kPairs> ref_start{};
  for (int p = 0; p < kPairs; ++p) ref_start[p] = ref_reg(b, p);
  const uint32_t promoted_start = read_counter(b, reg::kSnapPromoteCnt);
  irq_only(b, log, reg::kIrqRollback);

  // noise power grows by its starting value every `step` strobes
  const double sigma0 = c.channel.noise_rms;
  const uint64_t ramp_start = b.strobes;
  const double step = 16384.0;
  log.extra = [&](Bench& bench) {
    const double t = static_cast<double>(bench.strobes - ramp_start) / step;
    bench.channel.noise_rms = sigma0 * std::sqrt(1.0 + t);
  };

  std::array<uint32_t, kPairs> ref_last = ref_start;
  const uint64_t limit = 200000;
  while (log.irq < 0 && log.fr_req < 0) {
    b.check(b.strobes - ramp_start < limit, "no divergence within " + std::to_string(limit) + " strobes of the noise ramp");
    b.run_strobes(256);
    for (int p = 0; p < kPairs; ++p) {
      const uint32_t r = ref_reg(b, p);
      b.check(r <= ref_last[p], "MSE_REF of pair " + std::to_string(p) + " rose from " + std::to_string(ref_last[p]) + " to " + std::to_string(r));
      ref_last[p] = r;
    }
  }
  const double detect_strobes = static_cast<double>(b.strobes - ramp_start);
  uint32_t mse_at_detect = 0;
  int worst = 0;
  double ratio = 0.0;
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t m = mse_reg(b, p);
    if (static_cast<double>(m) / std::max<uint32_t>(ref_last[p], 1) > ratio) {
      ratio = static_cast<double>(m) / std::max<uint32_t>(ref_last[p], 1);
      mse_at_detect = m;
      worst = p;
    }
  }
  const uint32_t promoted = read_counter(b, reg::kSnapPromoteCnt) - promoted_start;
  b.figure("ramp_strobes_to_divergence", detect_strobes, "strobes");
  b.figure("noise_rms_at_divergence", b.channel.noise_rms, "LSB");
  b.figure("promotions_during_ramp", promoted, "");
  b.figure("mse_ref_start_pair" + std::to_string(worst), ref_start[worst], "2^-14 level^2");
  b.figure("mse_ref_end_pair" + std::to_string(worst), ref_last[worst], "2^-14 level^2");
  b.figure("mse_at_divergence_pair" + std::to_string(worst), mse_at_detect, "2^-14 level^2");
  b.figure("mse_over_reference", ratio, "");
  b.check(promoted >= 2, "only " + std::to_string(promoted) + " promotions during the ramp, the drift is not slow against the snapshots");
  b.check(log.irq >= 0, "the drift raised fr_req_o without a rollback although a bank was VALID");
  // read after the interrupt, so the estimate can have dipped just below the margin it crossed
  b.check(ratio > 1.9, "no pair near twice its reference at the divergence, largest ratio " + std::to_string(ratio));

  // the restored set does not help against noise, so the episode ends in a request
  const int64_t bound = 4 * (static_cast<int64_t>(s.episode_limit) * 256 + 1) + 8;
  run_until(b, [&] { return log.fr_req >= 0; }, static_cast<uint64_t>(bound + 64), "fr_req_o after the drift divergence");
  b.figure("rollback_to_fr_req", static_cast<double>(log.fr_req - log.irq), "cycles");
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1 at the request");
}

// The saturation rule on its own. Pair 1 delivers no ADC vectors, so each
// of its vectors is flagged, while its FFE taps are written to full scale
// and the unfolded output clamps. Those clamps must not count. Once the
// vectors return, the same clamps are counted and trip the rule long before
// the out-of-margin count, which is set to 2,048 strobes, could.
TB_TEST(sat_rule_flagged) {
  LinkSetup l;
  l.adapt = sreg::kSchedEn;
  RecSettings s;
  s.sat_limit = 4;
  s.div_count = 2048;
  link_up(b, l, s);
  PortLog log;
  watch_ports(b, log);
  wait_count(b, reg::kSnapPromoteCnt, 1, 30000, "first promotion");

  const int p = 1;
  std::array<int32_t, 24> taps{};
  for (int k = 0; k < 24; ++k) taps[k] = coef_signed(b, reg::ffe_word(p, k));
  irq_only(b, log, reg::kIrqRollback | reg::kIrqFastRetrain);
  b.adc_drop = [](int64_t) { return static_cast<uint8_t>(1u << 1); };
  b.run_strobes(128);
  const uint32_t clamps_before = read_counter(b, reg::pair_base(p) + reg::kSatFfe);
  for (int k = 0; k < 24; ++k) b.coef_write(reg::ffe_word(p, k), 0x07FFFFFFu);
  b.run_strobes(2048);
  const uint32_t clamps = read_counter(b, reg::pair_base(p) + reg::kSatFfe) - clamps_before;
  b.figure("flagged_clamp_events", clamps, "");
  b.check(clamps > 8 * s.sat_limit, "only " + std::to_string(clamps) + " FFE clamps on the flagged pair");
  b.check(log.irq < 0, "a divergence was declared from the clamps of flagged vectors");
  b.check(rec_state(b.read(reg::kRecStatus)) == reg::kStateWatch, "recovery left WATCH while the pair was flagged");

  // the same clamps on unflagged vectors
  b.adc_drop = nullptr;
  const int64_t returned = static_cast<int64_t>(b.cycle);
  run_until(b, [&] { return log.irq >= 0; }, 4096 * strobe_period(l.rate), "divergence after the vectors returned");
  const double strobes = static_cast<double>(log.irq - returned) / strobe_period(l.rate);
  b.figure("strobes_to_divergence", strobes, "strobes");
  b.check(strobes < 1024.0, "divergence " + std::to_string(strobes) + " strobes after the vectors returned, not from the saturation rule");
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "the divergence did not roll back");
  wait_reg(b, reg::kRecStatus, [](uint32_t v) { return rec_state(v) != reg::kStateRollback && rec_state(v) != reg::kStateWatch; }, 8192,
           "end of the rollback");
  for (int k = 0; k < 24; ++k)
    b.check(coef_signed(b, reg::ffe_word(p, k)) == taps[k], "FFE tap " + std::to_string(k) + " of pair 1 not restored by the rollback");
}

namespace {

// ============================================================================
// Divergence as a snapshot starts
// ============================================================================

// Static coefficients at 2.5G, where a snapshot of 1,905 words (1,009 in the
// ap build) takes under 500 vectors, so a set whose MSE leaves the margin
// only after some 800 vectors is written completely and must be discarded
// in probation. SNAP_INTERVAL is 64 so the snapshot after a promotion
// follows quickly.
struct PendingOutcome {
  double detect = 0.0;
  uint32_t peak = 0;
  uint32_t ref = 0;
};

// MSE estimate of a pair four time constants after a change, over four reads
double settled_mse(Bench& b, int p) {
  b.run_strobes(kMseSettle / 2);
  double sum = 0.0;
  for (int i = 0; i < 4; ++i) {
    sum += mse_reg(b, p);
    b.run_strobes(64);
  }
  return sum / 4.0;
}

PendingOutcome pending_run(Bench& b, bool ceiling) {
  LinkSetup l;
  l.length = 30;
  l.rate = k2G5;
  l.adapt = sreg::kSchedEn;
  l.settle = 4096;
  RecSettings s;
  s.snap_interval = 64;
  const int p = 0;
  const int tap = 12;
  const uint32_t tap_word = reg::ffe_word(p, tap);
  int32_t tap_original = 0;
  int32_t tap_bad = 0;
  double base = 0.0;

  link_up(b, l, s, [&] {
    if (ceiling) {
      // AWGN scaled so the MSE estimate sits at 26 dB slicer SNR (85/10^2.6 level^2)
      const double target = 85.0 / std::pow(10.0, 2.6) * 16384.0;
      // the folded error grows less than linearly in the noise power, so two secant steps
      double power0 = b.channel.noise_rms * b.channel.noise_rms;
      double m0 = settled_mse(b, p);
      double power1 = 16.0;
      for (int i = 0; i < 2; ++i) {
        b.channel.noise_rms = std::sqrt(power1);
        const double m1 = settled_mse(b, p);
        const double power2 = power1 + (target - m1) * (power1 - power0) / (m1 - m0);
        power0 = power1;
        m0 = m1;
        power1 = power2;
      }
      b.channel.noise_rms = std::sqrt(power1);
      base = settled_mse(b, p);
      b.figure("noise_rms", b.channel.noise_rms, "LSB");
      for (int q = 0; q < kPairs; ++q) b.figure("slicer_snr_pair" + std::to_string(q), db(85.0 * 16384.0, mse_reg(b, q)), "dB");
      b.check(std::fabs(db(target, base)) <= 0.3, "MSE " + std::to_string(base) + " after the noise calibration, target " + std::to_string(target));
      tap_original = coef_signed(b, reg::ffe_word(p, 6));
      tap_bad = diverged_cursor(tap_original);
    } else {
      // tap error giving about 2.8 times the MSE, scaled from one trial error
      base = settled_mse(b, p);
      tap_original = coef_signed(b, tap_word);
      const int32_t cursor = coef_signed(b, reg::ffe_word(p, 6));
      const int32_t trial = cursor / 256;
      b.coef_write(tap_word, static_cast<uint32_t>(tap_original + trial));
      const double added = settled_mse(b, p) - base;
      b.coef_write(tap_word, static_cast<uint32_t>(tap_original));
      b.check(added > 4.0, "trial tap error moved the MSE by only " + std::to_string(added));
      tap_bad = tap_original + static_cast<int32_t>(std::lround(trial * std::sqrt(1.8 * base / added)));
      b.figure("trial_added_mse", added, "2^-14 level^2");
      b.run_strobes(kMseSettle / 2);
    }
  });
  const uint32_t bad_word = ceiling ? reg::ffe_word(p, 6) : tap_word;

  PortLog log;
  watch_ports(b, log);
  wait_count(b, reg::kSnapPromoteCnt, 1, 20000, "first promotion", 8);
  const uint32_t ckpt_promoted = b.read(reg::kCkptStatus);
  const int bank = valid_bank(ckpt_promoted);
  b.check(bank >= 0, "no VALID bank after the promotion");
  const uint32_t done_before = read_counter(b, reg::kSnapDoneCnt);
  const uint32_t promoted_before = read_counter(b, reg::kSnapPromoteCnt);

  irq_only(b, log, reg::kIrqRollback);
  Injection inj;
  inj.cycle = static_cast<int64_t>(b.cycle);
  inj.original = ceiling ? tap_original : coef_signed(b, bad_word);
  b.coef_write(bad_word, static_cast<uint32_t>(tap_bad));

  // the APB write abandons any running snapshot, so one that completes later holds the bad word
  PendingOutcome o;
  while (log.irq < 0) {
    b.check(static_cast<int64_t>(b.cycle) - inj.cycle < 16384 * strobe_period(l.rate), "no rollback within 16,384 strobes");
    b.run_strobes(32);
    o.peak = std::max(o.peak, mse_reg(b, p));
    const uint32_t ckpt = b.read(reg::kCkptStatus);
    b.check(bank_state(ckpt, bank) == reg::kBankValid, "bank " + std::to_string(bank) + " left VALID, CKPT_STATUS " + hex(ckpt));
  }
  o.detect = detection_symbols(log, inj, l.rate);
  o.ref = ref_reg(b, p);
  wait_reg(b, reg::kRecStatus, [](uint32_t v) { return rec_state(v) != reg::kStateRollback && rec_state(v) != reg::kStateWatch; }, 8192,
           "end of the rollback");
  const int32_t restored = coef_signed(b, bad_word);
  const uint32_t ckpt = b.read(reg::kCkptStatus);

  b.figure("base_mse", base, "2^-14 level^2");
  b.figure("bad_set_mse_peak", o.peak, "2^-14 level^2");
  b.figure("mse_ref", o.ref, "2^-14 level^2");
  b.figure("detection", o.detect, "symbols");
  const uint32_t done_after = read_counter(b, reg::kSnapDoneCnt) - done_before;
  b.figure("snapshots_done_after_injection", done_after, "");
  b.check(done_after >= 1, "no snapshot completed after the injection, so the bad set never reached probation");
  b.check(read_counter(b, reg::kSnapPromoteCnt) == promoted_before, "the set written after the injection was promoted");
  b.check(bank_state(ckpt, bank) == reg::kBankValid, "bank " + std::to_string(bank) + " not VALID after the rollback, CKPT_STATUS " + hex(ckpt));
  b.check(restored == inj.original, "tap " + std::to_string(restored) + " after the rollback, the older bank holds " +
                                        std::to_string(inj.original) + " and the pending set held " + std::to_string(tap_bad));
  b.check(read_counter(b, reg::kRollbackCnt) == 1, "ROLLBACK_CNT not 1");
  b.check(log.fr_req < 0, "fr_req_o rose");
  return o;
}

}  // namespace

// A divergence that starts as the snapshot after a promotion starts rolls
// back to the older bank.
TB_TEST(snap_start_divergence) {
  const PendingOutcome o = pending_run(b, false);
  b.check(o.peak > 2 * o.ref, "MSE peak " + std::to_string(o.peak) + " never left the margin of the reference " + std::to_string(o.ref));
}

// At 26 dB slicer SNR the diverged set stays below twice the reference, so
// only the ceiling can catch it, within 4,096 symbols, and the set written
// in that state is never promoted.
TB_TEST(ceiling_26db) {
  const PendingOutcome o = pending_run(b, true);
  const double uniform = 16384.0 / 3.0;  // folded error uniform over one level either side
  b.check(2.0 * o.ref > uniform, "twice the reference " + std::to_string(2 * o.ref) + " below the power of a uniform folded error, " +
                                     "so the case does not need the ceiling");
  b.check(o.peak <= 2 * o.ref, "MSE peak " + std::to_string(o.peak) + " above twice the reference " + std::to_string(o.ref) +
                                   ", so the case does not need the ceiling");
  b.check(o.detect <= 4096.0, "divergence found " + std::to_string(o.detect) + " symbols after the injection, limit 4,096");
}

}  // namespace tb
