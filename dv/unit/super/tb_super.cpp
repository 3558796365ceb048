// ============================================================================
// tb_super.cpp : dk_recov unit testbench against the cycle model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "super_unit_model.h"

#ifndef SUPER_SELF_TEST
#include "Vdk_recov.h"
#include "verilated.h"
#include "dk_cov.h"
#endif

#ifndef SUPER_AP_BUILD
#error "SUPER_AP_BUILD must be 0 or 1"
#endif

using namespace dk;

namespace {

constexpr bool kAp = SUPER_AP_BUILD != 0;
const char* const kBuild = kAp ? "super_ap" : "super_full";

struct Watchdog : std::runtime_error {
  Watchdog() : std::runtime_error("cycle watchdog expired") {}
};

const std::vector<int>& rates() {
  static const std::vector<int> full = {0, 1, 2};
  static const std::vector<int> ap = {1, 2};
  return kAp ? ap : full;
}

const char* state_name(int s) {
  static const char* names[] = {"IDLE", "WATCH", "ROLLBACK", "VERIFY", "FR_REQ", "READAPT", "FULL", "?"};
  return names[std::min(std::max(s, 0), 7)];
}

// ============================================================================
// Control generator, behaves as dk_timing towards the unit
// ============================================================================

struct CtrlGen {
  int  count = 0;
  int  rate = 0;
  int  mode = kModeOff;
  bool flush = false;
  int  new_rate = 0;

  static bool supported(int r) { return r == 1 || r == 2 || (r == 0 && !kAp); }
  static int period(int r) {
    if (r == 0) return 1;
    if (r == 1) return kAp ? 1 : 2;
    return kAp ? 2 : 4;
  }

  void reset() {
    count = 0;
    rate = kAp ? 1 : 0;
    mode = kModeOff;
    flush = false;
  }
  bool strobe() const { return !flush && count == 0; }
  bool next_is_strobe() const { return flush || (count + 1) % period(rate) == 0; }

  void clock(int rate_i, int mode_i) {
    if (flush) {
      flush = false;
      rate = new_rate;
      count = 0;
      return;
    }
    if (strobe()) {
      mode = mode_i;
      if (supported(rate_i) && rate_i != rate) {
        flush = true;
        new_rate = rate_i;
        return;
      }
    }
    count = (count + 1) % period(rate);
  }
};

// ============================================================================
// Schedule phase, as the registered phase of dk_sched
// ============================================================================

struct PhaseGen {
  int phase = kPhaseOff;
  int timer = 0;
  int last = kModeOff;
  int limit = 2;    // HOLDOFF, Q_SETTLE and T_SETTLE

  void reset() { *this = PhaseGen(); }

  void clock(bool strobe, bool flush, int mode_i, int cur_mode) {
    if (flush) {
      phase = cur_mode == kModeOff ? kPhaseOff : kPhaseHold;
      timer = 0;
      return;
    }
    if (!strobe) return;
    if (mode_i != last) {
      phase = mode_i == kModeOff ? kPhaseOff : kPhaseHold;
      timer = 0;
    } else if (phase == kPhaseHold || phase == kPhaseQset || phase == kPhaseTset) {
      if (timer + 1 >= limit) {
        timer = 0;
        if (phase == kPhaseQset) phase = kPhaseQcan;
        else if (phase == kPhaseTset) phase = kPhaseTadp;
        else phase = mode_i == kModeQuiet ? kPhaseQset : mode_i == kModeTrain ? kPhaseTset : kPhaseDtrk;
      } else {
        ++timer;
      }
    }
    last = mode_i;
  }
};

// ============================================================================
// Behavioural stand-in of dk_ckpt
// ============================================================================

struct CkptStub {
  int  bank[2] = {kBankEmpty, kBankEmpty};
  bool snap_busy = false;
  int  snap_bank = 0;
  int  snap_left = 0;
  bool rb_busy = false;
  int  rb_left = 0;
  bool rb_empty_due = false;

  // settings of the test
  int     snap_cycles = 12;
  int     rb_cycles = 15;
  uint8_t rb_outcome = kEvtRbDone;
  bool    force_empty = false;    // rb_empty whatever the banks
  int     corrected_every = 0;    // rb_corrected in every n-th rollback cycle

  void reset() {
    bank[0] = bank[1] = kBankEmpty;
    snap_busy = rb_busy = rb_empty_due = false;
  }

  uint8_t status() const {
    return uint8_t((bank[1] << 4) | (bank[0] << 2) | (snap_busy ? 2 : 0) | (rb_busy ? 1 : 0));
  }

  int target() const {
    if (bank[0] == kBankValid) return 1;
    if (bank[1] == kBankValid) return 0;
    if (bank[1] == kBankPending && bank[0] != kBankPending) return 1;
    return 0;
  }

  bool any_valid() const { return bank[0] == kBankValid || bank[1] == kBankValid; }

