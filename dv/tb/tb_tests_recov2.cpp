// ============================================================================
// tb_tests_recov2.cpp : recovery paths, acknowledge, resets and registers
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_regmap.h"
#include "tb_super.h"
#include "tb_tests.h"

namespace tb {

namespace {

const char* const kStateNames[8] = {"IDLE", "WATCH", "ROLLBACK", "VERIFY", "FR_REQ", "READAPT", "FULL", "code 7"};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

std::string state_list(const std::vector<int>& states) {
  std::string text;
  for (int s : states) text += (text.empty() ? "" : " ") + std::string(kStateNames[s & 7]);
  return text.empty() ? "none" : text;
}

// words of one snapshot, Interface Specification, section 14.2
int snapshot_words() { return kApBuild ? 1009 : 1905; }

uint32_t mse_of(Bench& b, int pair) { return b.read(reg::pair_base(pair) + reg::kMse) & 0xFFFFFF; }

// ============================================================================
// Recovery settings
// ============================================================================

// Short counts so that each path takes a few thousand strobes. PROBATION
// stays below DIV_COUNT + 4096, which then sets the probation length.
struct RecConfig {
  uint32_t mse_ceil      = reg::kMseCeilMax;
  uint32_t div_shift     = 0;
  uint32_t div_count     = 8;
  uint32_t ref_settle    = 8;
  uint32_t sat_window    = 1024;
  uint32_t sat_limit     = 64;
  uint32_t snap_interval = 8;
  uint32_t probation     = 16;
  uint32_t verify        = 64;
  uint32_t verify_settle = 16;
  uint32_t ack_timeout   = 256;
  uint32_t readapt       = 32;
  uint32_t flag_limit    = 8192;
  uint32_t episode_limit = 255;

  uint32_t probation_strobes() const { return std::max(probation, div_count + 4096); }
  uint32_t verify_strobes() const { return std::max(verify, verify_settle + div_count); }
};

// ============================================================================
// Recovery scenario driver
// ============================================================================

class Recovery {
 public:
  explicit Recovery(Bench& bench) : b(bench) {
    b.hook = [this](Bench& x) { sample(x); };
  }
  ~Recovery() { b.hook = nullptr; }

  Bench& b;
  RecConfig config;
  CaseFile link;

  // port history
  std::vector<uint64_t> strobe_cycles;
  std::vector<uint64_t> req_rise;
  std::vector<uint64_t> req_fall;
  std::vector<uint64_t> full_rise;
  std::vector<uint64_t> full_fall;

  // states seen in REC_STATUS since the last mark
  std::vector<int> path;

  // expected event counts
  uint32_t rollbacks = 0;
  uint32_t fast = 0;
  uint32_t full = 0;

  void sample(Bench& x) {
    if (x.out.tx_ready) strobe_cycles.push_back(x.cycle);
    if (x.out.fr_req != req_level_) {
      (x.out.fr_req ? req_rise : req_fall).push_back(x.cycle);
      req_level_ = x.out.fr_req;
    }
    if (x.out.full_retrain != full_level_) {
      (x.out.full_retrain ? full_rise : full_fall).push_back(x.cycle);
      full_level_ = x.out.full_retrain;
    }
  }

  void write_config() {
    const RecConfig& c = config;
    b.write(reg::kRecCeil, (c.div_shift << 16) | c.mse_ceil);
    b.write(reg::kRecDiv, (c.ref_settle << 16) | c.div_count);
    b.write(reg::kRecSat, (c.sat_limit << 16) | c.sat_window);
    b.write(reg::kRecSnap, (c.probation << 16) | c.snap_interval);
    b.write(reg::kRecVerify, (c.verify_settle << 16) | c.verify);
    b.write(reg::kRecRetrain, (c.readapt << 16) | c.ack_timeout);
    b.write(reg::kRecLimit, (c.episode_limit << 16) | c.flag_limit);
  }

  // REC_STATUS, recording state changes
  uint32_t status() {
    const uint32_t s = b.read(reg::kRecStatus);
    const int state = reg::rec_state(s);
    if (path.empty() || path.back() != state) path.push_back(state);
    return s;
  }

  void mark() {
    path.clear();
    status();
  }

  uint32_t wait_state(int state, uint64_t strobes, const std::string& what) {
    const uint64_t end = b.strobes + strobes;
    for (;;) {
      const uint32_t s = status();
      if (reg::rec_state(s) == state) return s;
      if (b.strobes > end)
        b.fail(what + ": " + kStateNames[state] + " not reached within " + std::to_string(strobes) + " strobes, states seen " +
               state_list(path));
    }
  }

  void expect_path(const std::vector<int>& expect, const std::string& what) {
    if (path != expect) b.fail(what + ": states seen " + state_list(path) + ", expected " + state_list(expect));
  }

  void wait_reference() {
    const uint64_t end = b.strobes + config.ref_settle + 64;
    while (!(status() & reg::kRecRefValid))
      if (b.strobes > end) b.fail("REF_VALID not set " + std::to_string(config.ref_settle) + " strobes after WATCH entry");
  }

  void enable() {
    b.write(reg::kAdaptCtrl, reg::kRecEn);
    mark();
    wait_state(reg::kStateWatch, 16, "REC_EN set in DTRK");
  }

  void disable() {
    b.write(reg::kAdaptCtrl, 0);
    wait_state(reg::kStateIdle, 16, "REC_EN cleared");
  }

  // CKPT_STATUS polled until a bank is VALID
  uint32_t wait_valid_bank(const std::string& what) {
    const uint64_t limit = config.probation_strobes() + config.snap_interval + snapshot_words() + 1024;
    const uint64_t end = b.strobes + limit;
    for (;;) {
      const uint32_t s = b.read(reg::kCkptStatus);
      if (reg::bank_state(s, 0) == reg::kBankValid || reg::bank_state(s, 1) == reg::kBankValid) return s;
      if (b.strobes > end) b.fail(what + ": no VALID bank within " + std::to_string(limit) + " strobes, CKPT_STATUS " + hex(s));
    }
  }

  bool valid_bank() {
    const uint32_t s = b.read(reg::kCkptStatus);
    return reg::bank_state(s, 0) == reg::kBankValid || reg::bank_state(s, 1) == reg::kBankValid;
  }

  // MSE_CEIL under every pair's MSE; returns the first cycle it applies in
  uint64_t ceiling_low() {
    b.write(reg::kRecCeil, (config.div_shift << 16) | 1u);
    return b.cycle;
  }

  void ceiling_restore() { b.write(reg::kRecCeil, (config.div_shift << 16) | config.mse_ceil); }

  // cycle of the n-th strobe (n from 1) at or after a cycle
  uint64_t strobe_at(uint64_t from, size_t n) {
    const size_t index = static_cast<size_t>(std::lower_bound(strobe_cycles.begin(), strobe_cycles.end(), from) - strobe_cycles.begin()) + n - 1;
    if (index >= strobe_cycles.size()) b.fail("strobe " + std::to_string(n) + " after cycle " + std::to_string(from) + " not seen yet");
    return strobe_cycles[index];
  }

  size_t strobe_index(uint64_t cycle) {
    const auto it = std::lower_bound(strobe_cycles.begin(), strobe_cycles.end(), cycle);
    if (it == strobe_cycles.end() || *it != cycle) b.fail("cycle " + std::to_string(cycle) + " is not a strobe cycle");
    return static_cast<size_t>(it - strobe_cycles.begin());
  }

  uint64_t strobe_after(uint64_t cycle, size_t strobes) {
    const size_t index = strobe_index(cycle) + strobes;
    if (index >= strobe_cycles.size()) b.fail("strobe bookkeeping ran past the present");
    return strobe_cycles[index];
  }

  // the last edge of a port, with the number of edges so far
  void expect_edge(const std::vector<uint64_t>& edges, size_t count, uint64_t cycle, const std::string& what) {
    while (b.cycle <= cycle) b.step();
    if (edges.size() != count)
      b.fail(what + ": " + std::to_string(edges.size()) + " edges seen, expected " + std::to_string(count));
    if (edges.back() != cycle)
      b.fail(what + " in cycle " + std::to_string(edges.back()) + ", expected from cycle " + std::to_string(cycle));
  }

