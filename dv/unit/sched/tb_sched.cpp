// ============================================================================
// tb_sched.cpp : dk_sched testbench against a schedule model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vdk_sched_tb.h"
#include "verilated.h"

#ifndef SCHED_AP_BUILD
#define SCHED_AP_BUILD 0
#endif

// ============================================================================
// Codes
// ============================================================================

enum { kModeOff = 0, kModeQuiet = 1, kModeTrain = 2, kModeData = 3 };
enum { kOff = 0, kHold = 1, kQset = 2, kQcan = 3, kTset = 4, kTadp = 5, kDtrk = 6, kTdfe = 7 };

static const char* phase_name(int p) {
  static const char* names[] = {"OFF", "HOLD", "QSET", "QCAN", "TSET", "TADP", "DTRK", "TDFE"};
  return names[p & 7];
}

struct Cfg {
  bool     sched_en = true;
  bool     echo_en = true;
  bool     next_en = true;
  bool     ffe_en = true;
  bool     dfe_en = true;
  int      canc_q = 6;
  int      canc_t = 12;
  int      canc_d = 13;
  int      ffe_start = 3;
  int      ffe_floor = 5;
  int      dfe_shift = 5;
  int      holdoff = 2;
  int      anneal = 3;
  int      q_settle = 3;
  int      t_settle = 4;
  uint32_t export_mse = 0xC00;
  int      export_dwell = 4;
  bool     preset_en = false;
  bool     ffe_pc = false;
  int      ffe_hold = 6;
  int      train_limit = 0;
  bool     gain_en = false;
  bool     main_en = false;
  bool     b1_en = false;
  int      restart_limit = 2;
  int      gain_min = 864;
  int      gain_max = 1440;
  int      b1_window = 0x800;
};

struct In {
  bool     rst_n = false;
  bool     strobe = false;
  bool     flush = false;
  int      rate = 0;
  int      cur_mode = kModeOff;
  int      mode = kModeOff;
  Cfg      cfg;
  uint32_t mse[4] = {};
  bool     busy = false;
  bool     freeze_next = false;
  bool     readapt_next = false;
  int      main_tap = 15;
  int16_t  gain[4] = {};
  int16_t  b1[4] = {};
  int16_t  b1_preset[4] = {};
};

struct Out {
  bool agc_hold = false, dc_hold = false, blw_hold = false, tim_hold = false;
  bool echo_en = false, next_en = false, canc_quiet = false;
  int  canc_shift = 0;
  bool ffe_en = false;
  int  ffe_shift = 0;
  bool ffe_init = false, dfe_en = false, dfe_upd = false;
  int  dfe_shift = 0;
  bool dfe_init = false, preset = false, ffe_pc = false;
  int  phase = 0, anneal = 0;
  bool start = false, guard_fail = false, restart = false, stop = false;

  bool operator==(const Out& o) const { return std::memcmp(this, &o, sizeof(Out)) == 0; }
};

// ============================================================================
// Model of the Interface Specification, sections 13.1 to 13.5
// ============================================================================

class Model {
 public:
  Model() { reset(); }

  void reset() {
    phase_ = kOff;
    timer_ = 0;
    anneal_ = 0;
    dwell_ = 0;
    started_ = false;
    freeze_ = false;
    stopped_ = false;
    train_timer_ = 0;
    restarts_ = 0;
    b1_armed_ = false;
    for (bool& f : pair_fail_) f = false;
    reg_ = Out();
  }

  // registered outputs of this cycle and the stop, which leaves unregistered
  Out outputs(const In& in) const {
    Out out = reg_;
    out.phase = phase_;
    out.anneal = anneal_;
    if (!in.rst_n) return Out();
    out.stop = judge(in).stop;
    return out;
  }