  // events of the cycle, and the state at its end
  uint8_t cycle(uint8_t cmd, bool flush, bool mode_change, bool apb_write) {
    uint8_t evt = 0;
    const bool abandon_cause = (cmd & (kCmdAbandon | kCmdInvalidate | kCmdRbStart)) || apb_write || flush || mode_change;
    const bool rb_was = rb_busy;
    const bool snap_was = snap_busy;

    if (rb_empty_due) evt |= kEvtRbEmpty;
    rb_empty_due = false;

    // running rollback
    if (rb_busy) {
      if ((cmd & kCmdRbStop) || flush) {
        rb_busy = false;
      } else if (rb_left == 0) {
        evt |= rb_outcome;
        rb_busy = false;
      } else {
        if (corrected_every && rb_left % corrected_every == 0) evt |= kEvtRbCorrected;
        --rb_left;
      }
    }

    // commands in their order
    if (cmd & kCmdInvalidate) bank[0] = bank[1] = kBankEmpty;
    if (cmd & kCmdDiscard)
      for (int& b : bank)
        if (b == kBankPending) b = kBankEmpty;
    if (cmd & kCmdPromote) {
      for (int i = 0; i < 2; ++i)
        if (bank[i] == kBankPending) {
          bank[i] = kBankValid;
          bank[1 - i] = kBankEmpty;
          break;
        }
    }
    bool rb_taken_valid = false;
    if ((cmd & kCmdRbStart) && !rb_was) {
      if (!any_valid() || force_empty) {
        rb_empty_due = true;
      } else if (!flush && !(cmd & kCmdRbStop)) {
        rb_busy = true;
        rb_left = rb_cycles - 1;
        rb_taken_valid = true;
      } else {
        rb_taken_valid = true;
      }
    }
    if ((cmd & kCmdSnapStart) && !snap_was && !rb_was && !rb_taken_valid) {
      snap_bank = target();
      bank[snap_bank] = kBankEmpty;
      if (abandon_cause) {
        evt |= kEvtSnapAbandon;
      } else {
        snap_busy = true;
        snap_left = snap_cycles - 1;
      }
    }

    // running snapshot
    if (snap_was) {
      if (abandon_cause) {
        evt |= kEvtSnapAbandon;
        bank[snap_bank] = kBankEmpty;
        snap_busy = false;
      } else if (snap_left == 0) {
        evt |= kEvtSnapDone;
        bank[snap_bank] = kBankPending;
        snap_busy = false;
      } else {
        --snap_left;
      }
    }
    return evt;
  }
};

// ============================================================================
// Design under test behind one interface
// ============================================================================

#ifndef SUPER_SELF_TEST

template <std::size_t N>
void wide_set(VlWide<N>& value, int lo, int width, uint64_t field) {
  for (int i = 0; i < width; ++i) {
    const int bit = lo + i;
    const uint32_t mask = uint32_t(1) << (bit % 32);
    if ((field >> i) & 1) value[bit / 32] |= mask;
    else value[bit / 32] &= ~mask;
  }
}

template <std::size_t N>
uint64_t wide_get(const VlWide<N>& value, int lo, int width) {
  uint64_t field = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lo + i;
    field |= uint64_t((value[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return field;
}

class DesignPort {
 public:
  ~DesignPort() { dk_cov_write(ctx_.get(), "super"); }

  DesignPort(uint64_t seed, int argc, char** argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    ctx_->randReset(2);
    ctx_->randSeed(int(seed & 0x7FFFFFFF));
    ctx_->fatalOnError(false);
    top_ = std::make_unique<Vdk_recov>(ctx_.get(), "top");
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }

  SuperOut drive(const SuperIn& in) {
    top_->clk_i = 0;
    top_->rst_ni = in.rst_n;
    top_->ctrl_i = uint8_t((in.strobe ? 32 : 0) | (in.flush ? 16 : 0) | ((in.rate & 3) << 2) | (in.cur_mode & 3));
    top_->mode_i = uint8_t(in.mode & 3);
    top_->phase_i = uint8_t(in.phase & 7);

    // rec_cfg_t, last field in the low bits
    const RecCfg& c = in.cfg;
    auto& w = top_->rec_cfg_i;
    wide_set(w, 0, 8, uint64_t(c.episode_limit));
    wide_set(w, 8, 16, uint64_t(c.flag_limit));
    wide_set(w, 24, 16, uint64_t(c.readapt));
    wide_set(w, 40, 16, uint64_t(c.ack_timeout));
    wide_set(w, 56, 16, uint64_t(c.verify_settle));
    wide_set(w, 72, 16, uint64_t(c.verify));
    wide_set(w, 88, 16, uint64_t(c.probation));
    wide_set(w, 104, 16, uint64_t(c.snap_interval));
    wide_set(w, 120, 16, uint64_t(c.sat_limit));
    wide_set(w, 136, 16, uint64_t(c.sat_window));
    wide_set(w, 152, 16, uint64_t(c.ref_settle));
    wide_set(w, 168, 16, uint64_t(c.div_count));
    wide_set(w, 184, 3, uint64_t(c.div_shift));
    wide_set(w, 187, 13, uint64_t(c.mse_ceil));
    wide_set(w, 200, 1, uint64_t(c.rec_en));

    for (int p = 0; p < kPairs; ++p) wide_set(top_->mse_i, 24 * p, 24, in.mse[p] & 0xFFFFFF);
    top_->slc_valid_i = in.slc_valid & 15;
    uint8_t flags = 0;
    for (int p = 0; p < kPairs; ++p)
      flags |= uint8_t(((((in.clip >> p) & 1) << 1) | ((in.impulse >> p) & 1)) << (2 * p));
    top_->slc_flags_i = flags;
    top_->sat_i = in.sat & 15;
    top_->tim_sat_i = in.tim_sat;
    top_->tloss_i = in.tloss & 15;
    top_->fr_ack_i = in.fr_ack;
    top_->train_stop_i = in.train_stop;
    top_->ckpt_evt_i = in.ckpt_evt & 63;
    top_->ckpt_status_i = in.ckpt_status & 63;
    top_->eval();

    SuperOut out;
    out.cmd = uint8_t(top_->ckpt_cmd_o & 127);
    out.fr_req = top_->fr_req_o;
    out.full_set = top_->full_retrain_set_o;
    out.freeze = top_->freeze_next_o;
    out.readapt = top_->readapt_next_o;
    out.evt = uint8_t(top_->evt_o & 31);
    for (int p = 0; p < kPairs; ++p) out.mse_ref[p] = uint32_t(wide_get(top_->status_o, 24 * p, 24));
    out.ref_valid = wide_get(top_->status_o, 96, 1);
    out.episode = wide_get(top_->status_o, 97, 1);
    out.state = int(wide_get(top_->status_o, 98, 3));
    return out;
  }

  void edge(const SuperIn&) {
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
  }

  bool take_error() {
    const bool error = ctx_->gotError();
    ctx_->gotError(false);
    return error;
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdk_recov> top_;
};

#else

// Bench self-test: a copy of the model with the fault chosen by SUPER_FAULT
// (0 for none) planted stands in for the design.
class DesignPort {
 public:
  DesignPort(uint64_t, int, char**) : model_(fault_number()) {}

  SuperOut drive(const SuperIn& in) { return model_.outputs(in); }
  void edge(const SuperIn& in) { model_.clock(in); }
  bool take_error() { return false; }

 private:
  static int fault_number() {
    const char* fault = std::getenv("SUPER_FAULT");
    return fault ? std::atoi(fault) : 0;
  }

  SuperMutant model_;
};

#endif

// ============================================================================
// Bench: stimulus, model, stand-ins and checks
// ============================================================================

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, int64_t limit, int argc, char** argv)
      : rng(seed), port_(seed, argc, argv), name_(name), limit_(limit) {
    gen.reset();
    cfg = small_config();
    rst_n = false;
    run(3);
    rst_n = true;
  }

  std::mt19937_64 rng;
  SuperModel      model;
  CtrlGen         gen;
  PhaseGen        phase;
  CkptStub        ckpt;
  uint8_t         ckpt_evt_q = 0;

  // stimulus held from cycle to cycle
  bool     rst_n = true;
  int      rate_i = kAp ? 1 : 0;
  int      mode_i = kModeOff;
  RecCfg   cfg;
  uint32_t mse[kPairs] = {1000, 1000, 1000, 1000};
  uint8_t  valid_mask = 15;       // slicer vector valid in strobe cycles
  uint8_t  flag_pairs = 0;        // pairs flagged in every strobe cycle
  double   flag_rate = 0.0;       // chance of a flag per pair and strobe
  double   sat_rate = 0.0;        // chance of a sat event per pair and cycle
  double   tim_sat_rate = 0.0;
  double   tloss_rate = 0.0;
  double   apb_write_rate = 0.0;  // APB writes abandoning a snapshot
  double   spurious_ack = 0.0;
  double   offstrobe_valid = 0.0; // slicer valid outside strobe cycles
  int      ack_delay = -1;        // acknowledge after this many cycles of fr_req_o, -1 never
  double   stop_rate = 0.0;       // stops of the training schedule per strobe

  // one-cycle stimulus, cleared after use
  uint8_t sat_once = 0;
  uint8_t flag_once = 0;          // flagged pairs in the next strobe cycle
  bool    tim_sat_once = false;
  uint8_t tloss_once = 0;
  bool    ack_once = false;
  bool    stop_once = false;      // schedule stop in the next strobe cycle
  int     phase_once = -1;        // phase driven in the next strobe cycle

  // results
  int     errors = 0;
  int64_t strobes = 0;            // strobe cycles since the bench started
  int64_t cycles = 0;
  int64_t state_strobes[7] = {};
  int64_t rec_events[5] = {};
  int64_t commands[7] = {};
  int     ack_count = 0;          // cycles of fr_req_o high so far
  int64_t entered[7] = {};        // strobe count at the last entry into each state
  int64_t rb_done_cycle = -1;     // last cycle with rb_done from the stand-in
  int64_t apb_abandons = 0;       // snapshots abandoned by an APB write alone
  SuperIn last_in;

  static RecCfg small_config() {
    RecCfg c;
    c.rec_en = true;
    c.mse_ceil = 3000;
    c.div_shift = 1;
    c.div_count = 8;
    c.ref_settle = 20;
    c.sat_window = 16;
    c.sat_limit = 3;
    c.snap_interval = 10;
    c.probation = 40;
    c.verify = 30;
    c.verify_settle = 10;
    c.ack_timeout = 20;
    c.readapt = 30;
    c.flag_limit = 6;
    c.episode_limit = 20;
    return c;
  }

  void fail(const std::string& what) {
    if (errors < 12 || std::getenv("SUPER_VERBOSE"))
      std::printf("  [%s] cycle %lld strobe %lld: %s\n", name_.c_str(), (long long)cycles, (long long)strobes,
                  what.c_str());
    ++errors;
  }

  // check of the stimulus reaching the situation a case is about
  void want(bool ok, const std::string& what) {
    if (!ok) fail("case did not reach: " + what + " (model in " + state_name(model.state()) + ")");
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(double p) { return p > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  void step();

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  // n strobe cycles, ending after the n-th
  void run_strobes(int n) {
    for (int i = 0; i < n; ++i) {
      until([&] { return gen.strobe(); }, 16);
      step();
    }
  }

  template <typename Pred>
  void until(Pred done, int64_t limit = 400000) {
    int64_t guard = 0;
    while (!done()) {
      step();
      if (++guard > limit) throw Watchdog();
    }
  }

  // strobes until the model is in a state
  void until_state(int state, int64_t limit_strobes = 100000) {
    int64_t n = 0;
    while (model.state() != state) {
      run_strobes(1);
      if (++n > limit_strobes) {
        want(false, std::string("state ") + state_name(state));
        throw Watchdog();
      }
    }
  }

  // to a cycle just before a strobe, other than a strobe (needs a period above 1)
  bool to_offstrobe() {
    if (CtrlGen::period(gen.rate) == 1) return false;
    until([&] { return !gen.strobe() && !gen.flush; }, 16);
    return true;
  }

  // two more cycles first, so the decisions of the last strobe reach the compare
  void reset(int n = 3) {
    run(2);
    rst_n = false;
    run(n);
    rst_n = true;
  }

  void set_rate(int rate) {
    rate_i = rate;
    until([&] { return gen.strobe(); }, 16);
    step();
    until([&] { return !gen.flush; }, 16);
  }

  // into DATA at a rate with a healthy link, until WATCH
  void start(int rate) {
    set_mse(1000);
    reset();
    set_rate(rate);
    mode_i = kModeData;
    until_state(kRecWatch, 64);
  }

  // until the reference is valid
  void settle_reference() {
    int64_t n = 0;
    while (!model.ref_valid()) {
      run_strobes(1);
      if (++n > 70000) throw Watchdog();
    }
  }

  // snapshot taken and promoted with a healthy link
  void promote_bank() {
    settle_reference();
    int64_t n = 0;
    while (!ckpt.any_valid()) {
      run_strobes(1);
      if (++n > 200000) {
        want(false, "a promoted bank");
        throw Watchdog();
      }
    }
  }

  bool snap_running() const { return ckpt.snap_busy || (model.cmd() & kCmdSnapStart); }

  void set_mse(uint32_t value) {
    for (uint32_t& m : mse) m = value;
  }

  int64_t events(uint8_t bit) const { return rec_events[__builtin_ctz(bit)]; }

 private:
  void compare(const SuperIn& in, const SuperOut& exp, const SuperOut& dut);

  DesignPort  port_;
  std::string name_;
  int64_t     limit_;
  int         last_cur_mode_ = kModeOff;
  int64_t     trace_from_ = std::getenv("SUPER_TRACE") ? std::atoll(std::getenv("SUPER_TRACE")) : -1;
  int64_t     trace_length_ = std::getenv("SUPER_TRACE_LENGTH") ? std::atoll(std::getenv("SUPER_TRACE_LENGTH")) : 40;
};

void Bench::step() {
  SuperIn in;
  in.rst_n = rst_n;
  in.strobe = rst_n && gen.strobe();
  in.flush = rst_n && gen.flush;
  in.rate = rst_n ? gen.rate : 0;
  in.cur_mode = rst_n ? gen.mode : kModeOff;
  in.mode = mode_i;
  in.phase = phase.phase;
  if (in.strobe && phase_once >= 0) {
    in.phase = phase_once;
    phase_once = -1;
  }
  in.cfg = cfg;
  for (int p = 0; p < kPairs; ++p) in.mse[p] = mse[p] & 0xFFFFFF;

  // slicer output
  if (in.strobe) {
    in.slc_valid = valid_mask;
    uint8_t flagged = flag_pairs | flag_once;
    for (int p = 0; p < kPairs; ++p)
      if (chance(flag_rate)) flagged |= uint8_t(1 << p);
    flag_once = 0;
    in.clip = flagged & uint8_t(uniform(0, 15));
    in.impulse = flagged & ~in.clip;
    in.impulse |= flagged & uint8_t(uniform(0, 15));
  } else if (chance(offstrobe_valid)) {
    in.slc_valid = uint8_t(uniform(0, 15));
    in.clip = uint8_t(uniform(0, 15));
    in.impulse = uint8_t(uniform(0, 15));
  }

  // saturation and timing events
  in.sat = sat_once;
  for (int p = 0; p < kPairs; ++p)
    if (chance(sat_rate)) in.sat |= uint8_t(1 << p);
  in.tim_sat = tim_sat_once || chance(tim_sat_rate);
  in.tloss = tloss_once;
  if (chance(tloss_rate)) in.tloss |= uint8_t(1 << uniform(0, 3));
  sat_once = 0;
  tim_sat_once = false;
  tloss_once = 0;

  // partner acknowledge
  const bool requested = model.fr_req();
  in.fr_ack = ack_once || chance(spurious_ack) || (requested && ack_delay >= 0 && ack_count == ack_delay);
  ack_once = false;
  ack_count = requested ? ack_count + 1 : 0;

  // the schedule stops only in strobe cycles
  in.train_stop = in.strobe && (stop_once || chance(stop_rate));
  if (in.strobe) stop_once = false;

  // checkpoint store
  const bool mode_change = rst_n && in.cur_mode != last_cur_mode_;
  const bool apb_write = rst_n && ckpt.snap_busy && chance(apb_write_rate);
  // the store reports its events from a register, one cycle after it raises them
  in.ckpt_status = ckpt.status();
  if (rst_n) {
    in.ckpt_evt = ckpt_evt_q;
    ckpt_evt_q = ckpt.cycle(model.cmd(), in.flush, mode_change, apb_write);
    if (apb_write && (ckpt_evt_q & kEvtSnapAbandon) && !(model.cmd() & (kCmdAbandon | kCmdInvalidate | kCmdRbStart))
        && !in.flush && !mode_change)
      ++apb_abandons;
  } else {
    ckpt.reset();
    ckpt_evt_q = 0;
  }
  if (!rst_n) {
    in = SuperIn();
    in.rst_n = false;
  }

  const SuperOut exp = model.outputs(in);
  const SuperOut dut = port_.drive(in);
  if (trace_from_ >= 0 && cycles >= trace_from_ && cycles < trace_from_ + trace_length_)
    std::printf("  trace %lld: strobe %d flush %d mode %d phase %d mse %u/%u/%u/%u flags %x/%x sat %x/%d tloss %x "
                "ack %d ckpt %02x/%02x | state %d/%d cmd %02x/%02x evt %02x/%02x fr %d/%d set %d/%d\n",
                (long long)cycles, in.strobe, in.flush, in.mode, in.phase, in.mse[0], in.mse[1], in.mse[2], in.mse[3],
                in.clip, in.impulse, in.sat, in.tim_sat, in.tloss, in.fr_ack, in.ckpt_evt, in.ckpt_status,
                exp.state, dut.state, exp.cmd, dut.cmd, exp.evt, dut.evt, exp.fr_req, dut.fr_req, exp.full_set,
                dut.full_set);
  compare(in, exp, dut);
  if (port_.take_error()) fail("assertion in the design");

  if (rst_n) {
    if (in.ckpt_evt & kEvtRbDone) rb_done_cycle = cycles;
    if (in.strobe) {
      ++strobes;
      ++state_strobes[model.state()];
    }
    for (int i = 0; i < 5; ++i)
      if (exp.evt & (1 << i)) ++rec_events[i];
    for (int i = 0; i < 7; ++i)
      if (exp.cmd & (1 << i)) ++commands[i];
  }

  port_.edge(in);
  const int state_was = model.state();
  model.clock(in);
  if (model.state() != state_was) entered[model.state()] = strobes;
  if (rst_n) {
    phase.clock(in.strobe, in.flush, in.mode, in.cur_mode);
    last_cur_mode_ = in.cur_mode;
    gen.clock(rate_i, mode_i);
  } else {
    phase.reset();
    last_cur_mode_ = kModeOff;
    gen.reset();
  }
  last_in = in;
  if (++cycles > limit_) throw Watchdog();
}

void Bench::compare(const SuperIn& in, const SuperOut& exp, const SuperOut& dut) {
  if (exp == dut) return;
  std::string line;
  auto field = [&](const char* name, long long e, long long s) {
    if (e == s) return;
    char text[120];
    std::snprintf(text, sizeof(text), " %s exp 0x%llx seen 0x%llx;", name, e, s);
    line += text;
  };
  field("ckpt_cmd_o", exp.cmd, dut.cmd);
  field("fr_req_o", exp.fr_req, dut.fr_req);
  field("full_retrain_set_o", exp.full_set, dut.full_set);
  field("freeze_next_o", exp.freeze, dut.freeze);
  field("readapt_next_o", exp.readapt, dut.readapt);
  field("evt_o", exp.evt, dut.evt);
  field("status_o.state", exp.state, dut.state);
  field("status_o.episode", exp.episode, dut.episode);
  field("status_o.ref_valid", exp.ref_valid, dut.ref_valid);
  for (int p = 0; p < kPairs; ++p) {
    char name[32];
    std::snprintf(name, sizeof(name), "status_o.mse_ref[%d]", p);
    field(name, exp.mse_ref[p], dut.mse_ref[p]);
  }
  char context[200];
  std::snprintf(context, sizeof(context),
                " (rst_n %d strobe %d flush %d mode_i %d phase %d mse %u/%u/%u/%u valid %x flags %x/%x sat %x "
                "tim_sat %d tloss %x ack %d ckpt_evt %02x status %02x)",
                in.rst_n, in.strobe, in.flush, in.mode, in.phase, in.mse[0], in.mse[1], in.mse[2], in.mse[3],
                in.slc_valid, in.clip, in.impulse, in.sat, in.tim_sat, in.tloss, in.fr_ack, in.ckpt_evt,
                in.ckpt_status);
  fail("mismatch:" + line + context);
}

// ============================================================================
// Directed cases
// ============================================================================

using Body = std::function<void(Bench&, int)>;

// every case runs at every rate of the build
void each_rate(Bench& b, const Body& body) {
  for (int rate : rates()) {
    b.cfg = Bench::small_config();
    b.set_mse(1000);
    b.mode_i = kModeOff;
    b.ack_delay = -1;
    b.flag_pairs = 0;
    b.ckpt = CkptStub();
    body(b, rate);
    if (b.errors > 20) return;
  }
}

void case_idle_entry(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.reset();
    b.set_rate(rate);
    b.cfg.rec_en = false;
    b.mode_i = kModeData;
    b.until([&] { return b.phase.phase == kPhaseDtrk; }, 200);
    b.run_strobes(10);
    b.want(b.model.state() == kRecIdle, "IDLE with REC_EN clear");

    // entry at the first strobe with REC_EN set
    b.cfg.rec_en = true;
    b.run_strobes(1);
    b.want(b.model.state() == kRecWatch, "WATCH at the first strobe with REC_EN");
    b.run_strobes(5);

    // TRAIN and QUIET never enter
    b.mode_i = kModeTrain;
    b.run_strobes(1);
    b.want(b.model.state() == kRecIdle, "IDLE on TRAIN");
    b.run_strobes(12);
    b.want(b.model.state() == kRecIdle, "IDLE in TADP");
    b.mode_i = kModeQuiet;
    b.run_strobes(12);
    b.want(b.model.state() == kRecIdle, "IDLE in QCAN");

    // HOLD of DATA does not enter
    b.mode_i = kModeData;
    b.run_strobes(1);
    b.want(b.phase.phase == kPhaseHold && b.model.state() == kRecIdle, "IDLE in HOLD");
    b.until_state(kRecWatch, 8);
  });
}

void case_reference(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.start(rate);
    b.mse[0] = 1200;
    b.mse[1] = 900;
    b.mse[2] = 1000;
    b.mse[3] = 2999;
    b.run_strobes(b.cfg.ref_settle - 1);
    b.want(!b.model.ref_valid(), "reference invalid one strobe before REF_SETTLE");
    b.run_strobes(1);
    b.want(b.model.ref_valid() && b.model.ref(0) == 1200 && b.model.ref(3) == 2999,
           "reference taken at REF_SETTLE strobes");

    // falls only
    b.mse[0] = 1100;
    b.run_strobes(2);
    b.mse[0] = 1150;
    b.mse[3] = 2000;
    b.run_strobes(2);
    b.want(b.model.ref(0) == 1100 && b.model.ref(3) == 2000, "reference falling only");

    // margin R + (R >> 1) = 1650 for pair 0 with no divergence at exactly the margin
    b.mse[0] = 1650;
    b.run_strobes(b.cfg.div_count + 2);
    b.want(b.model.state() == kRecWatch, "WATCH at the margin");
    b.mse[0] = 1651;
    b.run_strobes(b.cfg.div_count - 1);
    b.want(b.model.state() == kRecWatch, "WATCH one strobe before DIV_COUNT");
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ without a VALID bank");

    // other shifts
    for (int shift : {0, 3, 7}) {
      b.cfg.div_shift = shift;
      b.start(rate);
      b.set_mse(1024);
      b.settle_reference();
      b.mse[2] = 1024 + (1024 >> shift);
      b.run_strobes(b.cfg.div_count + 1);
      b.want(b.model.state() == kRecWatch, "WATCH at the shifted margin");
      b.mse[2] += 1;
      b.run_strobes(b.cfg.div_count);
      b.want(b.model.state() == kRecFrReq, "FR_REQ above the shifted margin");
    }
  });
}

void case_ceiling(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    // ceiling before the reference exists
    b.start(rate);
    b.mse[1] = 3000;
    b.run_strobes(b.cfg.div_count + 2);
    b.want(b.model.state() == kRecWatch, "WATCH at the ceiling");
    b.mse[1] = 3001;
    b.run_strobes(b.cfg.div_count);
    b.want(b.model.state() == kRecFrReq, "FR_REQ above the ceiling before the reference");

    // ceiling at 4588 and a ceiling holding with a valid reference
    b.cfg.mse_ceil = kMseCeilMax;
    b.start(rate);
    b.set_mse(4000);
    b.settle_reference();
    b.mse[3] = 4589;
    b.run_strobes(b.cfg.div_count);
    b.want(b.model.state() == kRecFrReq, "FR_REQ above 4588 with a reference");

    // snapshots wait while a pair sits above the ceiling
    b.cfg = Bench::small_config();
    b.start(rate);
    b.mse[0] = 3100;
    b.run_strobes(b.cfg.div_count - 1);
    b.mse[0] = 1000;
    b.settle_reference();
    b.run_strobes(b.cfg.snap_interval + 2);
    b.want(b.snap_running() || b.model.probation(), "snapshot after the ceiling");
  });
}