  // fr_ack_i high for some cycles, starting off a strobe when the rate has
  // more than one clock per strobe; returns the first cycle
  uint64_t acknowledge(int cycles) {
    if (strobe_period(b.rate()) > 1)
      while (strobe_cycles.empty() || b.cycle != strobe_cycles.back() + 1) b.step();
    const uint64_t at = b.cycle;
    b.in.fr_ack = true;
    b.run(static_cast<uint64_t>(cycles));
    b.in.fr_ack = false;
    return at;
  }

  void expect_counts(const std::string& what) {
    const uint32_t seen_rollbacks = read_counter(b, reg::kRollbackCnt);
    const uint32_t seen_fast = read_counter(b, reg::kFastRetrainCnt);
    const uint32_t seen_full = read_counter(b, reg::kFullRetrainCnt);
    if (seen_rollbacks != rollbacks || seen_fast != fast || seen_full != full)
      b.fail(what + ": ROLLBACK_CNT " + std::to_string(seen_rollbacks) + " FAST_RETRAIN_CNT " + std::to_string(seen_fast) +
             " FULL_RETRAIN_CNT " + std::to_string(seen_full) + ", expected " + std::to_string(rollbacks) + " " +
             std::to_string(fast) + " " + std::to_string(full));
  }

  void expect_irq(uint32_t bits, const std::string& what) {
    const uint32_t irq = b.read(reg::kIrqStatus);
    if ((irq & bits) != bits) b.fail(what + ": IRQ_STATUS " + hex(irq) + " lacks " + hex(bits & ~irq));
  }

 private:
  bool req_level_ = false;
  bool full_level_ = false;
};

// ============================================================================
// Link
// ============================================================================

// 30 m case in DATA with every loop and every adaptation off, so the
// coefficient set holds still and a restored set equals the saved one. The
// MSE estimate starts from 0 and is given three time constants of 2,048
// symbols, so the reference taken later sits within 5 % of the settled value.
void link_up(Recovery& r, int rate) {
  Bench& b = r.b;
  r.link = load_case(b, 30, rate);
  bring_up(b, rate);
  use_channel(b, r.link, false);
  b.coef_load_case(r.link, kApBuild);
  enter_data(b, r.link, true);
  b.run_strobes(3 * 2048 / kLanes);
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t mse = mse_of(b, p);
    b.figure("link_mse_pair" + std::to_string(p), mse, "2^-14 level^2");
    if (mse < 2 || mse > reg::kMseCeilMax / 4)
      b.fail("pair " + std::to_string(p) + " MSE " + std::to_string(mse) + " on the 30 m link, the scenario needs 2 to " +
             std::to_string(reg::kMseCeilMax / 4));
  }
}

// The unwrapped phase of every pair is put exactly on the one-symbol limit,
// so the first loop update that moves it down by one step of 2^-12 code
// crosses. The phase word stays where it was. On a settled link the
// detector error is far below 2^11, so the default shifts round every update
// to 0: KP and KO are set to 0 here, which moves the phase by a few hundredths
// of a code per update. An update that moves up leaves the phase inside, so
// the placement is repeated a few times.
void timing_failure(Recovery& r) {
  Bench& b = r.b;
  b.in.master = true;
  b.write(reg::kTimLimit, 1);
  b.write(reg::kTimStep, 20u << 8);
  b.write(reg::kCommit, 1);
  b.run(8);
  std::vector<uint32_t> before(kPairs);
  for (int p = 0; p < kPairs; ++p) before[p] = read_counter(b, reg::pair_base(p) + reg::kTlossCnt);

  r.mark();
  int attempts = 0;
  for (; attempts < 8 && reg::rec_state(r.status()) != reg::kStateFrReq; ++attempts) {
    b.write(reg::kCtrl, 0);
    const int64_t common = static_cast<int32_t>(b.coef_read(reg::kPhaseWord));
    for (int p = 0; p < kPairs; ++p) b.coef_write(reg::offset_word(p), static_cast<uint32_t>(-1024 * 4096 - common));
    b.write(reg::kCtrl, reg::kCtrlTim);
    const uint64_t end = b.strobes + 200;
    while (b.strobes < end && reg::rec_state(r.status()) != reg::kStateFrReq) continue;
  }
  b.write(reg::kCtrl, 0);
  b.figure("timing_loss_attempts", attempts, "");
  r.wait_state(reg::kStateFrReq, 64, "failure by timing loss");
  r.fast++;
  r.expect_path({reg::kStateWatch, reg::kStateFrReq}, "failure by timing loss");

  int lost = 0;
  for (int p = 0; p < kPairs; ++p) lost += read_counter(b, reg::pair_base(p) + reg::kTlossCnt) > before[p];
  b.check(lost > 0, "FR_REQ entered with no timing-loss event counted");
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t ref = b.read(reg::pair_base(p) + reg::kMseRef) & 0xFFFFFF;
    const uint32_t mse = mse_of(b, p);
    b.check(ref > 0 && mse <= ref + (ref >> r.config.div_shift),
            "pair " + std::to_string(p) + " MSE " + std::to_string(mse) + " out of margin of MSE_REF " + std::to_string(ref) +
                " at the timing-loss failure");
  }
  b.write(reg::kTimLimit, 2);
  b.write(reg::kTimStep, 0x000E140C);
  b.write(reg::kCommit, 1);
}

}  // namespace

// ============================================================================
// Every recovery path at one rate
// ============================================================================