  void clock(const In& in) {
    if (!in.rst_n) {
      reset();
      return;
    }
    const Cfg& c = in.cfg;
    const Judge j = judge(in);
    const bool mode_change = in.strobe && in.mode != in.cur_mode;

    // phase, timer and anneal shift
    int  phase = phase_;
    int  timer = timer_;
    int  anneal = anneal_;
    bool enter_tset = false;
    bool end_tset = false;
    if (in.flush) {
      phase = in.cur_mode == kModeOff ? kOff : kHold;
      timer = 0;
    } else if (mode_change) {
      phase = in.mode == kModeOff ? kOff : kHold;
      timer = 0;
    } else if (j.restart) {
      phase = kTset;
      timer = 0;
      enter_tset = true;
    } else if (in.strobe) {
      if (phase_ == kHold || phase_ == kQset || phase_ == kTset || phase_ == kTdfe) {
        int limit = phase_ == kHold ? c.holdoff : phase_ == kQset ? c.q_settle
                  : phase_ == kTset ? c.t_settle : c.ffe_hold;
        if (timer_ + 1 >= std::max(limit, 1)) {
          timer = 0;
          if (phase_ == kHold) {
            phase = in.cur_mode == kModeQuiet ? kQset : in.cur_mode == kModeTrain ? kTset
                  : in.cur_mode == kModeData ? kDtrk : kOff;
            enter_tset = phase == kTset;
          } else if (phase_ == kQset) {
            phase = kQcan;
          } else if (phase_ == kTset) {
            phase = c.ffe_hold != 0 && c.preset_en ? kTdfe : kTadp;
            end_tset = true;
          } else {
            phase = kTadp;
          }
          if (phase == kTadp) anneal = c.ffe_start;
        } else {
          ++timer;
        }
      } else if (phase_ == kTadp && anneal_ < c.ffe_floor) {
        if (timer_ + 1 >= std::max(c.anneal, 1)) {
          timer = 0;
          ++anneal;
        } else {
          ++timer;
        }
      }
    }
    const bool enter_tadp = phase == kTadp && phase_ != kTadp;

    // dwell, export state and freeze
    if (in.flush) {
      dwell_ = 0;
    } else if (in.strobe) {
      dwell_ = (j.armed && j.below && !j.dwell_done) ? dwell_ + 1 : 0;
    }
    if (j.start) {
      started_ = true;
    } else if (enter_tadp && in.strobe) {
      started_ = false;
    }
    bool freeze = freeze_;
    if (j.start) {
      freeze = true;
    } else if (in.flush || (in.strobe && in.mode != kModeTrain)) {
      freeze = false;
    }

    // training timer, restart count and stop flag
    if (phase == kOff || phase == kHold) {
      train_timer_ = 0;
      restarts_ = 0;
      stopped_ = false;
    } else if (in.strobe) {
      if (enter_tset) {
        train_timer_ = 0;
      } else if ((phase_ == kTdfe || phase_ == kTadp) && train_timer_ < (1 << 24) - 1) {
        ++train_timer_;
      }
      if (j.restart) ++restarts_;
      if (j.stop) stopped_ = true;
    }

    const bool pulse_dfe_preset = reg_.dfe_init && reg_.preset;

    // controls of the next cycle
    const int mode_next = in.strobe ? in.mode : in.cur_mode;
    bool agc = true, dc = true, blw = true, tim = true, canc = false, ffe = false, dfe = false;
    int  canc_step = c.canc_t;
    int  ffe_step = c.ffe_floor;
    if (c.sched_en) {
      agc = phase == kQset || phase == kTset;
      dc = phase != kOff && phase != kHold;
      blw = phase == kTdfe || phase == kTadp || phase == kDtrk;
      tim = blw && phase != kTdfe && !(phase == kTadp && anneal < c.ffe_floor);
      if (phase == kQcan) {
        canc = true;
        canc_step = c.canc_q;
      } else if (phase == kTset) {
        ffe_step = c.ffe_start;
      } else if (phase == kTdfe) {
        canc = dfe = true;
        ffe_step = c.ffe_start;
      } else if (phase == kTadp) {
        canc = ffe = dfe = true;
        ffe_step = anneal;
      } else if (phase == kDtrk) {
        canc = ffe = true;
        canc_step = c.canc_d;
      }
    } else if (mode_next == kModeQuiet) {
      canc = true;
      canc_step = c.canc_q;
    } else if (mode_next == kModeTrain) {
      canc = ffe = dfe = true;
    } else if (mode_next == kModeData) {
      canc = ffe = true;
      canc_step = c.canc_d;
    }
    if (in.freeze_next) agc = dc = blw = tim = canc = ffe = dfe = false;
    if (in.readapt_next) {
      canc_step = c.canc_t;
      ffe_step = c.ffe_start;
    }
    const bool init = c.sched_en && (c.preset_en ? end_tset : enter_tset);

    Out r;
    r.agc_hold = !agc;
    r.dc_hold = !dc;
    r.blw_hold = !blw;
    r.tim_hold = !tim;
    r.echo_en = canc && c.echo_en;
    r.next_en = canc && c.next_en;
    r.canc_quiet = mode_next == kModeQuiet;
    r.canc_shift = (canc_step + strobe_shift(in.rate)) & 63;
    r.ffe_en = ffe && c.ffe_en;
    r.ffe_shift = ffe_step;
    r.ffe_init = init && c.ffe_en;
    r.dfe_en = c.dfe_en;
    r.dfe_upd = dfe && c.dfe_en && !freeze;
    r.dfe_shift = c.dfe_shift;
    r.dfe_init = init && c.dfe_en;
    r.preset = c.preset_en;
    r.ffe_pc = c.ffe_pc;
    r.start = j.start;
    r.guard_fail = j.guard_fail;
    r.restart = j.restart;
    reg_ = r;

    // guard rules, registered for the next cycle
    for (int p = 0; p < 4; ++p) {
      const bool gain_ok = in.gain[p] >= c.gain_min && in.gain[p] <= c.gain_max;
      const int  diff = int(in.b1[p]) - int(in.b1_preset[p]);
      const bool b1_ok = std::abs(diff) <= c.b1_window;
      pair_fail_[p] = (c.gain_en && !gain_ok) || (c.main_en && !((in.main_tap >> p) & 1))
                   || (c.b1_en && b1_armed_ && !b1_ok);
    }

    // B1 rule armed from the cycle after a DFE preset pulse of the attempt
    if (phase == kOff || phase == kHold || enter_tset) {
      b1_armed_ = false;
    } else if (pulse_dfe_preset) {
      b1_armed_ = true;
    }

    phase_ = phase;
    timer_ = timer;
    anneal_ = anneal;
    freeze_ = freeze;
  }

  int  phase() const { return phase_; }
  int  restarts() const { return restarts_; }
  bool stopped() const { return stopped_; }