void case_snapshot_promote(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.ckpt.snap_cycles = 9;
    b.start(rate);
    b.settle_reference();
    int64_t started = -1, collected = -1, promoted = -1;
    b.until([&] {
      if (b.model.cmd() & kCmdSnapStart && started < 0) started = b.strobes;
      if (b.model.probation() && collected < 0) collected = b.strobes;
      if (b.model.cmd() & kCmdPromote) promoted = b.strobes;
      return promoted >= 0;
    });
    const RecCfg c = SuperModel::effective(b.cfg);
    b.want(started >= 0 && collected >= 0, "snapshot started and done");
    b.want(promoted - collected == SuperModel::probation_length(c),
           "promote P strobes after snap_done, seen " + std::to_string(promoted - collected));
    b.run(1);
    b.want(b.ckpt.any_valid() && !b.model.episode(), "VALID bank after promote");

    // a second snapshot not before SNAP_INTERVAL after the promote
    int64_t again = -1;
    b.until([&] {
      if (b.model.cmd() & kCmdSnapStart) again = b.strobes;
      return again >= 0;
    });
    b.want(again - promoted == c.snap_interval, "next snapshot SNAP_INTERVAL after promote, seen " + std::to_string(again - promoted));
    b.until([&] { return (b.model.cmd() & kCmdPromote) != 0; });
    b.run(3);
  });
}