static void paths_run(Bench& b, int rate) {
  Recovery r(b);
  const RecConfig& c = r.config;
  link_up(r, rate);
  r.write_config();
  b.write(reg::kIrqStatus, reg::kIrqAll);
  b.write(reg::kIrqEnable, reg::kIrqAll);
  r.enable();

  // divergence with no VALID bank: fast retrain without rollback
  r.wait_reference();
  r.mark();
  uint64_t from = r.ceiling_low();
  r.wait_state(reg::kStateFrReq, c.div_count + 64, "divergence with no VALID bank");
  r.fast++;
  r.expect_path({reg::kStateWatch, reg::kStateFrReq}, "divergence with no VALID bank");
  r.expect_edge(r.req_rise, 1, r.strobe_at(from, c.div_count) + 1, "fr_req_o rise on the divergence");
  b.check(!r.valid_bank(), "a bank VALID before any promotion");
  r.expect_irq(reg::kIrqFastRetrain, "divergence with no VALID bank");
  b.check(b.out.irq, "irq_o low with FAST_RETRAIN set and enabled");
  r.expect_counts("divergence with no VALID bank");

  // acknowledge, then READAPT within margin back to WATCH
  r.ceiling_restore();
  r.mark();
  uint64_t ack = r.acknowledge(1);
  r.expect_edge(r.req_fall, 1, ack + 1, "fr_req_o fall on the acknowledge");
  r.wait_state(reg::kStateWatch, c.readapt + 64, "READAPT within margin");
  r.expect_path({reg::kStateFrReq, reg::kStateReadapt, reg::kStateWatch}, "READAPT within margin");

  // snapshot, probation and promotion
  r.wait_valid_bank("first promotion");
  b.check(read_counter(b, reg::kSnapDoneCnt) >= 1, "VALID bank with SNAP_DONE_CNT 0");
  b.check(read_counter(b, reg::kSnapPromoteCnt) >= 1, "VALID bank with SNAP_PROMOTE_CNT 0");
  r.expect_irq(reg::kIrqSnapPromoted, "first promotion");
  b.check(!(r.status() & reg::kRecEpisode), "episode flag set after a promotion");

  // Words of the restored set changed by one LSB beforehand, so the rollback
  // must write them back. The changes are too small to move the MSE. The
  // first bus write falls into the next snapshot and abandons it.
  const std::vector<uint32_t> words = {reg::echo_word(0, 5), reg::ffe_word(3, 23), reg::kIntegWord};
  std::vector<uint32_t> saved;
  for (uint32_t w : words) saved.push_back(b.coef_read(w));
  const uint32_t abandoned = read_counter(b, reg::kSnapAbandonCnt);
  const uint64_t snap_end = b.strobes + c.snap_interval + 64;
  while (!(b.read(reg::kCkptStatus) & reg::kCkptSnapRunning))
    if (b.strobes > snap_end) b.fail("no snapshot after the first promotion");
  for (size_t i = 0; i < words.size(); ++i) b.coef_write(words[i], saved[i] + 1);
  b.check(read_counter(b, reg::kSnapAbandonCnt) > abandoned, "snapshot not abandoned by a bus write");
  r.expect_irq(reg::kIrqSnapAbandoned, "snapshot abandoned by a bus write");

  // rollback, verify window within margin, WATCH with the episode flag set
  r.mark();
  from = r.ceiling_low();
  r.wait_state(reg::kStateRollback, c.div_count + 64, "divergence with a VALID bank");
  const uint64_t rollback_entry = r.strobe_at(from, c.div_count);
  r.rollbacks++;
  r.ceiling_restore();
  const uint32_t verify_status = r.wait_state(reg::kStateVerify, snapshot_words() + 64, "rollback");
  b.check((verify_status & reg::kRecEpisode) != 0, "episode flag clear in VERIFY");
  r.wait_state(reg::kStateWatch, c.verify_strobes() + 64, "verify window within margin");
  r.expect_path({reg::kStateWatch, reg::kStateRollback, reg::kStateVerify, reg::kStateWatch}, "rollback within margin");
  b.check((r.status() & reg::kRecEpisode) != 0, "episode flag clear after the rollback");
  for (size_t i = 0; i < words.size(); ++i) {
    const uint32_t seen = b.coef_read(words[i]);
    if (seen != saved[i]) b.fail("word " + hex(words[i]) + " reads " + hex(seen) + " after the rollback, saved " + hex(saved[i]));
  }
  r.expect_irq(reg::kIrqRollback, "rollback");
  b.check(r.req_rise.size() == 1, "fr_req_o rose on a rollback");
  r.expect_counts("rollback within margin");

  // episode limit in WATCH: the timer starts at the rollback entry
  const size_t entry_index = r.strobe_index(rollback_entry);
  const uint32_t limit = static_cast<uint32_t>((r.strobe_cycles.size() - entry_index) / 256 + 2);
  b.check(limit <= 255, "rollback and verify window too long for the episode limit");
  r.mark();
  b.write(reg::kRecLimit, (limit << 16) | c.flag_limit);
  r.wait_state(reg::kStateFrReq, 3 * 256, "episode limit");
  r.fast++;
  b.write(reg::kRecLimit, (c.episode_limit << 16) | c.flag_limit);
  r.expect_path({reg::kStateWatch, reg::kStateFrReq}, "episode limit");
  b.check(entry_index + limit * 256u < r.strobe_cycles.size(), "episode limit bookkeeping");
  r.expect_edge(r.req_rise, 2, r.strobe_cycles[entry_index + limit * 256u] + 1, "fr_req_o rise on the episode limit");
  r.expect_counts("episode limit");

  // acknowledge, READAPT, WATCH with the episode flag still set
  r.mark();
  ack = r.acknowledge(1);
  r.expect_edge(r.req_fall, 2, ack + 1, "fr_req_o fall on the second acknowledge");
  r.wait_state(reg::kStateWatch, c.readapt + 64, "READAPT after the episode limit");
  r.expect_path({reg::kStateFrReq, reg::kStateReadapt, reg::kStateWatch}, "READAPT after the episode limit");
  b.check((r.status() & reg::kRecEpisode) != 0, "episode flag cleared without a promotion");

  // divergence with the episode flag set: fast retrain, no acknowledge, FULL
  r.mark();
  from = r.ceiling_low();
  r.wait_state(reg::kStateFrReq, c.div_count + 64, "divergence with the episode flag set");
  r.fast++;
  const uint64_t request = r.strobe_at(from, c.div_count);
  r.expect_edge(r.req_rise, 3, request + 1, "fr_req_o rise on the divergence with the episode flag set");
  r.wait_state(reg::kStateFull, c.ack_timeout + 64, "acknowledge time-out");
  r.full++;
  r.expect_path({reg::kStateWatch, reg::kStateFrReq, reg::kStateFull}, "divergence with the episode flag set");
  const uint64_t timeout = r.strobe_after(request, c.ack_timeout) + 1;
  r.expect_edge(r.req_fall, 3, timeout, "fr_req_o fall on the acknowledge time-out");
  r.expect_edge(r.full_rise, 1, timeout + 1, "full_retrain_o rise on FULL");
  b.check(r.valid_bank(), "VALID bank lost outside IDLE");
  r.expect_irq(reg::kIrqFullRetrain, "FULL");
  r.expect_counts("acknowledge time-out");

  // REC_EN clear: IDLE, banks invalidated, full_retrain_o held
  r.ceiling_restore();
  r.disable();
  b.run(8);
  b.expect_read(reg::kCkptStatus, 0, "CKPT_STATUS after the exit to IDLE");
  b.expect_read(reg::kRecStatus, 0, "REC_STATUS after the exit to IDLE");
  for (int p = 0; p < kPairs; ++p) b.expect_read(reg::pair_base(p) + reg::kMseRef, 0, "MSE_REF in IDLE");
  b.check(b.out.full_retrain, "full_retrain_o fell on the exit to IDLE in DATA");

  // second promotion, rollback, divergence in the verify window
  r.enable();
  r.wait_valid_bank("second promotion");
  r.mark();
  r.ceiling_low();
  r.wait_state(reg::kStateRollback, c.div_count + 64, "second divergence with a VALID bank");
  r.rollbacks++;
  r.wait_state(reg::kStateFrReq, snapshot_words() + c.verify_strobes() + 64, "divergence in the verify window");
  r.fast++;
  r.expect_path({reg::kStateWatch, reg::kStateRollback, reg::kStateVerify, reg::kStateFrReq}, "divergence in the verify window");
  r.expect_counts("divergence in the verify window");

  // READAPT out of margin ends in FULL; full_retrain_o is already high
  r.mark();
  r.acknowledge(1);
  r.wait_state(reg::kStateFull, c.readapt + 64, "READAPT out of margin");
  r.full++;
  r.expect_path({reg::kStateFrReq, reg::kStateReadapt, reg::kStateFull}, "READAPT out of margin");
  b.check(r.full_rise.size() == 1 && b.out.full_retrain, "full_retrain_o not held through the second FULL");
  r.expect_counts("READAPT out of margin");

  // failure by timing loss, every pair within margin
  r.ceiling_restore();
  r.disable();
  r.enable();
  r.wait_reference();
  timing_failure(r);
  b.check(!r.valid_bank(), "VALID bank after the exit to IDLE");
  r.expect_irq(reg::kIrqTimingLoss | reg::kIrqFastRetrain, "failure by timing loss");
  r.expect_counts("failure by timing loss");

  // QUIET drops both requests and returns to IDLE
  b.set_mode(kQuiet);
  const uint64_t quiet = b.cycle;
  b.run_strobes(2);
  b.run(4);
  r.expect_edge(r.full_fall, 1, r.strobe_at(quiet, 1) + 1, "full_retrain_o fall on QUIET");
  r.expect_edge(r.req_fall, r.req_rise.size(), r.strobe_at(quiet, 1) + 1, "fr_req_o fall on QUIET");
  b.expect_read(reg::kRecStatus, 0, "REC_STATUS in QUIET");
  b.expect_read(reg::kCkptStatus, 0, "CKPT_STATUS in QUIET");

  // status bits of the run cleared by writing ones
  const uint32_t bits = reg::kIrqSnapPromoted | reg::kIrqSnapAbandoned | reg::kIrqRollback | reg::kIrqFastRetrain |
                        reg::kIrqFullRetrain | reg::kIrqTimingLoss;
  r.expect_irq(bits, "end of the run");
  b.write(reg::kIrqStatus, bits);
  b.check((b.read(reg::kIrqStatus) & bits) == 0, "recovery status bits not cleared by writing ones");

  // counters of the run, a write without pstrb_i[0] keeps them
  for (uint16_t addr : {reg::kSnapDoneCnt, reg::kSnapPromoteCnt, reg::kRollbackCnt, reg::kFastRetrainCnt, reg::kFullRetrainCnt}) {
    const uint32_t count = read_counter(b, addr);
    b.check(count > 0, "counter " + hex(addr) + " zero at the end of the run");
    b.check(!b.apb(true, addr, 0, 0xE).error, "counter write without pstrb_i[0] refused");
    b.check(read_counter(b, addr) == count, "counter " + hex(addr) + " changed by a write without pstrb_i[0]");
    b.write(addr, 0);
    b.check(read_counter(b, addr) == 0, "counter " + hex(addr) + " not cleared by a write");
  }
  b.figure("rollbacks", r.rollbacks, "");
  b.figure("fast_retrains", r.fast, "");
  b.figure("full_retrains", r.full, "");
}