 private:
  struct Judge {
    bool armed = false, below = false, dwell_done = false;
    bool start = false, guard_fail = false, restart = false, stop = false;
  };

  static int strobe_shift(int rate) {
    if (rate == 0) return 0;
    if (rate == 1) return SCHED_AP_BUILD ? 0 : 1;
    return SCHED_AP_BUILD ? 1 : 2;
  }

  Judge judge(const In& in) const {
    const Cfg& c = in.cfg;
    Judge j;
    const bool mode_change = in.strobe && in.mode != in.cur_mode;
    j.armed = in.strobe && !mode_change && phase_ == kTadp && c.sched_en && c.dfe_en &&
              anneal_ == c.ffe_floor && !started_ && !in.busy && !stopped_;
    j.below = true;
    for (int p = 0; p < 4; ++p) j.below = j.below && in.mse[p] < c.export_mse;
    j.dwell_done = dwell_ + 1 >= c.export_dwell;
    const bool trigger = j.armed && j.below && j.dwell_done;
    bool fail = false;
    for (bool f : pair_fail_) fail = fail || f;
    j.guard_fail = trigger && fail;
    j.start = trigger && !fail;
    const bool judged = in.strobe && !mode_change && (phase_ == kTdfe || phase_ == kTadp) &&
                        c.sched_en && !stopped_;
    const bool limit = judged && c.train_limit != 0 && train_timer_ + 1 >= int64_t(c.train_limit) * 256 &&
                       !in.busy && !j.start && (phase_ == kTdfe || !started_);
    const bool retry = j.guard_fail || limit;
    j.restart = retry && restarts_ < c.restart_limit;
    j.stop = retry && !j.restart;
    return j;
  }

  int     phase_;
  int     timer_;
  int     anneal_;
  int     dwell_;
  bool    started_;
  bool    freeze_;
  bool    stopped_;
  int64_t train_timer_;
  int     restarts_;
  bool    pair_fail_[4];
  bool    b1_armed_;
  Out     reg_;
};

// ============================================================================
// Design under test
// ============================================================================

class Dut {
 public:
  Dut() : ctx_(new VerilatedContext), top_(new Vdk_sched_tb(ctx_, "top")) {}
  ~Dut() {
    top_->final();
    delete top_;
    delete ctx_;
  }

  Out drive(const In& in) {
    const Cfg& c = in.cfg;
    top_->rst_ni = in.rst_n;
    top_->strobe_i = in.strobe;
    top_->flush_i = in.flush;
    top_->rate_i = in.rate;
    top_->cur_mode_i = in.cur_mode;
    top_->mode_i = in.mode;
    top_->sched_en_i = c.sched_en;
    top_->echo_en_i = c.echo_en;
    top_->next_en_i = c.next_en;
    top_->ffe_en_i = c.ffe_en;
    top_->dfe_en_i = c.dfe_en;
    top_->canc_q_i = c.canc_q;
    top_->canc_t_i = c.canc_t;
    top_->canc_d_i = c.canc_d;
    top_->ffe_start_i = c.ffe_start;
    top_->ffe_floor_i = c.ffe_floor;
    top_->dfe_shift_i = c.dfe_shift;
    top_->holdoff_i = c.holdoff;
    top_->anneal_i = c.anneal;
    top_->q_settle_i = c.q_settle;
    top_->t_settle_i = c.t_settle;
    top_->export_mse_i = c.export_mse;
    top_->export_dwell_i = c.export_dwell;
    top_->preset_en_i = c.preset_en;
    top_->ffe_pc_i = c.ffe_pc;
    top_->ffe_hold_i = c.ffe_hold;
    top_->train_limit_i = c.train_limit;
    top_->gain_en_i = c.gain_en;
    top_->main_en_i = c.main_en;
    top_->b1_en_i = c.b1_en;
    top_->restart_limit_i = c.restart_limit;
    top_->gain_min_i = c.gain_min;
    top_->gain_max_i = c.gain_max;
    top_->b1_window_i = c.b1_window;
    top_->mse0_i = in.mse[0];
    top_->mse1_i = in.mse[1];
    top_->mse2_i = in.mse[2];
    top_->mse3_i = in.mse[3];
    top_->export_busy_i = in.busy;
    top_->freeze_next_i = in.freeze_next;
    top_->readapt_next_i = in.readapt_next;
    top_->main_tap_i = in.main_tap & 15;
    top_->gain0_i = uint16_t(in.gain[0]);
    top_->gain1_i = uint16_t(in.gain[1]);
    top_->gain2_i = uint16_t(in.gain[2]);
    top_->gain3_i = uint16_t(in.gain[3]);
    top_->b1_0_i = uint16_t(in.b1[0]);
    top_->b1_1_i = uint16_t(in.b1[1]);
    top_->b1_2_i = uint16_t(in.b1[2]);
    top_->b1_3_i = uint16_t(in.b1[3]);
    top_->b1_preset0_i = uint16_t(in.b1_preset[0]);
    top_->b1_preset1_i = uint16_t(in.b1_preset[1]);
    top_->b1_preset2_i = uint16_t(in.b1_preset[2]);
    top_->b1_preset3_i = uint16_t(in.b1_preset[3]);
    top_->clk_i = 0;
    top_->eval();

    Out o;
    o.agc_hold = top_->agc_hold_o;
    o.dc_hold = top_->dc_hold_o;
    o.blw_hold = top_->blw_hold_o;
    o.tim_hold = top_->tim_hold_o;
    o.echo_en = top_->echo_en_o;
    o.next_en = top_->next_en_o;
    o.canc_quiet = top_->canc_quiet_o;
    o.canc_shift = top_->canc_shift_o;
    o.ffe_en = top_->ffe_en_o;
    o.ffe_shift = top_->ffe_shift_o;
    o.ffe_init = top_->ffe_init_o;
    o.dfe_en = top_->dfe_en_o;
    o.dfe_upd = top_->dfe_upd_o;
    o.dfe_shift = top_->dfe_shift_o;
    o.dfe_init = top_->dfe_init_o;
    o.preset = top_->preset_o;
    o.ffe_pc = top_->ffe_pc_o;
    o.phase = top_->phase_o;
    o.anneal = top_->anneal_o;
    o.start = top_->export_start_o;
    o.guard_fail = top_->guard_fail_o;
    o.restart = top_->restart_o;
    o.stop = top_->stop_o;
    return o;
  }