void case_snapshot_abandon(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.ckpt.snap_cycles = 60;
    b.start(rate);
    b.settle_reference();
    b.until([&] { return b.snap_running(); });
    b.run_strobes(3);
    const int64_t abandons = b.commands[5];
    b.flag_once = 4;
    b.run_strobes(1);
    b.want(b.model.cmd() & kCmdAbandon, "abandon on a flagged vector");
    b.until([&] { return !b.snap_running(); });

    // out of margin while running
    b.until([&] { return b.snap_running(); });
    b.run_strobes(2);
    b.mse[1] = 1600;
    b.run_strobes(2);
    b.mse[1] = 1000;
    b.until([&] { return !b.snap_running(); });
    b.want(b.commands[5] - abandons >= 2, "two abandons");

    // an APB write abandons from the store side
    const int64_t apb_before = b.apb_abandons;
    b.apb_write_rate = 0.2;
    b.until([&] { return b.snap_running(); });
    b.until([&] { return !b.snap_running(); });
    b.apb_write_rate = 0.0;
    b.want(b.apb_abandons == apb_before + 1, "snapshot abandoned by an APB write");
    b.run_strobes(4);
  });
}

void case_probation_discard(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.start(rate);
    b.settle_reference();
    b.until([&] { return b.model.probation(); });
    b.run_strobes(100);
    b.flag_once = 1;
    b.run_strobes(1);
    b.want(!b.model.probation() && b.model.cmd() == kCmdDiscard, "discard on a flag in probation");

    b.until([&] { return b.model.probation(); });
    b.run_strobes(3000);
    b.mse[3] = 1600;
    b.run_strobes(1);
    b.mse[3] = 1000;
    b.want(!b.model.probation() && b.model.cmd() == kCmdDiscard, "discard out of margin in probation");

    // flag in the last probation strobe
    b.until([&] { return b.model.probation(); });
    b.run_strobes(SuperModel::probation_length(SuperModel::effective(b.cfg)) - 1);
    b.flag_once = 8;
    b.run_strobes(1);
    b.want(!b.model.probation() && !b.ckpt.any_valid(), "discard in the last probation strobe");
    b.promote_bank();
  });
}

void case_rollback_verify(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.start(rate);
    b.promote_bank();
    b.until([&] { return b.snap_running(); });
    b.run_strobes(2);

    // divergence with a snapshot running and a VALID bank
    b.mse[2] = 2000;
    b.until_state(kRecRollback, 20);
    const int64_t rollback = b.entered[kRecRollback];
    b.want(b.model.episode(), "X set at ROLLBACK");
    b.mse[2] = 1000;
    b.until_state(kRecVerify, 100);

    const RecCfg c = SuperModel::effective(b.cfg);
    const int64_t entry = b.strobes;
    b.until_state(kRecWatch, 1000);
    b.want(b.strobes - entry == SuperModel::verify_length(c), "VERIFY lasting its window");
    b.want(b.model.episode(), "X still set after VERIFY");

    // promotion clears X
    b.until([&] { return (b.model.cmd() & kCmdPromote) != 0; }, 200000);
    b.want(!b.model.episode(), "X clear after promote");

    // a second episode rolls back again once the first rollback is no longer recent
    while (b.strobes - rollback <= int64_t(c.episode_limit) * 256 + 2) b.run_strobes(1);
    b.mse[0] = 3500;
    b.until_state(kRecRollback, 20);
    b.mse[0] = 1000;
    b.until_state(kRecVerify, 100);
    b.until_state(kRecWatch, 1000);
  });
}

// A rollback stays recent for EPISODE_LIMIT * 256 strobes from its entry, also
// after the promotion that clears X: a divergence within that window goes to
// FR_REQ with a VALID bank, one after it rolls back.
void case_recent_rollback(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.cfg.div_count = 1;
    const RecCfg c = SuperModel::effective(b.cfg);
    const int64_t window = int64_t(c.episode_limit) * 256;

    auto promoted_after_rollback = [&] {
      b.start(rate);
      b.promote_bank();
      b.mse[0] = 2500;
      b.until_state(kRecRollback, 4);
      const int64_t rollback = b.entered[kRecRollback];
      b.mse[0] = 1000;
      b.until_state(kRecVerify, 100);
      b.until_state(kRecWatch, 1000);
      b.until([&] { return (b.model.cmd() & kCmdPromote) != 0; }, 200000);
      b.run_strobes(2);
      b.want(!b.model.episode() && b.ckpt.any_valid(), "X clear and a VALID bank after the promotion");
      b.want(b.strobes - rollback < window - 16, "promotion well within the window");
      return rollback;
    };

    // soon after the promotion
    int64_t rollback = promoted_after_rollback();
    b.mse[1] = 2500;
    b.until_state(kRecFrReq, 4);
    b.want(b.entered[kRecRollback] == rollback, "no second rollback after the promotion");
    b.want(b.model.cmd() == (kCmdAbandon | kCmdDiscard), "abandon and discard on the way to FR_REQ");
    b.mse[1] = 1000;

    // The loops below stop with b.strobes - rollback = window + d, so the next
    // strobe, which judges the divergence, lies window + d + 1 strobes after the
    // ROLLBACK entry. d = -2 is the last strobe of the window, d = -1 the first
    // one after it.
    rollback = promoted_after_rollback();
    while (b.strobes - rollback < window - 2) b.run_strobes(1);
    b.mse[3] = 2500;
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq && b.entered[kRecRollback] == rollback,
           "FR_REQ, not a second rollback, in the last strobe of the window");
    b.mse[3] = 1000;

    rollback = promoted_after_rollback();
    while (b.strobes - rollback < window - 1) b.run_strobes(1);
    b.want(b.model.state() == kRecWatch, "WATCH at the end of the window");
    b.mse[2] = 2500;
    b.run_strobes(1);
    b.want(b.model.state() == kRecRollback && b.entered[kRecRollback] > rollback,
           "a second rollback in the first strobe after the window");
    b.mse[2] = 1000;
    b.until_state(kRecVerify, 100);
  });
}

void case_rollback_fail(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.ckpt.rb_outcome = kEvtRbUncorrectable;
    b.ckpt.corrected_every = 3;
    b.start(rate);
    b.promote_bank();
    b.mse[1] = 2500;
    b.until_state(kRecRollback, 20);
    b.until_state(kRecFrReq, 100);

    b.ckpt.rb_outcome = kEvtRbDone;
    b.ckpt.force_empty = true;
    b.start(rate);
    b.promote_bank();
    b.mse[1] = 2500;
    b.until_state(kRecRollback, 20);
    b.until_state(kRecFrReq, 10);
    b.ckpt.force_empty = false;

    // rb_done with rb_corrected before it
    b.ckpt.corrected_every = 2;
    b.start(rate);
    b.promote_bank();
    b.mse[1] = 2500;
    b.until_state(kRecRollback, 20);
    b.mse[1] = 1000;
    b.until_state(kRecVerify, 100);
  });
}