TB_TEST(recov_paths_10g) { paths_run(b, k10G); }
TB_TEST(recov_paths_5g) { paths_run(b, k5G); }
TB_TEST(recov_paths_2g5) { paths_run(b, k2G5); }

// ============================================================================
// Rollback command in the flush cycle of a rate change
// ============================================================================

// A divergence with no VALID bank never enters ROLLBACK (section 15.4), and
// a VALID bank seen by the supervisor stays VALID until its rb_start is
// taken, so rb_empty cannot be raised at the top level. The nearest case is
// the one of section 14.7: the divergence is declared at the strobe D that
// samples a new rate, so the rb_start of the ROLLBACK entry falls in the
// flush cycle D + 1 with a VALID bank. It starts nothing and raises nothing.
// The flush returns the state to IDLE and invalidates both banks. ROLLBACK
// and FULL_RETRAIN are counted, fr_req_o stays low, full_retrain_o rises at
// the end of D + 2, and words changed after the snapshot keep their values.
static void rollback_flush(Bench& b) {
  Recovery r(b);
  const RecConfig& c = r.config;
  const int rate = single_clock_rate();
  const int new_rate = k2G5;
  link_up(r, rate);
  r.write_config();
  b.write(reg::kIrqStatus, reg::kIrqAll);
  r.enable();
  r.wait_valid_bank("promotion before the divergence");

  const std::vector<uint32_t> words = {reg::echo_word(1, 7), reg::ffe_word(2, 20), reg::kIntegWord};
  std::vector<uint32_t> changed;
  for (uint32_t w : words) changed.push_back(b.coef_read(w) + 1);
  for (size_t i = 0; i < words.size(); ++i) b.coef_write(words[i], changed[i]);
  b.check(r.valid_bank(), "VALID bank lost before the divergence");

  // one strobe per clock, so the count reaches DIV_COUNT in from + DIV_COUNT - 1
  const uint64_t from = r.ceiling_low();
  const uint64_t divergence = from + c.div_count - 1;
  int last_rate = b.rate();
  const auto base = b.hook;
  b.hook = [&](Bench& x) {
    base(x);
    if (x.rate() != last_rate) {
      last_rate = x.rate();
      for (auto& thp : x.tx_thp) thp.clear();
    }
  };
  while (b.cycle < divergence) b.step();
  b.set_rate(new_rate);
  while (b.cycle < divergence + 16) b.step();
  b.check(b.rate() == new_rate, "rate change not taken at the divergence strobe");
  b.check(r.strobe_index(divergence) + 1 < r.strobe_cycles.size() && r.strobe_cycles[r.strobe_index(divergence) + 1] == divergence + 2,
          "no flush cycle after the divergence strobe");

  b.expect_read(reg::kRecStatus, 0, "REC_STATUS after the flush");
  b.expect_read(reg::kCkptStatus, 0, "CKPT_STATUS after the flush");
  b.check(r.req_rise.empty(), "fr_req_o rose");
  b.check(r.full_rise.size() == 1, "full_retrain_o rose " + std::to_string(r.full_rise.size()) + " times");
  b.check(r.full_rise[0] == divergence + 3, "full_retrain_o rose in D + " + std::to_string(r.full_rise[0] - divergence) +
                                                ", expected D + 3");
  r.rollbacks = 1;
  r.full = 1;
  r.expect_counts("rollback command in the flush cycle");
  for (uint16_t addr : {reg::kEccCorrCnt, reg::kEccUncorrCnt})
    b.check(read_counter(b, addr) == 0, "ECC counter " + hex(addr) + " counted in a rollback that never started");
  r.expect_irq(reg::kIrqRollback | reg::kIrqFullRetrain, "rollback command in the flush cycle");
  for (size_t i = 0; i < words.size(); ++i) {
    const uint32_t seen = b.coef_read(words[i]);
    if (seen != changed[i]) b.fail("word " + hex(words[i]) + " reads " + hex(seen) + ", written " + hex(changed[i]) +
                                   ": a rollback wrote it back");
  }
  b.hook = base;
  b.figure("full_retrain_after_divergence", static_cast<double>(r.full_rise[0] - divergence), "cycles");
}

TB_TEST(recov_rollback_flush) { rollback_flush(b); }
TB_TEST(recov_rollback_flush_ap) { rollback_flush(b); }

// ============================================================================
// Rollback write cycles at the ports
// ============================================================================

// The timing offsets OF[0] and OF[3] are moved by one phase code after the
// promotion, and the divergence is declared at strobe D (one strobe per
// clock). The rb_start goes out in t = D + 1, the write of word k is granted
// in t + 3 + k with no window traffic, is on the bus in t + 4 + k and lands
// at the end of t + 5 + k, so phase_o of the pair shows the restored offset
// from t + 6 + k. OF[p] is the last word of pair p in section 14.2.
static void rollback_cycles(Bench& b) {
  Recovery r(b);
  const RecConfig& c = r.config;
  link_up(r, single_clock_rate());
  r.write_config();
  r.enable();
  r.wait_valid_bank("promotion before the divergence");

  const int per_pair = (kApBuild ? 128 : 256) + 3 * (kApBuild ? 32 : 64) + 28;
  const int pairs[2] = {0, 3};
  uint16_t restored[2];
  uint64_t changed[2] = {0, 0};
  for (int i = 0; i < 2; ++i) {
    const uint32_t offset = b.coef_read(reg::offset_word(pairs[i]));
    b.coef_write(reg::offset_word(pairs[i]), offset + 4096u);
    restored[i] = static_cast<uint16_t>(((offset + static_cast<uint32_t>(b.coef_read(reg::kPhaseWord))) >> 12) & 0x3FF);
  }
  b.run(8);
  for (int i = 0; i < 2; ++i) b.check(b.out.phase[pairs[i]] != restored[i], "phase_o did not move with the offset");

  const uint64_t from = r.ceiling_low();
  const uint64_t start = from + c.div_count;
  const auto base = b.hook;
  b.hook = [&](Bench& x) {
    base(x);
    for (int i = 0; i < 2; ++i)
      if (changed[i] == 0 && x.cycle > start && x.out.phase[pairs[i]] == restored[i]) changed[i] = x.cycle;
  };
  r.wait_state(reg::kStateRollback, c.div_count + 64, "divergence with a VALID bank");
  r.ceiling_restore();
  r.wait_state(reg::kStateVerify, snapshot_words() + 64, "rollback");
  for (int i = 0; i < 2; ++i) {
    const uint64_t expect = start + 6 + static_cast<uint64_t>(pairs[i] * per_pair + per_pair - 1);
    const std::string what = "OF[" + std::to_string(pairs[i]) + "]";
    b.check(changed[i] != 0, what + " never restored on phase_o");
    b.check(changed[i] == expect, what + " restored on phase_o in t + " + std::to_string(changed[i] - start) + ", expected t + " +
                                      std::to_string(expect - start));
  }
  b.figure("restored_offset_after_rb_start", static_cast<double>(changed[0] - start) - (per_pair - 1), "cycles");
  b.hook = base;
}

TB_TEST(recov_rollback_cycles) { rollback_cycles(b); }
TB_TEST(recov_rollback_cycles_ap) { rollback_cycles(b); }

// ============================================================================
// Preset and tap writes during a snapshot
// ============================================================================