  void edge() {
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
  }

 private:
  VerilatedContext* ctx_;
  Vdk_sched_tb*     top_;
};

// ============================================================================
// Bench
// ============================================================================

struct Bench {
  Dut          dut;
  Model        model;
  In           in;
  std::mt19937 rng{7};
  int          errors = 0;
  int64_t      cycles = 0;

  // strobe generator and link modes
  int  period = 1;
  int  count = 0;
  bool flush_next = false;
  int  rate_next = 0;
  int  busy_left = 0;
  Out  last;

  // tallies of what the run reached
  int64_t phase_strobes[8] = {};
  int64_t exports = 0, guard_fails = 0, restarts = 0, stops = 0, preset_inits = 0, cursor_inits = 0;

  int  uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(double p) { return p > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  static int period_of(int rate) {
    if (rate == 0) return 1;
    if (rate == 1) return SCHED_AP_BUILD ? 1 : 2;
    return SCHED_AP_BUILD ? 2 : 4;
  }

  void want(bool ok, const std::string& what) {
    if (!ok && ++errors <= 20) std::printf("  cycle %lld: %s\n", (long long)cycles, what.c_str());
  }

  void reset(int rate) {
    in.rst_n = false;
    in.rate = rate;
    period = period_of(rate);
    step();
    step();
    in.rst_n = true;
    in.cur_mode = kModeOff;
    count = 0;
  }

  // one clock: strobe and flush of the cycle, compare, then the edge
  void step() {
    in.flush = flush_next;
    flush_next = false;
    in.strobe = in.rst_n && !in.flush && count == 0;
    if (in.flush) {
      in.rate = rate_next;
      period = period_of(in.rate);
      count = 0;
    } else {
      count = (count + 1) % period;
    }
    in.busy = busy_left > 0;

    const Out exp = model.outputs(in);
    const Out got = dut.drive(in);
    if (!(exp == got)) report(exp, got);
    last = got;

    if (in.strobe) ++phase_strobes[model.phase()];
    const bool cursor = exp.ffe_init && !exp.preset;
    exports += exp.start;
    guard_fails += exp.guard_fail;
    restarts += exp.restart;
    stops += exp.stop;
    preset_inits += exp.ffe_init && exp.preset;
    cursor_inits += cursor;

    model.clock(in);
    dut.edge();

    // export engine stand-in: busy from the cycle after the start
    if (busy_left > 0) --busy_left;
    if (exp.start) busy_left = uniform(1, 250);
    if (in.flush || (in.strobe && in.mode != kModeTrain)) busy_left = 0;
    if (in.strobe) in.cur_mode = in.mode;
    ++cycles;
  }

  void report(const Out& e, const Out& g) {
    if (++errors > 20) return;
    std::printf("  cycle %lld phase %s mode %d strobe %d flush %d: mismatch\n", (long long)cycles,
                phase_name(model.phase()), in.mode, in.strobe, in.flush);
    auto f = [&](const char* name, int a, int b) {
      if (a != b) std::printf("    %-11s expected %d seen %d\n", name, a, b);
    };
    f("agc_hold", e.agc_hold, g.agc_hold);
    f("dc_hold", e.dc_hold, g.dc_hold);
    f("blw_hold", e.blw_hold, g.blw_hold);
    f("tim_hold", e.tim_hold, g.tim_hold);
    f("echo_en", e.echo_en, g.echo_en);
    f("next_en", e.next_en, g.next_en);
    f("canc_quiet", e.canc_quiet, g.canc_quiet);
    f("canc_shift", e.canc_shift, g.canc_shift);
    f("ffe_en", e.ffe_en, g.ffe_en);
    f("ffe_shift", e.ffe_shift, g.ffe_shift);
    f("ffe_init", e.ffe_init, g.ffe_init);
    f("dfe_en", e.dfe_en, g.dfe_en);
    f("dfe_upd", e.dfe_upd, g.dfe_upd);
    f("dfe_shift", e.dfe_shift, g.dfe_shift);
    f("dfe_init", e.dfe_init, g.dfe_init);
    f("preset", e.preset, g.preset);
    f("ffe_pc", e.ffe_pc, g.ffe_pc);
    f("phase", e.phase, g.phase);
    f("anneal", e.anneal, g.anneal);
    f("start", e.start, g.start);
    f("guard_fail", e.guard_fail, g.guard_fail);
    f("restart", e.restart, g.restart);
    f("stop", e.stop, g.stop);
  }

  void run(int64_t n) {
    for (int64_t i = 0; i < n; ++i) step();
  }

  void run_strobes(int64_t n) {
    for (int64_t i = 0; i < n;) {
      step();
      if (in.strobe || !in.rst_n) ++i;
    }
  }

  bool until(const std::function<bool()>& done, int64_t limit) {
    for (int64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      step();
    }
    want(done(), "condition not reached");
    return false;
  }

  void set_mse(uint32_t value) {
    for (uint32_t& m : in.mse) m = value;
  }

  void change_rate(int rate) {
    flush_next = true;
    rate_next = rate;
  }
};

// ============================================================================
// Directed cases
// ============================================================================

static Cfg small_config() { return Cfg(); }

// TRAIN from OFF through TSET, TDFE and TADP to the export, at every rate
static void case_tdfe_export(Bench& b) {
  for (int rate = SCHED_AP_BUILD ? 1 : 0; rate < 3; ++rate) {
    b.in.cfg = small_config();
    b.in.cfg.preset_en = true;
    b.reset(rate);
    b.set_mse(0x100);
    b.in.mode = kModeTrain;
    b.until([&] { return b.model.phase() == kTdfe; }, 200);
    b.until([&] { return b.model.phase() == kTadp; }, 200);
    const int64_t before = b.exports;
    b.until([&] { return b.exports > before; }, 400);
    b.run(300);
  }
}

// FFE_HOLD of 0 skips TDFE, and the cursor-only and preset starts
static void case_starts(Bench& b) {
  for (int preset = 0; preset < 2; ++preset) {
    for (int hold = 0; hold < 2; ++hold) {
      b.in.cfg = small_config();
      b.in.cfg.preset_en = preset;
      b.in.cfg.ffe_hold = hold ? 5 : 0;
      b.reset(0);
      b.set_mse(0x100);
      b.in.mode = kModeTrain;
      const int64_t p0 = b.preset_inits, c0 = b.cursor_inits, t0 = b.phase_strobes[kTdfe];
      b.until([&] { return b.model.phase() == kTadp; }, 200);
      b.run(4);
      b.want(b.preset_inits - p0 == preset && b.cursor_inits - c0 == 1 - preset, "one start of the selected kind");
      b.want((b.phase_strobes[kTdfe] - t0 == 5) == (hold && preset), "TDFE only after a preset start with FFE_HOLD");
    }
  }
}

// the timing loop is held through TSET, TDFE and the anneal after either
// start, and a PRESET_EN write in TADP does not release it
static void case_timing_hold(Bench& b) {
  for (int preset = 0; preset < 2; ++preset) {
    for (int hold = 0; hold < 2; ++hold) {
      b.in.cfg = small_config();
      b.in.cfg.preset_en = preset;
      b.in.cfg.ffe_hold = hold ? 7 : 0;
      b.in.cfg.t_settle = 5;
      b.in.cfg.ffe_start = 2;
      b.in.cfg.ffe_floor = 5;
      b.in.cfg.anneal = 4;
      b.reset(SCHED_AP_BUILD ? 1 + hold : 2 * hold);
      b.set_mse(0x4000);
      b.in.mode = kModeTrain;
      b.until([&] { return b.model.phase() == kTset; }, 200);
      const int64_t want = 5 + (preset && hold ? 7 : 0) + 3 * 4;
      int64_t strobes = 0;
      while (b.last.tim_hold && strobes <= want + 10) {
        if (!preset && b.model.phase() == kTadp) b.in.cfg.preset_en = true;
        b.step();
        if (b.last.tim_hold && b.in.strobe) ++strobes;
      }
      b.want(strobes == want, "timing released " + std::to_string(strobes) + " strobes after the TSET entry, want " +
                                  std::to_string(want));
      b.want(b.model.phase() == kTadp, "timing released in TADP");
      b.run_strobes(20);
      b.want(!b.last.tim_hold, "timing runs in TADP at the floor");
    }
  }
}

// the first FFE update of TADP reads FFE_START a cycle ahead of its enable,
// after reset (A of 0) and after a restart
static void case_first_ffe_shift(Bench& b) {
  for (int preset = 0; preset < 2; ++preset) {
    for (int hold = 0; hold < 2; ++hold) {
      b.in.cfg = small_config();
      b.in.cfg.preset_en = preset;
      b.in.cfg.ffe_hold = hold ? 5 : 0;
      b.in.cfg.ffe_start = 2;
      b.in.cfg.ffe_floor = 9;
      b.in.cfg.anneal = 1;
      b.in.cfg.train_limit = 1;
      b.in.cfg.restart_limit = 1;
      b.reset(preset ? 1 : 0);
      b.set_mse(0x4000);
      b.in.mode = kModeTrain;
      int rises = 0;
      for (int i = 0; i < 6000 && rises < 2; ++i) {
        const bool was_en = b.last.ffe_en;
        const int  shift = b.last.ffe_shift;
        b.step();
        if (b.last.ffe_en && !was_en) {
          ++rises;
          b.want(shift == 2, "first TADP update reads FFE_START, seen " + std::to_string(shift));
        }
      }
      b.want(rises == 2, "two TADP entries, from reset and after the restart");
    }
  }
}

// failing guard restarts, and the stop after RESTART_LIMIT
static void case_guard_restart(Bench& b) {
  for (int rule = 0; rule < 3; ++rule) {
    b.in.cfg = small_config();
    b.in.cfg.preset_en = true;
    b.in.cfg.restart_limit = 2;
    b.in.cfg.gain_en = rule == 0;
    b.in.cfg.main_en = rule == 1;
    b.in.cfg.b1_en = rule == 2;
    b.reset(0);
    b.set_mse(0x100);
    for (int p = 0; p < 4; ++p) {
      b.in.gain[p] = 1152;
      b.in.b1[p] = 9000;
      b.in.b1_preset[p] = 9100;
    }
    b.in.main_tap = 15;
    // pair 2 fails the rule under test
    if (rule == 0) b.in.gain[2] = 700;
    if (rule == 1) b.in.main_tap = 11;
    if (rule == 2) b.in.b1[2] = 9100 + 0x801;
    b.in.mode = kModeTrain;
    const int64_t r0 = b.restarts, s0 = b.stops, e0 = b.exports;
    b.until([&] { return b.stops > s0; }, 4000);
    b.want(b.restarts - r0 == 2 && b.exports == e0, "two restarts, then the stop, no export");
    b.run_strobes(100);
    b.want(b.exports == e0 && b.model.phase() == kTadp, "no export after the stop, TADP kept");

    // passes at the limit of the rule
    if (rule == 0) b.in.gain[2] = 864;
    if (rule == 1) b.in.main_tap = 15;
    if (rule == 2) b.in.b1[2] = 9100 + 0x800;
    b.in.mode = kModeQuiet;
    b.run_strobes(10);
    b.in.mode = kModeTrain;
    b.until([&] { return b.exports > e0; }, 2000);
  }
}

// the B1 rule needs a DFE preset start in the running attempt, whatever
// PRESET_EN reads at the trigger
static void case_b1_attempt(Bench& b) {
  auto setup = [&](bool preset) {
    b.in.cfg = small_config();
    b.in.cfg.preset_en = preset;
    b.in.cfg.b1_en = true;
    b.in.cfg.restart_limit = 2;
    b.reset(0);
    b.set_mse(0x100);
    for (int p = 0; p < 4; ++p) {
      b.in.b1[p] = 9000;
      b.in.b1_preset[p] = 9000;
    }
    b.in.b1[1] = 9000 + 0x801;
    b.in.mode = kModeTrain;
  };

  // cursor-only start, PRESET_EN set later in TADP
  setup(false);
  int64_t e0 = b.exports, g0 = b.guard_fails;
  b.until([&] { return b.model.phase() == kTadp; }, 200);
  b.in.cfg.preset_en = true;
  b.until([&] { return b.exports > e0; }, 400);
  b.want(b.guard_fails == g0, "no B1 rule after a cursor-only start");

  // preset start fails B1, the restarted attempt has no preset start
  setup(true);
  e0 = b.exports;
  g0 = b.guard_fails;
  const int64_t r0 = b.restarts;
  b.until([&] { return b.restarts > r0; }, 400);
  b.want(b.guard_fails == g0 + 1 && b.exports == e0, "B1 failure after the preset start");
  b.in.cfg.preset_en = false;
  const int64_t p0 = b.preset_inits;
  b.until([&] { return b.exports > e0; }, 400);
  b.want(b.guard_fails == g0 + 1 && b.preset_inits == p0, "no B1 rule in an attempt without a preset start");

  // a DFE preset start with DFE_EN clear arms nothing
  setup(true);
  b.in.cfg.dfe_en = false;
  b.until([&] { return b.model.phase() == kTadp; }, 200);
  b.in.cfg.dfe_en = true;
  e0 = b.exports;
  g0 = b.guard_fails;
  b.until([&] { return b.exports > e0; }, 400);
  b.want(b.guard_fails == g0, "no B1 rule without a DFE preset start");
}

// TRAIN_LIMIT restarts in TDFE and in TADP, and RESTART_LIMIT of 0
static void case_train_limit(Bench& b) {
  for (int in_tdfe = 0; in_tdfe < 2; ++in_tdfe) {
    b.in.cfg = small_config();
    b.in.cfg.train_limit = 1;
    b.in.cfg.preset_en = true;
    b.in.cfg.ffe_hold = in_tdfe ? 400 : 6;
    b.in.cfg.restart_limit = 3;
    b.reset(0);
    b.set_mse(0x4000);
    b.in.mode = kModeTrain;
    const int64_t r0 = b.restarts, s0 = b.stops;
    b.until([&] { return b.stops > s0; }, 4000);
    b.want(b.restarts - r0 == 3, "three restarts from the limit");
  }
  b.in.cfg.restart_limit = 0;
  b.in.mode = kModeQuiet;
  b.run_strobes(10);
  b.in.mode = kModeTrain;
  const int64_t r0 = b.restarts, s0 = b.stops;
  b.until([&] { return b.stops > s0; }, 2000);
  b.want(b.restarts == r0, "RESTART_LIMIT 0 stops at once");

  // an export of an earlier TRAIN does not lift the limit in TDFE
  b.in.cfg = small_config();
  b.reset(0);
  b.set_mse(0x100);
  b.in.mode = kModeTrain;
  const int64_t e0 = b.exports;
  b.until([&] { return b.exports > e0; }, 400);
  b.run(300);
  b.in.mode = kModeQuiet;
  b.run_strobes(10);
  b.in.cfg.train_limit = 1;
  b.in.cfg.preset_en = true;
  b.in.cfg.ffe_hold = 400;
  b.in.cfg.restart_limit = 1;
  b.set_mse(0x4000);
  b.in.mode = kModeTrain;
  const int64_t r1 = b.restarts;
  b.until([&] { return b.restarts > r1; }, 1000);
  b.want(b.model.phase() == kTset, "restart from TDFE after an earlier export");
}

// with no set below EXPORT_MSE the stop falls exactly on strobe
// (RESTART_LIMIT + 1) x (T_SETTLE + 256 x TRAIN_LIMIT) after the TSET entry
static void case_progress_bound(Bench& b) {
  const int settles[] = {0, 5, 37};
  const int hold[] = {0, 300, 900};
  for (int k = 0; k < 3; ++k) {
    b.in.cfg = small_config();
    b.in.cfg.preset_en = k != 0;
    b.in.cfg.ffe_hold = hold[k];
    b.in.cfg.t_settle = settles[k];
    b.in.cfg.train_limit = k + 1;
    b.in.cfg.restart_limit = k * 3;
    b.in.cfg.export_mse = 0;
    b.reset(k % (SCHED_AP_BUILD ? 2 : 3) + SCHED_AP_BUILD);
    b.in.mode = kModeTrain;
    b.until([&] { return b.model.phase() == kTset; }, 200);
    const int64_t bound = int64_t(b.in.cfg.restart_limit + 1) *
                          (std::max(b.in.cfg.t_settle, 1) + 256 * int64_t(b.in.cfg.train_limit));
    const int64_t s0 = b.stops, r0 = b.restarts;
    int64_t strobes = 0;
    while (b.stops == s0 && strobes <= bound + 10) {
      b.step();
      if (b.in.strobe) ++strobes;
    }
    b.want(strobes == bound, "stop " + std::to_string(strobes) + " strobes after the TSET entry, bound " +
                                 std::to_string(bound));
    b.want(b.restarts - r0 == b.in.cfg.restart_limit, "every restart taken");
  }
}

// A flush in TRAIN ends the export freeze, whether the export still streams
// (the engine aborts it) or has completed, so the DFE adapts again after the
// new start and the next TADP exports again.
static void case_flush_export(Bench& b) {
  for (int streaming = 0; streaming < 2; ++streaming) {
    for (int preset = 0; preset < 2; ++preset) {
      b.in.cfg = small_config();
      b.in.cfg.preset_en = preset;
      b.reset(SCHED_AP_BUILD ? 1 : 0);
      b.set_mse(0x100);
      b.in.mode = kModeTrain;
      const int64_t e0 = b.exports;
      b.until([&] { return b.exports > e0; }, 400);
      b.busy_left = streaming ? 100000 : 3;
      b.run_strobes(20);
      b.want(!b.last.dfe_upd, "DFE updates run after the export start");
      b.want(b.in.busy == bool(streaming), "export stand-in state before the flush");

      const int64_t c0 = b.cursor_inits, p0 = b.preset_inits;
      b.change_rate(SCHED_AP_BUILD ? 2 : 1);
      b.step();
      b.want(b.in.flush, "flush cycle not reached");
      b.step();
      b.want(!b.in.busy, "export still running after the flush");
      b.until([&] { return b.model.phase() == kTadp; }, 400);
      b.want(b.cursor_inits - c0 == 1 - preset && b.preset_inits - p0 == preset, "one start after the flush");
      bool resumed = false;
      const int64_t e1 = b.exports;
      for (int i = 0; i < 400 && b.exports == e1; ++i) {
        b.step();
        resumed = resumed || b.last.dfe_upd;
      }
      b.want(resumed, "no DFE update between the flush and the next export");
      b.want(b.exports == e1 + 1, "no export in the TADP after the flush");
    }
  }
}

// ============================================================================
// Random run
// ============================================================================

static void random_config(Bench& b, Cfg& c) {
  c.sched_en = !b.chance(0.1);
  c.echo_en = b.chance(0.8);
  c.next_en = b.chance(0.8);
  c.ffe_en = b.chance(0.9);
  c.dfe_en = b.chance(0.9);
  c.canc_q = b.uniform(0, 31);
  c.canc_t = b.uniform(0, 31);
  c.canc_d = b.uniform(0, 31);
  c.ffe_floor = b.uniform(0, 8);
  c.ffe_start = std::max(0, c.ffe_floor - b.uniform(-1, 3));
  c.dfe_shift = b.uniform(0, 31);
  c.holdoff = b.uniform(0, 5);
  c.anneal = b.uniform(0, 6);
  c.q_settle = b.uniform(0, 6);
  c.t_settle = b.uniform(0, 8);
  c.export_mse = 0x800 + b.uniform(0, 0x800);
  c.export_dwell = b.uniform(0, 12);
  c.preset_en = b.chance(0.5);
  c.ffe_pc = b.chance(0.5);
  c.ffe_hold = b.chance(0.3) ? 0 : b.chance(0.1) ? b.uniform(200, 700) : b.uniform(1, 40);
  c.train_limit = b.chance(0.5) ? 0 : b.uniform(1, 3);
  c.gain_en = b.chance(0.5);
  c.main_en = b.chance(0.5);
  c.b1_en = b.chance(0.5);
  c.restart_limit = b.uniform(0, 15);
  c.gain_min = b.uniform(800, 1100);
  c.gain_max = b.uniform(1100, 1500);
  c.b1_window = b.uniform(0, 0x3FFF);
}

static void random_run(Bench& b) {
  const int64_t cycles = std::getenv("SCHED_RANDOM_CYCLES") ? std::atoll(std::getenv("SCHED_RANDOM_CYCLES")) : 2000000;
  b.in.cfg = small_config();
  b.reset(SCHED_AP_BUILD ? 1 : 0);
  const int64_t end = b.cycles + cycles;
  int64_t regime_end = 0;
  int     mode_left = 0;
  while (b.cycles < end && b.errors <= 20) {
    if (b.cycles >= regime_end) {
      regime_end = b.cycles + b.uniform(2000, 40000);
      random_config(b, b.in.cfg);
    }

    // single live fields
    if (b.chance(0.0005)) {
      Cfg& c = b.in.cfg;
      switch (b.uniform(0, 9)) {
        case 0: c.preset_en = !c.preset_en; break;
        case 1: c.ffe_hold = b.uniform(0, 40); break;
        case 2: c.train_limit = b.uniform(0, 2); break;
        case 3: c.restart_limit = b.uniform(0, 4); break;
        case 4: c.gain_en = !c.gain_en; break;
        case 5: c.b1_window = b.uniform(0, 0x3FFF); break;
        case 6: c.sched_en = !c.sched_en; break;
        case 7: c.ffe_floor = b.uniform(0, 8); break;
        case 8: c.export_dwell = b.uniform(0, 12); break;
        default: c.t_settle = b.uniform(0, 8); break;
      }
    }

    // link modes, mostly in order
    if (b.in.strobe && --mode_left <= 0) {
      mode_left = b.uniform(1, 3000);
      if (b.chance(0.7)) {
        b.in.mode = (b.in.mode + 1) & 3;
      } else {
        b.in.mode = b.uniform(0, 3);
      }
    }
    if (b.in.strobe && b.chance(0.0003)) b.change_rate(b.uniform(SCHED_AP_BUILD ? 1 : 0, 2));

    // receive state and guard measures
    if (b.chance(0.01)) {
      const uint32_t level = b.chance(0.6) ? b.uniform(0, 0x900) : b.uniform(0x900, 0x2000);
      for (uint32_t& m : b.in.mse) m = level + b.uniform(0, 0x100);
    }
    if (b.chance(0.002)) {
      for (int p = 0; p < 4; ++p) {
        b.in.gain[p] = int16_t(b.uniform(600, 1600) * (b.chance(0.02) ? -1 : 1));
        b.in.b1_preset[p] = int16_t(b.uniform(-20000, 20000));
        b.in.b1[p] = int16_t(std::clamp(b.in.b1_preset[p] + b.uniform(-0x1200, 0x1200), -32768, 32767));
      }
      b.in.main_tap = b.chance(0.7) ? 15 : b.uniform(0, 15);
    }
    b.in.freeze_next = b.chance(0.001);
    b.in.readapt_next = b.chance(0.002);
    b.step();
  }
  std::printf("  [random] strobes per phase:");
  for (int p = 0; p < 8; ++p) std::printf(" %s %lld", phase_name(p), (long long)b.phase_strobes[p]);
  std::printf("\n  [random] exports %lld guard failures %lld restarts %lld stops %lld preset starts %lld cursor starts %lld\n",
              (long long)b.exports, (long long)b.guard_fails, (long long)b.restarts, (long long)b.stops,
              (long long)b.preset_inits, (long long)b.cursor_inits);
  b.want(b.exports > 0 && b.guard_fails > 0 && b.restarts > 0 && b.stops > 0 && b.preset_inits > 0 &&
             b.cursor_inits > 0 && b.phase_strobes[kTdfe] > 0,
         "the random run did not reach every outcome");
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::string build = SCHED_AP_BUILD ? "sched_ap" : "sched_full";
  const std::vector<std::pair<std::string, void (*)(Bench&)>> cases = {
      {"tdfe_export", case_tdfe_export},
      {"starts", case_starts},
      {"timing_hold", case_timing_hold},
      {"first_ffe_shift", case_first_ffe_shift},
      {"guard_restart", case_guard_restart},
      {"b1_attempt", case_b1_attempt},
      {"train_limit", case_train_limit},
      {"progress_bound", case_progress_bound},
      {"flush_export", case_flush_export},
      {"random", random_run},
  };
  if (argc > 1 && std::string(argv[1]) == "--list") {
    for (const auto& c : cases) std::printf("%s.%s\n", build.c_str(), c.first.c_str());
    return 0;
  }
  int failed = 0;
  for (const auto& c : cases) {
    Bench b;
    c.second(b);
    std::printf("%s %s.%s\n", b.errors ? "FAIL" : "PASS", build.c_str(), c.first.c_str());
    std::fflush(stdout);
    failed += b.errors != 0;
  }
  return failed ? 1 : 0;
}