void case_verify_rules(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const RecCfg c = SuperModel::effective(b.cfg);
    auto into_verify = [&] {
      b.start(rate);
      b.promote_bank();
      b.mse[0] = 2500;
      b.until_state(kRecRollback, 20);
      b.mse[0] = 1000;
      b.until_state(kRecVerify, 100);
    };

    // out of margin during the settle only
    into_verify();
    b.mse[0] = 2500;
    b.run_strobes(c.verify_settle - 1);
    b.mse[0] = 1000;
    b.until_state(kRecWatch, 200);

    // out of margin from the end of the settle, caught in the last strobe
    into_verify();
    b.run_strobes(c.verify_settle);
    b.mse[1] = 2500;
    b.run_strobes(c.div_count - 1);
    b.want(b.model.state() == kRecVerify, "VERIFY before the count");
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ on divergence in VERIFY");
    b.mse[1] = 1000;

    // out of margin through the settle, judged at its end
    into_verify();
    b.mse[1] = 2500;
    b.run_strobes(c.verify_settle);
    b.want(b.model.state() == kRecVerify, "VERIFY through the settle");
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ after the settle");
    b.mse[1] = 1000;

    // timing loss at once, outside a strobe where there is one
    into_verify();
    b.run_strobes(2);
    b.to_offstrobe();
    b.tloss_once = 2;
    b.until_state(kRecFrReq, 2);

    // flagged count
    into_verify();
    b.flag_pairs = 1;
    b.run_strobes(c.flag_limit);
    b.want(b.model.state() == kRecVerify, "VERIFY at FLAG_LIMIT flagged strobes");
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ above FLAG_LIMIT");
    b.flag_pairs = 0;

    // saturation in VERIFY
    into_verify();
    b.sat_rate = 0.5;
    b.until_state(kRecFrReq, 200);
    b.sat_rate = 0.0;
  });
}

void case_second_divergence(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.until_state(kRecRollback, 20);
    b.mse[0] = 1000;
    b.until_state(kRecWatch, 1000);
    b.run_strobes(30);
    b.mse[3] = 2500;
    b.until_state(kRecFrReq, 20);
    b.want(b.entered[kRecRollback] < b.entered[kRecWatch], "one rollback for the episode");
  });
}

void case_no_bank(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    // snapshot running, divergence at the first strobe out of margin
    b.cfg.div_count = 1;
    b.ckpt.snap_cycles = 80;
    b.start(rate);
    b.settle_reference();
    b.until([&] { return b.snap_running(); });
    b.run_strobes(3);
    b.mse[0] = 1000000;
    b.until_state(kRecFrReq, 2);
    b.want(b.model.cmd() == (kCmdAbandon | kCmdDiscard), "abandon on the way to FR_REQ");

    // PENDING bank, divergence by saturation
    b.ckpt.snap_cycles = 10;
    b.start(rate);
    b.settle_reference();
    b.until([&] { return b.model.probation(); });
    b.run_strobes(40);
    b.sat_rate = 1.0;
    b.until_state(kRecFrReq, 20);
    b.sat_rate = 0.0;
    b.want(b.model.cmd() == (kCmdAbandon | kCmdDiscard), "discard on the way to FR_REQ");

    // PENDING bank with a VALID one: ROLLBACK with discard
    b.start(rate);
    b.promote_bank();
    b.until([&] { return b.model.probation(); });
    b.run_strobes(3);
    b.mse[2] = 1800;
    b.until_state(kRecRollback, 2);
    b.want(b.model.cmd() == (kCmdRbStart | kCmdAbandon | kCmdDiscard), "rb_start with abandon and discard");
  });
}

void case_failure(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const RecCfg c = SuperModel::effective(b.cfg);

    // timing loss outside a strobe, judged at the next one
    b.start(rate);
    b.promote_bank();
    b.run_strobes(5);
    b.to_offstrobe();
    b.tloss_once = 8;
    b.run(1);
    b.until_state(kRecFrReq, 2);
    b.want(b.events(kEvtRollback) == 0, "failure skipping the rollback");

    // flagged count with a PENDING bank
    b.start(rate);
    b.settle_reference();
    b.until([&] { return b.model.probation(); });
    b.flag_pairs = 2;
    b.run_strobes(c.flag_limit);
    b.want(b.model.state() == kRecWatch, "WATCH at FLAG_LIMIT");
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ above FLAG_LIMIT");
    b.flag_pairs = 0;

    // interrupted flags, and flags of invalid vectors
    b.start(rate);
    for (int i = 0; i < 5; ++i) {
      b.flag_pairs = 1;
      b.run_strobes(c.flag_limit);
      b.flag_pairs = 0;
      b.run_strobes(1);
    }
    b.valid_mask = 14;
    b.flag_pairs = 1;
    b.run_strobes(c.flag_limit + 5);
    b.valid_mask = 15;
    b.flag_pairs = 0;
    b.want(b.model.state() == kRecWatch, "WATCH with interrupted flags");
  });
}

void case_saturation(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const RecCfg c = SuperModel::effective(b.cfg);
    const int period = CtrlGen::period(rate);

    // n saturation cycles in the first window, spread over its cycles
    auto window = [&](int count, bool timing) {
      b.start(rate);
      int placed = 0;
      for (int s = 0; s < c.sat_window; ++s) {
        for (int k = 0; k < period; ++k) {
          if (placed < count && (s * period + k) % 2 == 1) {
            if (timing) b.tim_sat_once = true;
            else b.sat_once = 3;
            ++placed;
          }
          b.step();
        }
      }
      b.run(1);
    };
    window(c.sat_limit, false);
    b.want(b.model.state() == kRecWatch, "WATCH at SAT_LIMIT");
    window(c.sat_limit + 1, false);
    b.want(b.model.state() == kRecFrReq, "FR_REQ above SAT_LIMIT");
    window(c.sat_limit + 1, true);
    b.want(b.model.state() == kRecFrReq, "FR_REQ on tim_sat");

    // saturation of a flagged vector does not count, another pair's does
    b.cfg.flag_limit = 60000;
    b.start(rate);
    b.flag_pairs = 1;
    for (int i = 0; i < 2 * c.sat_window; ++i) {
      b.until([&] { return b.gen.strobe(); }, 8);
      b.sat_once = 1;
      b.step();
    }
    b.want(b.model.state() == kRecWatch, "WATCH with flagged saturations");
    b.sat_once = 2;
    b.until([&] { return b.gen.strobe(); }, 8);
    b.step();
    b.flag_pairs = 0;
    b.cfg.flag_limit = c.flag_limit;

    // the last strobe cycle belongs to its window, the next window starts from zero
    for (int extra = 0; extra < 2; ++extra) {
      b.start(rate);
      const int64_t entry = b.strobes;
      for (int i = 0; i < c.sat_limit - 1 + extra; ++i) {
        b.tim_sat_once = true;
        b.run(2);
      }
      b.until([&] { return b.gen.strobe() && b.strobes - entry == c.sat_window - 1; }, 10000);
      b.sat_once = 5;
      b.run(1);
      if (extra) {
        b.want(b.model.state() == kRecFrReq, "FR_REQ at the last strobe of the window");
        continue;
      }
      for (int i = 0; i < c.sat_limit; ++i) {
        b.until([&] { return b.gen.strobe(); }, 8);
        b.tim_sat_once = true;
        b.run(1);
      }
      b.run_strobes(c.sat_window * 2);
      b.want(b.model.state() == kRecWatch, "WATCH across a window edge");
    }

    // many events in one cycle count once
    b.start(rate);
    for (int i = 0; i < c.sat_limit; ++i) {
      b.sat_once = 15;
      b.tim_sat_once = true;
      b.run(1);
    }
    b.run_strobes(c.sat_window);
    b.want(b.model.state() == kRecWatch, "WATCH with events of one cycle counted once");
  });
}

void case_fast_retrain(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    // acknowledge ignored before the request and in the strobe that enters FR_REQ
    const int64_t ignored = b.events(kEvtAckIgnored);
    b.start(rate);
    b.ack_once = true;
    b.run(2);
    b.mse[0] = 3500;
    b.run_strobes(b.cfg.div_count - 1);
    b.until([&] { return b.gen.strobe(); }, 8);
    b.ack_once = true;
    b.step();
    b.want(b.model.state() == kRecFrReq && b.model.fr_req(), "FR_REQ with the acknowledge of its strobe ignored");
    b.mse[0] = 1000;
    b.ack_once = true;
    b.run(1);
    b.want(!b.model.fr_req() || b.model.state() != kRecFrReq, "request dropped by the acknowledge");
    b.ack_once = true;
    b.run(1);
    b.until_state(kRecReadapt, 2);
    const int64_t entry = b.entered[kRecReadapt];
    b.ack_once = true;
    b.run(2);
    b.want(b.events(kEvtAckIgnored) - ignored == 4, "four ignored acknowledges");
    const RecCfg c = SuperModel::effective(b.cfg);
    b.until([&] { return b.strobes - entry == c.readapt - 1; }, 1000);
    b.want(b.model.state() == kRecReadapt, "READAPT before its end");
    b.run_strobes(1);
    b.want(b.model.state() == kRecWatch, "WATCH after READAPT");

    // acknowledge in the strobe that times out
    b.ack_delay = -1;
    b.start(rate);
    b.mse[0] = 3500;
    b.until_state(kRecFrReq, 20);
    b.mse[0] = 1000;
    b.run_strobes(c.ack_timeout - 1);
    b.until([&] { return b.gen.strobe(); }, 8);
    b.ack_once = true;
    b.run(1);
    b.want(b.model.state() == kRecReadapt, "acknowledge winning over the time-out");

    // automatic acknowledge after a few cycles, READAPT ending out of margin
    b.ack_delay = 5;
    b.start(rate);
    b.mse[0] = 3500;
    b.until_state(kRecFrReq, 20);
    b.until_state(kRecReadapt, 10);
    b.until_state(kRecFull, 100);
    b.want(b.model.evt() == kEvtFullRetrain, "full_retrain on READAPT out of margin");
    b.ack_once = true;
    b.run(2);
  });
}