// The presets are not saved, so window writes to them leave a running
// snapshot to complete and be counted, while a tap write still abandons the
// next one (Interface Specification, section 14.5). The first and last preset
// of each range are written, on different pairs, and read back afterwards.
static void snap_preset(Bench& b) {
  Recovery r(b);
  const RecConfig& c = r.config;
  link_up(r, single_clock_rate());
  r.write_config();
  r.enable();
  r.wait_reference();

  const std::vector<uint32_t> presets = {reg::ffe_preset_word(0, 0), reg::ffe_preset_word(1, 23),
                                         reg::dfe_preset_word(2, 1), reg::dfe_preset_word(3, 48)};
  std::vector<uint32_t> values;
  for (size_t i = 0; i < presets.size(); ++i) values.push_back(static_cast<uint32_t>(b.rng() % (1u << 20)) + 1);
  const uint32_t done = read_counter(b, reg::kSnapDoneCnt);
  const uint32_t abandoned = read_counter(b, reg::kSnapAbandonCnt);

  // preset writes inside the first snapshot
  const uint64_t start_end = b.strobes + c.snap_interval + 256;
  while (!(b.read(reg::kCkptStatus) & reg::kCkptSnapRunning))
    if (b.strobes > start_end) b.fail("no snapshot started after the reference");
  const uint64_t first_write = b.cycle;
  for (size_t i = 0; i < presets.size(); ++i) b.coef_write(presets[i], values[i]);
  b.run(4);
  const uint32_t during = b.read(reg::kCkptStatus);
  b.check((during & reg::kCkptSnapRunning) != 0, "snapshot no longer running after the preset writes, CKPT_STATUS " + hex(during));
  b.figure("preset_writes_cycles", static_cast<double>(b.cycle - first_write), "cycles");

  const uint64_t done_end = b.strobes + snapshot_words() + 256;
  while (read_counter(b, reg::kSnapDoneCnt) == done)
    if (b.strobes > done_end) b.fail("snapshot with preset writes not completed within " + std::to_string(snapshot_words() + 256) + " strobes");
  b.check(read_counter(b, reg::kSnapDoneCnt) == done + 1, "SNAP_DONE_CNT not incremented once");
  b.check(read_counter(b, reg::kSnapAbandonCnt) == abandoned, "a preset write abandoned the snapshot");
  for (size_t i = 0; i < presets.size(); ++i) {
    const uint32_t seen = b.coef_read(presets[i]);
    b.check(seen == values[i], "preset " + hex(presets[i]) + " reads " + hex(seen) + ", written " + hex(values[i]));
  }

  // a tap write, with the value it holds, inside the next snapshot
  r.wait_valid_bank("promotion of the snapshot with preset writes");
  const uint32_t tap = reg::echo_word(1, 5);
  const uint32_t tap_value = b.coef_read(tap);
  const uint64_t next_end = b.strobes + c.snap_interval + 256;
  while (!(b.read(reg::kCkptStatus) & reg::kCkptSnapRunning))
    if (b.strobes > next_end) b.fail("no snapshot after the promotion");
  const uint32_t done_before = read_counter(b, reg::kSnapDoneCnt);
  b.coef_write(tap, tap_value);
  b.run(4);
  b.check(read_counter(b, reg::kSnapAbandonCnt) == abandoned + 1, "the tap write did not abandon the snapshot");
  b.check(read_counter(b, reg::kSnapDoneCnt) == done_before, "the snapshot with a tap write completed");
  r.expect_irq(reg::kIrqSnapAbandoned, "snapshot with a tap write");
}

TB_TEST(recov_snap_preset) { snap_preset(b); }
TB_TEST(recov_snap_preset_ap) { snap_preset(b); }

// ============================================================================
// One pair's ADC stuck invalid in DATA
// ============================================================================

// Every vector of the pair is a zero vector flagged as impulse. The flagged
// count exceeds FLAG_LIMIT at the (FLAG_LIMIT + 1)-th flagged strobe, the
// first of which holds the first missing vector at the slicer output 20
// clocks after its ADC strobe.
static void stuck_adc(Bench& b, int rate) {
  Recovery r(b);
  r.config.flag_limit = 40;
  r.config.ack_timeout = 4096;
  link_up(r, rate);
  r.write_config();
  r.enable();
  r.wait_valid_bank("promotion before the fault");

  const int pair = 2;
  uint64_t first = 0;
  b.adc_drop = [&](int64_t) -> uint8_t {
    if (first == 0) first = b.cycle;
    return static_cast<uint8_t>(1u << pair);
  };
  r.mark();
  r.wait_state(reg::kStateFrReq, r.config.flag_limit + 64, "failure by receive flags");
  r.fast++;
  r.expect_path({reg::kStateWatch, reg::kStateFrReq}, "failure by receive flags");
  const uint64_t expect = first + 20 + r.config.flag_limit * static_cast<uint64_t>(strobe_period(rate)) + 1;
  r.expect_edge(r.req_rise, 1, expect, "fr_req_o rise on the flag failure");
  b.check(r.valid_bank(), "VALID bank lost on a failure");
  r.expect_counts("failure by receive flags");
  b.check(read_counter(b, reg::pair_base(pair) + reg::kAdcMiss) > r.config.flag_limit, "missing vectors not counted");
  b.adc_drop = nullptr;
  b.figure("request_cycles_after_first_miss", static_cast<double>(expect - first), "cycles");
}

TB_TEST(recov_stuck_adc) { stuck_adc(b, kApBuild ? k5G : k10G); }

// ============================================================================
// Acknowledge protocol
// ============================================================================

static void ack_run(Bench& b, int rate) {
  Recovery r(b);
  const RecConfig& c = r.config;
  r.config.ack_timeout = 48;
  link_up(r, rate);
  r.write_config();
  b.write(reg::kIrqStatus, reg::kIrqAll);
  b.write(reg::kIrqEnable, reg::kIrqAckIgnored);
  uint32_t ignored = 0;
  auto expect_ignored = [&](const std::string& what) {
    b.run(4);
    const uint32_t seen = read_counter(b, reg::kAckIgnoredCnt);
    if (seen != ignored) b.fail(what + ": ACK_IGNORED_CNT " + std::to_string(seen) + ", expected " + std::to_string(ignored));
  };

  // before any request
  r.enable();
  r.wait_reference();
  r.mark();
  r.acknowledge(1);
  ++ignored;
  expect_ignored("acknowledge before any request");
  r.status();
  r.expect_path({reg::kStateWatch}, "acknowledge before any request");
  r.expect_irq(reg::kIrqAckIgnored, "acknowledge before any request");
  b.check(b.out.irq, "irq_o low with ACK_IGNORED set and enabled");
  b.check(r.req_rise.empty(), "fr_req_o rose without a request");
  b.write(reg::kIrqStatus, reg::kIrqAckIgnored);

  // acknowledge held for two cycles: the second cycle is ignored
  r.ceiling_low();
  r.wait_state(reg::kStateFrReq, c.div_count + 64, "divergence");
  r.fast++;
  r.ceiling_restore();
  b.run(8);
  r.mark();
  const uint64_t ack = r.acknowledge(2);
  ++ignored;
  r.expect_edge(r.req_fall, 1, ack + 1, "fr_req_o fall on the first acknowledge cycle");
  expect_ignored("double acknowledge");

  // acknowledge in READAPT
  r.acknowledge(1);
  ++ignored;
  r.wait_state(reg::kStateWatch, c.readapt + 64, "READAPT within margin");
  r.expect_path({reg::kStateFrReq, reg::kStateReadapt, reg::kStateWatch}, "acknowledged request");
  expect_ignored("acknowledge in READAPT");

  // no acknowledge: FULL after ACK_TIMEOUT strobes, the request falls and
  // full_retrain_o rises one cycle later
  r.mark();
  const uint64_t from = r.ceiling_low();
  r.wait_state(reg::kStateFrReq, c.div_count + 64, "divergence without acknowledge");
  r.fast++;
  const uint64_t request = r.strobe_at(from, c.div_count);
  r.wait_state(reg::kStateFull, c.ack_timeout + 64, "acknowledge time-out");
  r.full++;
  r.expect_path({reg::kStateWatch, reg::kStateFrReq, reg::kStateFull}, "missing acknowledge");
  const uint64_t timeout = r.strobe_after(request, c.ack_timeout) + 1;
  r.expect_edge(r.req_fall, 2, timeout, "fr_req_o fall on the time-out");
  r.expect_edge(r.full_rise, 1, timeout + 1, "full_retrain_o rise on the time-out");
  r.expect_counts("missing acknowledge");

  // acknowledge in FULL
  r.acknowledge(1);
  ++ignored;
  expect_ignored("acknowledge in FULL");

  // full_retrain_o held through IDLE and a new WATCH
  r.ceiling_restore();
  r.disable();
  b.check(b.out.full_retrain, "full_retrain_o fell on REC_EN clear");
  r.enable();
  r.wait_reference();

  // READAPT out of margin ends in FULL while full_retrain_o is high
  r.ceiling_low();
  r.wait_state(reg::kStateFrReq, c.div_count + 64, "divergence before READAPT out of margin");
  r.fast++;
  r.mark();
  r.acknowledge(1);
  r.wait_state(reg::kStateFull, c.readapt + 64, "READAPT out of margin");
  r.full++;
  r.expect_path({reg::kStateFrReq, reg::kStateReadapt, reg::kStateFull}, "READAPT out of margin");
  b.check(r.full_rise.size() == 1 && b.out.full_retrain, "full_retrain_o not held");
  r.expect_counts("READAPT out of margin");

  // Mode change in the middle of a rollback. The first word of the set and
  // the timing integrator, the last one, were changed beforehand: the first
  // is written back, the last is not reached.
  r.ceiling_restore();
  r.disable();
  r.enable();
  r.wait_valid_bank("promotion");
  const uint32_t first_word = reg::echo_word(0, 0);
  const uint32_t first_saved = b.coef_read(first_word);
  const uint32_t last_saved = b.coef_read(reg::kIntegWord);
  b.coef_write(first_word, first_saved + 1);
  b.coef_write(reg::kIntegWord, last_saved + 1);
  r.mark();
  r.ceiling_low();
  r.wait_state(reg::kStateRollback, c.div_count + 64, "divergence with a VALID bank");
  r.rollbacks++;
  while (!(b.read(reg::kCkptStatus) & reg::kCkptRollbackRunning)) continue;
  b.run(64);
  b.set_mode(kTrain);
  r.wait_state(reg::kStateIdle, 16, "mode change in ROLLBACK");
  r.expect_path({reg::kStateWatch, reg::kStateRollback, reg::kStateIdle}, "mode change in ROLLBACK");
  b.run(8);
  b.expect_read(reg::kCkptStatus, 0, "CKPT_STATUS after a mode change in ROLLBACK");
  b.expect_read(reg::kRecStatus, 0, "REC_STATUS after a mode change in ROLLBACK");
  b.check(b.coef_read(first_word) == first_saved, "first word of the set not written back before the stop");
  b.check(b.coef_read(reg::kIntegWord) == last_saved + 1, "timing integrator written after the rollback stopped");
  r.ceiling_restore();
  r.expect_counts("mode change in ROLLBACK");
  b.check(b.out.full_retrain, "full_retrain_o fell in TRAIN");

  // QUIET drops full_retrain_o
  b.set_mode(kQuiet);
  const uint64_t quiet = b.cycle;
  b.run_strobes(2);
  b.run(4);
  r.expect_edge(r.full_fall, 1, r.strobe_at(quiet, 1) + 1, "full_retrain_o fall on QUIET");

  // The ignored-acknowledge rule of section 15.4 has no condition, so an
  // acknowledge with REC_EN clear is taken to count as well.
  b.write(reg::kAdaptCtrl, 0);
  r.acknowledge(1);
  ++ignored;
  expect_ignored("acknowledge with REC_EN clear");
  r.expect_irq(reg::kIrqAckIgnored, "acknowledge with REC_EN clear");
  b.figure("ignored_acknowledges", ignored, "");
}

TB_TEST(recov_ack) { ack_run(b, kApBuild ? k2G5 : k5G); }

// ============================================================================
// Episode limit in the middle of a rollback
// ============================================================================

// With EPISODE_LIMIT 1 the timer reaches 256 strobes after the rollback
// entry, before the last word of the set goes out at any rate. Every
// snapshot stores word 0 with one bit inverted, which the rollback corrects.
static void episode_rollback(Bench& b, int rate) {
  Recovery r(b);
  const RecConfig& c = r.config;
  link_up(r, rate);
  r.write_config();
  b.write(reg::kCkptInject, (0u << 16) | (5u << 2) | 1u);
  r.enable();
  r.wait_valid_bank("promotion");
  b.write(reg::kRecLimit, (1u << 16) | c.flag_limit);

  const uint32_t first_word = reg::echo_word(0, 0);
  const uint32_t first_saved = b.coef_read(first_word);
  const uint32_t last_saved = b.coef_read(reg::kIntegWord);
  b.coef_write(first_word, first_saved + 1);
  b.coef_write(reg::kIntegWord, last_saved + 1);

  r.mark();
  const uint64_t from = r.ceiling_low();
  r.wait_state(reg::kStateRollback, c.div_count + 64, "divergence with a VALID bank");
  r.rollbacks++;
  const uint64_t entry = r.strobe_at(from, c.div_count);
  r.wait_state(reg::kStateFrReq, 256 + 64, "episode limit in ROLLBACK");
  r.fast++;
  r.expect_path({reg::kStateWatch, reg::kStateRollback, reg::kStateFrReq}, "episode limit in ROLLBACK");
  r.expect_edge(r.req_rise, 1, r.strobe_after(entry, 256) + 1, "fr_req_o rise on the episode limit");
  b.run(8);
  b.check(!(b.read(reg::kCkptStatus) & reg::kCkptRollbackRunning), "rollback still running after the episode limit");
  b.check(r.valid_bank(), "VALID bank lost on the episode limit");
  b.check(b.coef_read(first_word) == first_saved, "first word of the set not written back");
  b.check(b.coef_read(reg::kIntegWord) == last_saved + 1, "timing integrator written after rb_stop");
  r.ceiling_restore();
  r.expect_counts("episode limit in ROLLBACK");

  // the corrected word, counted and cleared
  b.expect_read(reg::kEccCorrCnt, 1, "ECC_CORR_CNT after a rollback through word 0");
  b.expect_read(reg::kEccUncorrCnt, 0, "ECC_UNCORR_CNT after a single-bit error");
  r.expect_irq(reg::kIrqEccCorrected | reg::kIrqRollback | reg::kIrqFastRetrain, "episode limit in ROLLBACK");
  b.write(reg::kIrqStatus, reg::kIrqEccCorrected);
  b.check(!(b.read(reg::kIrqStatus) & reg::kIrqEccCorrected), "ECC_CORRECTED not cleared by writing one");
  b.write(reg::kEccCorrCnt, 0);
  b.expect_read(reg::kEccCorrCnt, 0, "ECC_CORR_CNT after a clearing write");
}

TB_TEST(recov_episode_rollback) { episode_rollback(b, kApBuild ? k2G5 : k10G); }

// ============================================================================
// Divergence by saturation, rollback ended by an uncorrectable word
// ============================================================================