void case_ack_timeout(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const RecCfg c = SuperModel::effective(b.cfg);
    b.start(rate);
    b.tloss_once = 1;
    b.until_state(kRecFrReq, 4);
    const int64_t entry = b.strobes;
    b.until_state(kRecFull, 1000);
    b.want(b.strobes - entry == c.ack_timeout, "FULL after ACK_TIMEOUT strobes");
    b.want(!b.model.fr_req(), "request dropped at the time-out");
    b.ack_once = true;
    b.run_strobes(50);
    b.want(b.model.state() == kRecFull, "FULL staying in DATA");
    b.mse[0] = 1000000;
    b.flag_pairs = 3;
    b.tloss_once = 1;
    b.run_strobes(50);
    b.flag_pairs = 0;
    b.want(b.model.state() == kRecFull, "FULL deaf to failures");
    b.mode_i = kModeTrain;
    b.run_strobes(1);
    b.want(b.model.state() == kRecIdle, "IDLE on TRAIN");
    b.set_mse(1000);
  });
}

void case_episode_limit(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    // X set in WATCH, no promotion in reach
    b.cfg.episode_limit = 2;
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.until_state(kRecRollback, 20);
    const int64_t entry = b.strobes;
    b.mse[0] = 1000;
    b.until_state(kRecWatch, 1000);
    b.until_state(kRecFrReq, 2000);
    b.want(b.strobes - entry == 512, "FR_REQ at EPISODE_LIMIT * 256");

    // in ROLLBACK, with rb_stop
    b.cfg.episode_limit = 1;
    b.ckpt.rb_cycles = 4 * 300;
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.until_state(kRecRollback, 20);
    b.until_state(kRecFrReq, 300);
    b.want(b.model.cmd() == kCmdRbStop, "rb_stop at the episode limit");
    b.ckpt.rb_cycles = 15;

    // after READAPT, counted from the entry into FR_REQ
    b.cfg.episode_limit = 1;
    b.ack_delay = 2;
    b.cfg.readapt = 5;
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.until_state(kRecRollback, 20);
    b.mse[0] = 1000;
    b.until_state(kRecVerify, 100);
    b.run_strobes(3);
    b.tloss_once = 4;
    b.until_state(kRecFrReq, 3);
    b.until_state(kRecWatch, 100);
    b.want(b.model.episode(), "WATCH with X after READAPT");
    const int64_t back = b.strobes;
    b.until_state(kRecFrReq, 1000);
    b.want(b.strobes - back == 256, "episode timer from the FR_REQ entry");

    // in VERIFY
    b.cfg = Bench::small_config();
    b.cfg.episode_limit = 1;
    b.cfg.verify = 1000;
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.until_state(kRecRollback, 20);
    b.mse[0] = 1000;
    b.until_state(kRecVerify, 100);
    b.until_state(kRecFrReq, 300);
  });
}

void case_priorities(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const RecCfg c = SuperModel::effective(b.cfg);

    // exit over failure and divergence
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.run_strobes(c.div_count - 1);
    b.until([&] { return b.gen.strobe(); }, 8);
    b.tloss_once = 1;
    b.mode_i = kModeQuiet;
    b.run(1);
    b.want(b.model.state() == kRecIdle, "IDLE over failure and divergence");
    b.set_mse(1000);

    // failure over divergence with a VALID bank
    b.mode_i = kModeOff;
    b.start(rate);
    b.promote_bank();
    b.mse[0] = 2500;
    b.run_strobes(c.div_count - 1);
    b.until([&] { return b.gen.strobe(); }, 8);
    b.tloss_once = 1;
    b.run(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ over ROLLBACK");
    b.mse[0] = 1000;

    // ROLLBACK ignores failures, and its episode limit wins over an rb_done of the
    // same strobe, reported in the strobe cycle or in the cycle before
    const int period = CtrlGen::period(rate);
    for (int early = 0; early < (period > 1 ? 2 : 1); ++early) {
      b.cfg.episode_limit = 1;
      b.ckpt.rb_cycles = 256 * period - 2 - early;   // its events arrive one cycle late
      b.start(rate);
      b.promote_bank();
      b.mse[0] = 2500;
      b.until_state(kRecRollback, 20);
      b.mse[0] = 1000;
      b.tloss_once = 1;
      b.flag_pairs = 15;
      b.run_strobes(c.flag_limit + 2);
      b.flag_pairs = 0;
      b.want(b.model.state() == kRecRollback, "ROLLBACK deaf to failures");
      b.until_state(kRecFrReq, 300);
      b.want(b.model.cmd() == kCmdRbStop && b.rb_done_cycle == b.cycles - 1 - early,
             "episode limit over rb_done");
    }
    b.cfg.episode_limit = 20;
    b.ckpt.rb_cycles = 15;

    // divergence over the snapshot rules: snap_done collected at the divergence strobe
    b.cfg.div_count = 1;
    b.ckpt.snap_cycles = 7;
    b.start(rate);
    b.promote_bank();
    b.until([&] { return b.ckpt.snap_busy; });
    bool completed = false;
    for (int guard = 0; guard < 100; ++guard) {
      const bool completes = b.ckpt.snap_busy && b.ckpt.snap_left == 0;
      if (b.gen.strobe() && (completed || completes)) {
        b.mse[3] = 2500;
        b.step();
        break;
      }
      completed = completed || completes;
      b.step();
    }
    b.mse[3] = 1000;
    b.want(b.model.state() == kRecRollback && b.model.cmd() == (kCmdRbStart | kCmdAbandon | kCmdDiscard),
           "ROLLBACK with discard at the strobe of snap_done");
    b.run(2);
  });
}

// Bank states as CKPT_STATUS shows them in the strobe cycle. At a period of one
// clock the strobe after a promote still sees the bank PENDING.
void case_status_view(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const bool single = CtrlGen::period(rate) == 1;

    // divergence at the first strobe after the promote decision
    b.cfg.div_count = 1;
    b.start(rate);
    b.settle_reference();
    b.until([&] { return (b.model.cmd() & kCmdPromote) != 0; }, 400000);
    b.until([&] { return b.gen.strobe(); }, 8);
    b.mse[1] = 2500;
    b.step();
    b.mse[1] = 1000;
    if (single) {
      b.want(b.model.state() == kRecFrReq && b.model.cmd() == (kCmdAbandon | kCmdDiscard),
             "FR_REQ while the promoted bank still shows PENDING");
    } else {
      b.want(b.model.state() == kRecRollback, "ROLLBACK once the bank shows VALID");
    }

    // snapshot interval of one strobe after a promote
    b.cfg = Bench::small_config();
    b.cfg.snap_interval = 1;
    b.start(rate);
    b.settle_reference();
    b.until([&] { return (b.model.cmd() & kCmdPromote) != 0; }, 400000);
    const int64_t promoted = b.strobes;
    b.until([&] { return (b.model.cmd() & kCmdSnapStart) != 0; }, 100);
    b.want(b.strobes - promoted == (single ? 2 : 1), "snap_start after the promote shows");
    b.run(2);
  });
}

void case_idle_exits(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    // reach a state, then leave it in one of four ways
    auto reach = [&](int state) {
      b.mode_i = kModeOff;
      b.cfg = Bench::small_config();
      b.ckpt = CkptStub();
      b.ckpt.rb_cycles = 400;
      b.ack_delay = -1;
      b.start(rate);
      switch (state) {
        case kRecWatch:
          b.settle_reference();
          b.until([&] { return b.snap_running(); });
          break;
        case kRecRollback:
        case kRecVerify:
          b.promote_bank();
          b.mse[0] = 2500;
          b.until_state(kRecRollback, 20);
          b.mse[0] = 1000;
          b.ckpt.rb_cycles = 15;
          if (state == kRecVerify) b.until_state(kRecVerify, 500);
          break;
        case kRecFrReq:
        case kRecReadapt:
        case kRecFull:
          b.tloss_once = 1;
          b.until_state(kRecFrReq, 4);
          if (state == kRecReadapt) {
            b.ack_once = true;
            b.until_state(kRecReadapt, 4);
          }
          if (state == kRecFull) b.until_state(kRecFull, 100);
          break;
      }
      b.run_strobes(2);
      b.want(b.model.state() == state, std::string("state ") + state_name(state));
    };

    for (int state = kRecWatch; state <= kRecFull; ++state) {
      for (int way = 0; way < 4; ++way) {
        reach(state);
        switch (way) {
          case 0:
            b.mode_i = kModeTrain;
            break;
          case 1:
            b.cfg.rec_en = false;
            break;
          case 2:
            b.phase_once = kPhaseHold;
            break;
          case 3:
            b.rate_i = rates()[(std::find(rates().begin(), rates().end(), rate) - rates().begin() + 1)
                                % rates().size()];
            break;
        }
        b.until([&] { return b.gen.strobe(); }, 8);
        b.run(way == 3 ? 2 : 1);
        b.want(b.model.state() == kRecIdle, std::string("IDLE from ") + state_name(state));
        b.want(b.model.cmd() == (kCmdRbStop | kCmdAbandon | kCmdInvalidate), "exit commands");
        b.want(!b.model.ref_valid() && !b.model.episode() && !b.model.fr_req(), "IDLE cleared");
        b.run_strobes(5);
        if (way == 3) b.set_rate(rate);
      }
    }
  });
}