// An FFE tap at the top of its range clamps the filter output on every vector
// of the pair. DIV_COUNT is raised after the promotion, so only the
// saturation rule can act. Every snapshot stores echo tap 10 of pair 2 with
// two bits inverted; it comes after the FFE of pair 1 and before the timing
// integrator in the word order.
static void sat_divergence(Bench& b, int rate) {
  Recovery r(b);
  RecConfig& c = r.config;
  c.sat_window = 64;
  c.sat_limit = 8;
  link_up(r, rate);
  r.write_config();
  const uint32_t pair_words = kApBuild ? 128 + 3 * 32 + 28 : 256 + 3 * 64 + 28;
  const uint32_t bad = 2 * pair_words + 10;
  b.write(reg::kCkptInject, (bad << 16) | (9u << 8) | (4u << 2) | 0x3u);
  r.enable();
  r.wait_valid_bank("promotion");
  b.write(reg::kRecDiv, (c.ref_settle << 16) | 0xFFFFu);
  b.write(reg::kIrqStatus, reg::kIrqAll);

  const uint32_t tap = reg::ffe_word(1, 6);
  const uint32_t tap_saved = b.coef_read(tap);
  const uint32_t last_saved = b.coef_read(reg::kIntegWord);
  b.coef_write(reg::kIntegWord, last_saved + 1);
  r.mark();
  const uint64_t start = b.strobes;
  b.coef_write(tap, 0x7FFFF00u);
  r.wait_state(reg::kStateRollback, 2 * c.sat_window + 64, "divergence by saturation");
  r.rollbacks++;
  b.figure("strobes_to_rollback", static_cast<double>(b.strobes - start), "strobes");
  r.wait_state(reg::kStateFrReq, snapshot_words() + 64, "uncorrectable word in the rollback");
  r.fast++;
  r.expect_path({reg::kStateWatch, reg::kStateRollback, reg::kStateFrReq}, "rollback ended by an uncorrectable word");
  r.expect_counts("rollback ended by an uncorrectable word");

  b.check(b.coef_read(tap) == tap_saved, "FFE tap before the bad word not written back");
  b.check(b.coef_read(reg::kIntegWord) == last_saved + 1, "timing integrator written after an uncorrectable word");
  b.check(read_counter(b, reg::pair_base(1) + reg::kSatFfe) > c.sat_limit, "FFE clamps of pair 1 not counted");
  b.expect_read(reg::kEccUncorrCnt, 1, "ECC_UNCORR_CNT after the rollback");
  r.expect_irq(reg::kIrqSaturation | reg::kIrqRollback | reg::kIrqEccUncorrected | reg::kIrqFastRetrain,
               "rollback ended by an uncorrectable word");
  b.write(reg::kIrqStatus, reg::kIrqEccUncorrected);
  b.check(!(b.read(reg::kIrqStatus) & reg::kIrqEccUncorrected), "ECC_UNCORRECTED not cleared by writing one");
  b.write(reg::kEccUncorrCnt, 0);
  b.expect_read(reg::kEccUncorrCnt, 0, "ECC_UNCORR_CNT after a clearing write");
}

TB_TEST(recov_sat_divergence) { sat_divergence(b, kApBuild ? k2G5 : k5G); }

// ============================================================================
// Reset in the middle of a snapshot and of a rollback
// ============================================================================

namespace {

struct RegSpec {
  uint16_t addr;
  char access;   // W read-write, R read-only, C counter
  uint32_t reset;
  uint32_t mask;
};

std::vector<RegSpec> recovery_registers() {
  std::vector<RegSpec> regs = {
      {reg::kAdaptCtrl,   'W', 0x00000000, 0x0000033F},
      {reg::kCkptStatus,  'R', 0x00000000, 0x00000000},
      {reg::kCkptInject,  'W', 0x00000000, 0x07FF3FFF},
      {reg::kRecStatus,   'R', 0x00000000, 0x00000000},
      {reg::kRecCeil,     'W', 0x000011EC, 0x00071FFF},
      {reg::kRecDiv,      'W', 0x20000100, 0xFFFFFFFF},
      {reg::kRecSat,      'W', 0x00400400, 0xFFFFFFFF},
      {reg::kRecSnap,     'W', 0x10000400, 0xFFFFFFFF},
      {reg::kRecVerify,   'W', 0x40000800, 0xFFFFFFFF},
      {reg::kRecRetrain,  'W', 0x40001000, 0xFFFFFFFF},
      {reg::kRecLimit,    'W', 0x00802000, 0x00FFFFFF},
      {reg::kIrqEnable,   'W', 0x00000000, reg::kIrqAll},
  };
  for (uint16_t addr = reg::kEccCorrCnt; addr <= reg::kAckIgnoredCnt; addr += 4) regs.push_back({addr, 'C', 0, 0xFFFF});
  for (int p = 0; p < kPairs; ++p) regs.push_back({static_cast<uint16_t>(reg::pair_base(p) + reg::kMseRef), 'R', 0, 0});
  return regs;
}

void expect_reset_state(Bench& b, const std::string& what) {
  for (const RegSpec& r : recovery_registers()) b.expect_read(r.addr, r.reset, what + ", reset value");
  b.expect_read(reg::kIrqStatus, 0, what + ", IRQ_STATUS");
  b.check(!b.out.fr_req && !b.out.full_retrain, what + ": a retrain request out of reset");
}

// Setup of one access in the first cycle out of reset. The first cycle out of
// reset begins with the second rising edge that samples rst_ni high.
void reset_then_access(Bench& b, bool coefficient, const std::string& what) {
  b.set_mode(kOff);
  b.in.rst_n = false;
  b.run(3);
  b.in.rst_n = true;
  b.tx_check = false;
  b.step();
  b.step();

  b.in.psel = true;
  b.in.penable = false;
  b.in.pwrite = coefficient;
  b.in.paddr = coefficient ? reg::kCoefCmd : reg::kRecStatus;
  b.in.pwdata = 1;
  b.in.pstrb = coefficient ? 0xF : 0x0;
  b.step();
  b.check(b.out.tx_ready, what + ": bookkeeping, not the first cycle out of reset");
  b.in.penable = true;
  int waits = 0;
  do {
    b.step();
    if (++waits > 16) b.fail(what + ": access set up in the first cycle out of reset never completed");
  } while (!b.out.pready);
  b.check(!b.out.pslverr, what + ": access set up in the first cycle out of reset answered with PSLVERR");
  if (!coefficient) b.check(waits == 1 && b.out.prdata == 0, what + ": REC_STATUS read in the first cycle out of reset");
  b.in.psel = false;
  b.in.penable = false;
  b.step();
  if (coefficient) b.expect_read(reg::kCoefRdata, 0, what + ": word 0 read in the first cycle out of reset");
  b.wait_out_of_reset();
}

}  // namespace

static void reset_run(Bench& b, int rate) {
  Recovery r(b);
  const RecConfig& c = r.config;

  // reset while a snapshot runs
  link_up(r, rate);
  r.write_config();
  r.enable();
  r.wait_reference();
  const uint64_t end = b.strobes + c.snap_interval + 64;
  while (!(b.read(reg::kCkptStatus) & reg::kCkptSnapRunning))
    if (b.strobes > end) b.fail("no snapshot started " + std::to_string(c.snap_interval) + " strobes after the reference");
  b.run(static_cast<uint64_t>(snapshot_words() / 3));
  b.check((b.read(reg::kCkptStatus) & reg::kCkptSnapRunning) != 0, "snapshot ended before the reset");
  reset_then_access(b, kApBuild, "reset in a snapshot");
  expect_reset_state(b, "reset in a snapshot");

  // reset while a rollback runs
  link_up(r, rate);
  r.write_config();
  r.enable();
  r.wait_valid_bank("promotion");
  r.ceiling_low();
  r.wait_state(reg::kStateRollback, c.div_count + 64, "divergence with a VALID bank");
  while (!(b.read(reg::kCkptStatus) & reg::kCkptRollbackRunning)) continue;
  b.run(static_cast<uint64_t>(snapshot_words() / 3));
  b.check((b.read(reg::kCkptStatus) & reg::kCkptRollbackRunning) != 0, "rollback ended before the reset");
  reset_then_access(b, !kApBuild, "reset in a rollback");
  expect_reset_state(b, "reset in a rollback");

  // no word of the old set comes back later
  b.run(static_cast<uint64_t>(2 * snapshot_words()));
  int checked = 0;
  for (const auto& w : r.link.coef) {
    if (w.second == 0 || (w.first & 0x3FF) >= 0x100 || (w.first & 0xFF) >= (kApBuild ? 128u : 256u)) continue;
    if (++checked > 24) break;
    if (b.coef_read(w.first) != 0) b.fail("echo word " + hex(w.first) + " non-zero after the reset");
  }
  for (int p = 0; p < kPairs; ++p) b.check(b.coef_read(reg::ffe_word(p, 6)) == 0, "FFE cursor non-zero after the reset");
  b.check(b.coef_read(reg::kIntegWord) == 0, "timing integrator non-zero after the reset");
  expect_reset_state(b, "after the reset");
}

TB_TEST(recov_reset) { reset_run(b, kApBuild ? k5G : k10G); }

// ============================================================================
// Recovery registers
// ============================================================================

namespace {

uint32_t byte_merge(uint32_t old_value, uint32_t data, uint8_t strb) {
  uint32_t bytes = 0;
  for (int i = 0; i < 4; ++i)
    if ((strb >> i) & 1u) bytes |= 0xFFu << (8 * i);
  return (old_value & ~bytes) | (data & bytes);
}

// REC_CEIL as stored: MSE_CEIL limited to 4588 after the byte merge
uint32_t ceil_stored(uint32_t value) {
  const uint32_t ceil = std::min(value & reg::kMseCeilMask, reg::kMseCeilMax);
  return (value & reg::kDivShiftMask) | ceil;
}

}  // namespace

static void regs_run(Bench& b) {
  bring_up(b, kApBuild ? k5G : k10G);
  const std::vector<RegSpec> regs = recovery_registers();
  for (const RegSpec& s : regs) b.expect_read(s.addr, s.reset, "reset value");

  // access types and masks
  for (const RegSpec& s : regs) {
    const std::string at = "register " + hex(s.addr);
    if (s.access == 'R') {
      const ApbResult w = b.apb(true, s.addr, 0xFFFFFFFF);
      b.check(w.error && w.data == 0, at + ": write to a read-only register without PSLVERR");
      b.check(b.apb(true, s.addr, 0xFFFFFFFF, 0).error, at + ": write with no strobes to a read-only register without PSLVERR");
      b.expect_read(s.addr, s.reset, at + " after refused writes");
      continue;
    }
    if (s.access == 'C') {
      b.write(s.addr, 0xFFFFFFFF);
      b.expect_read(s.addr, 0, at + " after a clearing write");
      continue;
    }
    const bool ceil = s.addr == reg::kRecCeil;
    b.write(s.addr, 0xFFFFFFFF);
    b.expect_read(s.addr, ceil ? ceil_stored(s.mask) : s.mask, at + " written with ones");
    b.write(s.addr, 0);
    b.expect_read(s.addr, 0, at + " written with zeros");
    uint32_t value = 0;
    for (uint8_t strb : {0x5, 0xA, 0x1, 0x8, 0x2, 0x0, 0xF}) {
      const uint32_t data = static_cast<uint32_t>(b.rng());
      b.check(!b.apb(true, s.addr, data, strb).error, at + ": byte write refused");
      value = byte_merge(value, data, strb) & s.mask;
      if (ceil) value = ceil_stored(value);
      b.expect_read(s.addr, value, at + " after a write with strobes " + std::to_string(strb));
    }
    b.write(s.addr, s.reset);
    b.expect_read(s.addr, s.reset, at + " written back to its reset value");
  }

  // MSE_CEIL write limit
  for (uint32_t ceil : {0u, 1u, 4587u, 4588u, 4589u, 4600u, 8191u}) {
    const uint32_t shift = static_cast<uint32_t>(b.rng() % 8);
    b.write(reg::kRecCeil, (shift << 16) | ceil);
    b.expect_read(reg::kRecCeil, (shift << 16) | std::min(ceil, reg::kMseCeilMax), "MSE_CEIL written with " + std::to_string(ceil));
  }
  // The limit is taken on the field after the byte merge: 0x11 above 0xFF.
  b.write(reg::kRecCeil, 0x11EC);
  b.check(!b.apb(true, reg::kRecCeil, 0xFF, 0x1).error, "REC_CEIL low-byte write refused");
  b.expect_read(reg::kRecCeil, reg::kMseCeilMax, "MSE_CEIL after a low-byte write above the limit");
  b.write(reg::kRecCeil, 0x00EC);
  b.check(!b.apb(true, reg::kRecCeil, 0x1F00, 0x2).error, "REC_CEIL high-byte write refused");
  b.expect_read(reg::kRecCeil, reg::kMseCeilMax, "MSE_CEIL after a high-byte write above the limit");
  b.write(reg::kRecCeil, 0x11EC);

  // unmapped words beside the new registers
  for (uint16_t addr : {0x06C, 0x0FC, 0x13C, 0x17C, 0x1BC, 0x1FC, 0x214}) {
    b.check(b.apb(false, addr, 0).error, "read of unmapped " + hex(addr) + " without PSLVERR");
    b.check(b.apb(true, addr, 0xFFFFFFFF).error, "write of unmapped " + hex(addr) + " without PSLVERR");
  }

  // ignored acknowledges: count, clear, interrupt bit 17
  b.write(reg::kAdaptCtrl, reg::kRecEn);
  b.write(reg::kIrqEnable, reg::kIrqAckIgnored);
  for (int i = 0; i < 5; ++i) {
    b.in.fr_ack = true;
    b.step();
    b.in.fr_ack = false;
    b.run(1 + b.rng() % 3);
  }
  b.run(4);
  b.expect_read(reg::kAckIgnoredCnt, 5, "ACK_IGNORED_CNT after five acknowledges");
  b.expect_read(reg::kIrqStatus, reg::kIrqAckIgnored, "IRQ_STATUS after ignored acknowledges");
  b.check(b.out.irq, "irq_o low with ACK_IGNORED enabled");
  b.check(!b.apb(true, reg::kAckIgnoredCnt, 0, 0xE).error, "counter write without pstrb_i[0] refused");
  b.expect_read(reg::kAckIgnoredCnt, 5, "ACK_IGNORED_CNT after a write without pstrb_i[0]");
  b.write(reg::kIrqStatus, ~reg::kIrqAckIgnored);
  b.expect_read(reg::kIrqStatus, reg::kIrqAckIgnored, "ACK_IGNORED after writing ones to every other bit");
  b.write(reg::kIrqStatus, reg::kIrqAckIgnored);
  b.expect_read(reg::kIrqStatus, 0, "ACK_IGNORED after writing one");
  b.apb(true, reg::kAckIgnoredCnt, 0x12345678, 0x1);
  b.expect_read(reg::kAckIgnoredCnt, 0, "ACK_IGNORED_CNT after a write with pstrb_i[0]");

  // An acknowledge in cycle a - 1 is reported in cycle a, the access cycle
  // of the clearing write, and wins.
  b.write_with_ack(reg::kIrqStatus, reg::kIrqAckIgnored, 0xF);
  b.run(2);
  b.expect_read(reg::kIrqStatus, reg::kIrqAckIgnored, "event in the cycle of the clearing write");
  b.write(reg::kIrqStatus, reg::kIrqAll);

  // A rate change outside OFF raises full_retrain_o and is counted whatever
  // REC_EN is.
  b.write(reg::kAdaptCtrl, 0);
  b.write(reg::kIrqEnable, reg::kIrqFullRetrain);
  b.set_mode(kTrain);
  b.run_strobes(4);
  change_rate(b, kApBuild ? k2G5 : k5G);
  b.run(4);
  b.check(b.out.full_retrain, "full_retrain_o low after a rate change in TRAIN");
  b.expect_read(reg::kFullRetrainCnt, 1, "FULL_RETRAIN_CNT after a rate change in TRAIN");
  b.check((b.read(reg::kIrqStatus) & reg::kIrqFullRetrain) != 0, "FULL_RETRAIN not set by a rate change in TRAIN");
  b.write(reg::kFullRetrainCnt, 0);
  b.expect_read(reg::kFullRetrainCnt, 0, "FULL_RETRAIN_CNT after a clearing write");
  b.set_mode(kQuiet);
  b.run_strobes(2);
  b.run(2);
  b.check(!b.out.full_retrain, "full_retrain_o high in QUIET");
  b.write(reg::kIrqStatus, reg::kIrqAll);
  b.write(reg::kIrqEnable, 0);

  // ACK_IGNORED_CNT saturates at 0xFFFF
  b.write(reg::kAdaptCtrl, reg::kRecEn);
  b.in.fr_ack = true;
  b.run(0x10000 + 8);
  b.in.fr_ack = false;
  b.run(4);
  b.expect_read(reg::kAckIgnoredCnt, 0xFFFF, "ACK_IGNORED_CNT after 65,544 ignored acknowledges");
  b.write(reg::kAckIgnoredCnt, 0);
  b.expect_read(reg::kAckIgnoredCnt, 0, "ACK_IGNORED_CNT cleared from saturation");
}

TB_TEST(recov_regs) { regs_run(b); }

}  // namespace tb