// a stop of the training schedule raises full_retrain in any mode and state
void case_train_stop(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    b.start(rate);
    const int64_t before = b.events(kEvtFullRetrain);
    b.stop_once = true;
    b.run_strobes(3);
    b.want(b.events(kEvtFullRetrain) == before + 1, "full_retrain for a stop in WATCH");
    b.want(b.model.state() == kRecWatch, "a stop leaves the recovery state alone");

    b.mode_i = kModeTrain;
    b.run_strobes(4);
    for (int en = 0; en < 2; ++en) {
      b.cfg.rec_en = en != 0;
      b.stop_once = true;
      b.run_strobes(3);
    }
    b.want(b.events(kEvtFullRetrain) == before + 3, "full_retrain for a stop in TRAIN whatever REC_EN");
    b.want(b.model.state() == kRecIdle, "IDLE in TRAIN");
    b.cfg.rec_en = true;
  });
}

void case_rate_change(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    const int other = rates()[(std::find(rates().begin(), rates().end(), rate) - rates().begin() + 1) % rates().size()];
    b.start(rate);
    b.promote_bank();
    const int64_t before = b.events(kEvtFullRetrain);
    b.set_rate(other);
    b.run(1);
    b.want(b.events(kEvtFullRetrain) == before + 1 && b.model.state() == kRecIdle, "full_retrain on a rate change");
    b.until_state(kRecWatch, 20);

    // with REC_EN clear, in TRAIN and QUIET, and not in OFF
    b.cfg.rec_en = false;
    b.set_rate(rate);
    b.mode_i = kModeTrain;
    b.run_strobes(4);
    b.set_rate(other);
    b.mode_i = kModeQuiet;
    b.run_strobes(4);
    b.set_rate(rate);
    b.run(1);
    b.want(b.events(kEvtFullRetrain) == before + 4, "full_retrain whatever REC_EN and mode");
    b.mode_i = kModeOff;
    b.run_strobes(2);
    b.set_rate(other);
    b.run(1);
    b.want(b.events(kEvtFullRetrain) == before + 4, "no full_retrain in OFF");
    b.cfg.rec_en = true;
    b.run_strobes(3);

    // in FULL, reported again
    b.set_rate(rate);
    b.mode_i = kModeData;
    b.until_state(kRecWatch, 20);
    b.tloss_once = 1;
    b.until_state(kRecFull, 200);
    b.set_rate(other);
    b.run(2);

    // FULL entered at the strobe that samples the new rate, reported twice
    b.set_rate(rate);
    b.until_state(kRecWatch, 20);
    b.tloss_once = 1;
    b.until_state(kRecFrReq, 4);
    const RecCfg c = SuperModel::effective(b.cfg);
    b.run_strobes(c.ack_timeout - 1);
    const int64_t full_before = b.events(kEvtFullRetrain);
    b.rate_i = other;
    b.until([&] { return b.gen.flush; }, 8);
    b.want(b.model.state() == kRecFull, "FULL at the strobe sampling the rate");
    b.run(2);
    b.want(b.events(kEvtFullRetrain) == full_before + 2, "full_retrain for FULL and for the flush");

    // acknowledge in the flush cycle while the request is high is taken
    b.set_rate(rate);
    b.until_state(kRecWatch, 20);
    b.tloss_once = 1;
    b.until_state(kRecFrReq, 4);
    const int64_t ignored = b.events(kEvtAckIgnored);
    b.rate_i = other;
    b.until([&] { return b.gen.flush; }, 8);
    b.ack_once = true;
    b.run(3);
    b.want(b.model.state() == kRecIdle && b.events(kEvtAckIgnored) == ignored, "acknowledge taken in the flush");
  });
}

void case_zero_counts(Bench& b) {
  each_rate(b, [](Bench& b, int rate) {
    RecCfg zero = Bench::small_config();
    zero.div_count = zero.ref_settle = zero.sat_window = zero.sat_limit = zero.snap_interval = 0;
    zero.probation = zero.verify = zero.verify_settle = zero.ack_timeout = zero.readapt = 0;
    zero.flag_limit = zero.episode_limit = 0;

    // every count at 0 through a whole episode
    b.cfg = zero;
    b.ack_delay = 0;
    b.start(rate);
    b.run_strobes(1);
    b.want(b.model.ref_valid(), "reference after one strobe");
    b.promote_bank();
    b.mse[0] = 2500;
    b.run_strobes(1);
    b.want(b.model.state() == kRecRollback, "ROLLBACK after one strobe out of margin");
    b.mse[0] = 1000;
    b.until_state(kRecVerify, 100);
    b.run_strobes(2);
    b.want(b.model.state() == kRecWatch, "VERIFY of two strobes");
    b.mse[0] = 2500;
    b.run_strobes(1);
    b.want(b.model.state() == kRecFrReq, "FR_REQ with X");
    b.mse[0] = 1000;
    b.until_state(kRecReadapt, 4);
    b.run_strobes(1);
    b.want(b.model.state() == kRecWatch, "READAPT of one strobe");

    // saturation: two cycles in a one-strobe window
    b.start(rate);
    b.sat_once = 1;
    b.run(1);
    b.run_strobes(3);
    b.want(b.model.state() == kRecWatch, "one saturation cycle allowed");
    b.until([&] { return b.gen.strobe(); }, 8);
    const bool single = CtrlGen::period(rate) == 1;
    if (!single) {
      b.step();
      b.sat_once = 1;
      b.until([&] { return b.gen.strobe(); }, 8);
      b.tim_sat_once = true;
      b.step();
      b.want(b.model.state() == kRecFrReq, "two saturation cycles in a window of one strobe");
    }

    // flags: two flagged strobes fail
    b.ack_delay = -1;
    b.start(rate);
    b.flag_once = 1;
    b.run_strobes(1);
    b.want(b.model.state() == kRecWatch, "one flagged strobe allowed");
    b.flag_pairs = 1;
    b.run_strobes(1);
    b.flag_pairs = 0;
    b.want(b.model.state() == kRecFrReq, "two flagged strobes fail");
    b.run_strobes(1);
    b.want(b.model.state() == kRecFull, "time-out after one strobe");
  });
}

// Counts at the top of their fields, where sums and cycle counts need more than
// 16 bits, and a reference near 2^23 whose margin needs 25 bits
void case_wide_counts(Bench& b) {
  const int fast = rates().front();
  const int slow = rates().back();

  // saturation cycles above 65535 in one window, only possible below one strobe per clock
  b.cfg = Bench::small_config();
  b.cfg.sat_window = 65535;
  b.cfg.sat_limit = 65535;
  b.cfg.div_count = 65535;
  b.start(slow);
  const int64_t entry = b.cycles;
  b.sat_rate = 1.0;
  b.until_state(kRecFrReq, 70000);
  b.sat_rate = 0.0;
  b.want(b.cycles - entry >= 65536 && b.cycles - entry < 65536 + CtrlGen::period(slow),
         "divergence at 65536 saturation cycles");

  // probation of DIV_COUNT + 4096 strobes
  b.cfg = Bench::small_config();
  b.cfg.div_count = 65535;
  b.cfg.probation = 100;
  b.start(fast);
  b.settle_reference();
  int64_t collected = -1;
  b.until([&] {
    if (b.model.probation() && collected < 0) collected = b.strobes;
    return (b.model.cmd() & kCmdPromote) != 0;
  }, 400000);
  b.want(b.strobes - collected == 65535 + 4096, "probation of 69631 strobes");
  b.run(2);

  // VERIFY_SETTLE + DIV_COUNT above 65535: the episode limit ends VERIFY first
  b.cfg = Bench::small_config();
  b.cfg.div_count = 30000;
  b.cfg.verify = 0;
  b.cfg.verify_settle = 40000;
  b.cfg.episode_limit = 255;
  b.start(fast);
  b.promote_bank();
  b.cfg.sat_window = 4;
  b.cfg.sat_limit = 1;
  b.sat_rate = 1.0;
  b.until_state(kRecRollback, 10);
  b.sat_rate = 0.0;
  const int64_t rollback = b.strobes;
  b.until_state(kRecVerify, 100);
  b.until([&] { return b.model.state() != kRecVerify; }, 300000);
  b.want(b.model.state() == kRecFrReq && b.strobes - rollback == 255 * 256, "episode limit within VERIFY");
  b.run(2);

  // reference near 2^23 with DIV_SHIFT 0, then an MSE far below it
  b.cfg = Bench::small_config();
  b.cfg.div_shift = 0;
  b.cfg.div_count = 65535;
  b.cfg.ref_settle = 1;
  b.cfg.snap_interval = 1;
  b.start(fast);
  b.set_mse((1u << 23) + 100);
  b.run_strobes(2);
  b.want(b.model.ref_valid() && b.model.ref(0) == (1u << 23) + 100, "reference near 2^23");
  b.set_mse(1000);
  b.run_strobes(1);
  b.want(b.model.cmd() == kCmdSnapStart, "snapshot at the first strobe within margin");
  b.run(2);
}

// ============================================================================
// Seeded random runs
// ============================================================================

// Each regime of a few thousand cycles is a healthy link or one disturbance,
// such as an MSE step, a slow drift, MSE at the ceiling, a flag or saturation
// burst or timing loss. Link events and new settings fall in between.
void random_run(Bench& b, bool live) {
  const int64_t cycles = std::getenv("SUPER_RANDOM_CYCLES") ? std::atoll(std::getenv("SUPER_RANDOM_CYCLES")) : 1000000;
  int64_t reached[7] = {};
  for (int rate : rates()) {
    b.reset();
    b.set_rate(rate);
    const int64_t end = b.cycles + cycles;
    int64_t regime_end = 0;
    int      kind = 0;
    int      pair = 0;
    uint32_t base[kPairs] = {1000, 1000, 1000, 1000};
    uint32_t level = 0;
    while (b.cycles < end && b.errors <= 20) {
      if (b.cycles >= regime_end) {
        regime_end = b.cycles + b.uniform(500, 30000);
        kind = b.uniform(0, 9) < 5 ? 0 : b.uniform(1, 6);
        if (b.ckpt.any_valid() && !b.model.episode() && b.chance(0.5)) kind = b.uniform(1, 3);
        pair = b.uniform(0, 3);
        for (uint32_t& m : base) m = uint32_t(b.uniform(600, 1400));
        level = base[pair];

        // whole settings, in IDLE only unless live
        if (b.model.state() == kRecIdle || b.chance(0.1)) {
          RecCfg c = Bench::small_config();
          c.div_shift = b.uniform(0, 4);
          c.div_count = b.uniform(0, 12);
          c.ref_settle = b.uniform(0, 40);
          c.sat_window = b.uniform(0, 24);
          c.sat_limit = b.uniform(1, 8);
          c.snap_interval = b.uniform(0, 20);
          c.probation = b.chance(0.5) ? b.uniform(0, 100) : b.uniform(4000, 6000);
          c.verify = b.uniform(0, 40);
          c.verify_settle = b.uniform(0, 15);
          c.ack_timeout = b.uniform(0, 30);
          c.readapt = b.uniform(0, 40);
          c.flag_limit = b.uniform(1, 10);
          c.episode_limit = b.uniform(0, 30);
          c.mse_ceil = uint32_t(b.uniform(1500, int(kMseCeilMax)));
          c.rec_en = b.cfg.rec_en;
          if (live || b.model.state() == kRecIdle) b.cfg = c;
        }
        b.ckpt.snap_cycles = b.uniform(1, 40);
        b.ckpt.rb_cycles = b.chance(0.1) ? b.uniform(200, 2000) : b.uniform(1, 60);
        b.ckpt.rb_outcome = b.chance(0.15) ? kEvtRbUncorrectable : kEvtRbDone;
        b.ckpt.force_empty = b.chance(0.05);
        b.ckpt.corrected_every = b.uniform(0, 3);
        b.spurious_ack = b.chance(0.6) ? 0.0 : 0.002;
        b.offstrobe_valid = b.chance(0.5) ? 0.0 : 0.3;
        b.ack_delay = b.chance(0.2) ? -1 : b.uniform(0, 40);
        b.flag_rate = kind == 4 ? 0.3 : b.chance(0.7) ? 0.0 : 0.0005;
        b.sat_rate = kind == 5 ? 0.1 : b.chance(0.6) ? 0.0 : 0.002;
        b.tim_sat_rate = b.chance(0.8) ? 0.0 : 0.001;
        b.tloss_rate = kind == 6 ? 0.0005 : 0.0;
        b.apb_write_rate = b.chance(0.8) ? 0.0 : 0.01;
        b.stop_rate = b.chance(0.8) ? 0.0 : 0.0005;
      }

      // single fields changed in any state
      if (live && b.chance(0.0005)) {
        RecCfg& c = b.cfg;
        switch (b.uniform(0, 13)) {
          case 0: c.div_count = b.uniform(0, 12); break;
          case 1: c.ref_settle = b.uniform(0, 40); break;
          case 2: c.sat_window = b.uniform(0, 24); break;
          case 3: c.sat_limit = b.uniform(0, 8); break;
          case 4: c.snap_interval = b.uniform(0, 20); break;
          case 5: c.probation = b.uniform(0, 6000); break;
          case 6: c.verify = b.uniform(0, 40); break;
          case 7: c.verify_settle = b.uniform(0, 15); break;
          case 8: c.ack_timeout = b.uniform(0, 30); break;
          case 9: c.readapt = b.uniform(0, 40); break;
          case 10: c.flag_limit = b.uniform(0, 10); break;
          case 11: c.episode_limit = b.uniform(0, 30); break;
          case 12: c.div_shift = b.uniform(0, 7); break;
          default: c.mse_ceil = uint32_t(b.uniform(1500, int(kMseCeilMax))); break;
        }
      }

      // link events
      if (b.chance(0.00002)) b.mode_i = b.uniform(0, 2);
      if (b.model.state() == kRecFull && b.chance(0.0005)) b.mode_i = b.uniform(0, 2);
      if (b.mode_i != kModeData && b.chance(0.002)) b.mode_i = kModeData;
      if (b.chance(0.00001)) b.rate_i = rates()[size_t(b.uniform(0, int(rates().size()) - 1))];
      if (b.chance(0.00001)) b.cfg.rec_en = false;
      if (!b.cfg.rec_en && b.chance(0.001)) b.cfg.rec_en = true;
      if (b.chance(0.000003)) b.reset(b.uniform(1, 3));
      if (b.chance(0.000005)) b.phase_once = b.uniform(0, 5);

      // MSE of the regime
      if (kind == 2 && b.chance(0.01)) ++level;
      for (int p = 0; p < kPairs; ++p) b.mse[p] = base[p] + uint32_t(b.uniform(0, 15));
      if (kind == 1) b.mse[pair] = base[pair] + 900 + uint32_t(b.uniform(0, 2000));
      if (kind == 2) b.mse[pair] = level;
      if (kind == 3) b.mse[pair] = b.cfg.mse_ceil + uint32_t(b.uniform(0, 4)) - 2;
      b.step();
      if (b.gen.strobe()) ++reached[b.model.state()];
    }
  }
  std::string line;
  for (int s = 0; s < 7; ++s) line += std::string(" ") + state_name(s) + " " + std::to_string(reached[s]);
  std::printf("  [random] strobes per state:%s\n", line.c_str());
  std::printf("  [random] events: promoted %lld rollback %lld fast_retrain %lld full_retrain %lld ack_ignored %lld\n",
              (long long)b.events(kEvtPromoted), (long long)b.events(kEvtRollback),
              (long long)b.events(kEvtFastRetrain), (long long)b.events(kEvtFullRetrain),
              (long long)b.events(kEvtAckIgnored));
  for (int s = 1; s < 7; ++s)
    if (reached[s] == 0) b.fail(std::string("random run never in ") + state_name(s));
  for (int i = 0; i < 5; ++i)
    if (b.rec_events[i] == 0) b.fail("random run without event bit " + std::to_string(i));
}

void case_random(Bench& b) { random_run(b, false); }
void case_random_live(Bench& b) { random_run(b, true); }

// ============================================================================
// Runner
// ============================================================================

struct Case {
  const char* name;
  void (*body)(Bench&);
};

const Case kCases[] = {
    {"idle_entry", case_idle_entry},
    {"reference", case_reference},
    {"ceiling", case_ceiling},
    {"snapshot_promote", case_snapshot_promote},
    {"snapshot_abandon", case_snapshot_abandon},
    {"probation_discard", case_probation_discard},
    {"rollback_verify", case_rollback_verify},
    {"recent_rollback", case_recent_rollback},
    {"rollback_fail", case_rollback_fail},
    {"verify_rules", case_verify_rules},
    {"second_divergence", case_second_divergence},
    {"no_bank", case_no_bank},
    {"failure", case_failure},
    {"saturation", case_saturation},
    {"fast_retrain", case_fast_retrain},
    {"ack_timeout", case_ack_timeout},
    {"episode_limit", case_episode_limit},
    {"priorities", case_priorities},
    {"status_view", case_status_view},
    {"idle_exits", case_idle_exits},
    {"rate_change", case_rate_change},
    {"train_stop", case_train_stop},
    {"zero_counts", case_zero_counts},
    {"wide_counts", case_wide_counts},
    {"random", case_random},
    {"random_live", case_random_live},
};

uint64_t seed_of(const std::string& name, uint64_t base) {
  uint64_t h = 1469598103934665603ull ^ base;
  for (char c : name) h = (h ^ uint8_t(c)) * 1099511628211ull;
  return h;
}

}  // namespace

int main(int argc, char** argv) {
  std::string only;
  uint64_t base = 1;
  int64_t limit = 40000000;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--case" && i + 1 < argc) only = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) base = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--watchdog" && i + 1 < argc) limit = std::strtoll(argv[++i], nullptr, 0);
    else if (arg == "--list") {
      for (const Case& c : kCases) std::printf("%s.%s\n", kBuild, c.name);
      return 0;
    }
  }

  int failed = 0;
  int ran = 0;
  for (const Case& c : kCases) {
    if (!only.empty() && only != c.name) continue;
    ++ran;
    std::string reason;
    int errors = 0;
    try {
      Bench bench(c.name, seed_of(c.name, base), limit, argc, argv);
      c.body(bench);
      errors = bench.errors;
      if (errors) reason = std::to_string(errors) + (errors == 1 ? " error" : " errors");
    } catch (const Watchdog& w) {
      errors = 1;
      reason = w.what();
    } catch (const std::exception& e) {
      errors = 1;
      reason = e.what();
    }
    if (errors) {
      ++failed;
      std::printf("FAIL %s.%s (%s)\n", kBuild, c.name, reason.c_str());
    } else {
      std::printf("PASS %s.%s\n", kBuild, c.name);
    }
    std::fflush(stdout);
  }
  if (ran == 0) {
    std::printf("FAIL %s.%s (no such case)\n", kBuild, only.c_str());
    return 1;
  }
  return failed ? 1 : 0;
}
