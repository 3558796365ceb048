// ============================================================================
// super_unit_model.h : cycle model of the dk_recov ports
// ============================================================================

#ifndef SUPER_UNIT_MODEL_H
#define SUPER_UNIT_MODEL_H

#include <algorithm>
#include <cstdint>

#include "../ckpt/ckpt_bits.h"

namespace dk {

// ============================================================================
// Constants
// ============================================================================

constexpr int kPairs = 4;

constexpr int kModeOff   = 0;
constexpr int kModeQuiet = 1;
constexpr int kModeTrain = 2;
constexpr int kModeData  = 3;

constexpr int kPhaseOff  = 0;
constexpr int kPhaseHold = 1;
constexpr int kPhaseQset = 2;
constexpr int kPhaseQcan = 3;
constexpr int kPhaseTset = 4;
constexpr int kPhaseTadp = 5;
constexpr int kPhaseDtrk = 6;

constexpr int kRecIdle     = 0;
constexpr int kRecWatch    = 1;
constexpr int kRecRollback = 2;
constexpr int kRecVerify   = 3;
constexpr int kRecFrReq    = 4;
constexpr int kRecReadapt  = 5;
constexpr int kRecFull     = 6;

// rec_evt_t bits
constexpr uint8_t kEvtPromoted    = 1 << 4;
constexpr uint8_t kEvtRollback    = 1 << 3;
constexpr uint8_t kEvtFastRetrain = 1 << 2;
constexpr uint8_t kEvtFullRetrain = 1 << 1;
constexpr uint8_t kEvtAckIgnored  = 1 << 0;

constexpr uint32_t kMseCeilMax = 4588;

// ============================================================================
// Ports of one cycle
// ============================================================================

struct RecCfg {
  bool     rec_en        = true;
  uint32_t mse_ceil      = kMseCeilMax;
  int      div_shift     = 0;
  int      div_count     = 256;
  int      ref_settle    = 8192;
  int      sat_window    = 1024;
  int      sat_limit     = 64;
  int      snap_interval = 1024;
  int      probation     = 4096;
  int      verify        = 2048;
  int      verify_settle = 512;
  int      ack_timeout   = 4096;
  int      readapt       = 16384;
  int      flag_limit    = 8192;
  int      episode_limit = 64;
};

struct SuperIn {
  bool     rst_n = true;
  bool     strobe = false;
  bool     flush = false;
  int      rate = 0;
  int      cur_mode = kModeOff;     // ctrl_i.mode
  int      mode = kModeOff;         // mode_i
  int      phase = kPhaseOff;
  RecCfg   cfg;
  uint32_t mse[kPairs] = {};
  uint8_t  slc_valid = 0;
  uint8_t  clip = 0;
  uint8_t  impulse = 0;
  uint8_t  sat = 0;
  bool     tim_sat = false;
  uint8_t  tloss = 0;
  bool     fr_ack = false;
  bool     train_stop = false;        // stop of the training schedule
  uint8_t  ckpt_evt = 0;
  uint8_t  ckpt_status = 0;
};

struct SuperOut {
  uint8_t  cmd = 0;
  bool     fr_req = false;
  bool     full_set = false;
  bool     freeze = false;
  bool     readapt = false;
  uint8_t  evt = 0;
  int      state = kRecIdle;
  bool     episode = false;
  bool     ref_valid = false;
  uint32_t mse_ref[kPairs] = {};

  bool operator==(const SuperOut& o) const {
    for (int p = 0; p < kPairs; ++p)
      if (mse_ref[p] != o.mse_ref[p]) return false;
    return cmd == o.cmd && fr_req == o.fr_req && full_set == o.full_set && freeze == o.freeze
           && readapt == o.readapt && evt == o.evt && state == o.state && episode == o.episode
           && ref_valid == o.ref_valid;
  }
  bool operator!=(const SuperOut& o) const { return !(*this == o); }
};

// ============================================================================
// Recovery supervisor model
// ============================================================================

// Hooks is true only for the copy that stands in for the design in the bench
// self-test, where fault() plants the numbered fault.
template <bool Hooks>
class SuperModelT {
 public:
  explicit SuperModelT(int fault = 0) : fault_(Hooks ? fault : 0) { reset(); }

  void reset() {
    const int fault = fault_;
    *this = SuperModelT(Private());
    fault_ = fault;
  }

  // outputs of the cycle: full_retrain_set_o from the decision of the cycle
  // before, freeze and readapt from the state the inputs lead to
  SuperOut outputs(const SuperIn& in) const {
    SuperOut out;
    if (!in.rst_n) return out;
    out.cmd = cmd_;
    out.fr_req = fr_req_;
    out.full_set = full_set_;
    out.evt = evt_;
    out.state = state_;
    out.episode = x_;
    out.ref_valid = ref_valid_;
    for (int p = 0; p < kPairs; ++p) out.mse_ref[p] = ref_valid_ ? ref_[p] : 0;
    SuperModelT next = *this;
    next.clock(in);
    out.freeze = next.state_ == kRecRollback;
    out.readapt = next.state_ == kRecReadapt;
    return out;
  }

  void clock(const SuperIn& in) {
    if (!in.rst_n) {
      reset();
      return;
    }
    const RecCfg c = effective(in.cfg);
    uint8_t cmd = 0;
    uint8_t evt = 0;
    full_set_ = false;

    // acknowledge, taken while the request is high
    const bool ack_taken = in.fr_ack && fr_req_ && !fault(5);
    if (in.fr_ack && !ack_taken) evt |= kEvtAckIgnored;
    bool fr_req = fr_req_ && !ack_taken;

    // collection
    if (state_ != kRecIdle) sat_cycles_ += sat_cycle(in) ? 1 : 0;
    if (!fault(15) || in.strobe) tloss_seen_ = tloss_seen_ || in.tloss != 0;
    ack_seen_ = ack_seen_ || ack_taken;
    if (!fault(19) || in.strobe) ckpt_seen_ |= in.ckpt_evt;

    if (in.flush) {
      if (in.cur_mode != kModeOff || fault(8)) {
        full_set_ = true;
        evt |= kEvtFullRetrain;
      }
      if (state_ != kRecIdle) cmd |= exit_commands();
      go_idle();
      fr_req = false;
      consume();
    } else if (in.strobe) {
      judge(in, c, cmd, evt, fr_req);
      consume();
    }

    // a stop of the training schedule raises the same request, whatever the state
    if (in.train_stop && !fault(22)) {
      full_set_ = true;
      evt |= kEvtFullRetrain;
    }

    cmd_ = cmd;
    evt_ = evt;
    fr_req_ = fr_req;
  }

  // observation for directed cases
  int      state() const { return state_; }
  bool     episode() const { return x_; }
  bool     ref_valid() const { return ref_valid_; }
  uint32_t ref(int p) const { return ref_[p]; }
  bool     probation() const { return probation_; }
  bool     fr_req() const { return fr_req_; }
  uint8_t  cmd() const { return cmd_; }
  uint8_t  evt() const { return evt_; }

  // count limits with a count of 0 acting as 1
  static RecCfg effective(const RecCfg& raw) {
    RecCfg c = raw;
    auto one = [](int v) { return std::max(v, 1); };
    c.mse_ceil = std::min(raw.mse_ceil, kMseCeilMax);
    c.div_count = one(raw.div_count);
    c.ref_settle = one(raw.ref_settle);
    c.sat_window = one(raw.sat_window);
    c.sat_limit = one(raw.sat_limit);
    c.snap_interval = one(raw.snap_interval);
    c.probation = one(raw.probation);
    c.verify = one(raw.verify);
    c.verify_settle = one(raw.verify_settle);
    c.ack_timeout = one(raw.ack_timeout);
    c.readapt = one(raw.readapt);
    c.flag_limit = one(raw.flag_limit);
    c.episode_limit = one(raw.episode_limit);
    return c;
  }

  static int probation_length(const RecCfg& c) { return std::max(c.probation, c.div_count + 4096); }
  static int verify_length(const RecCfg& c) { return std::max(c.verify, c.verify_settle + c.div_count); }

  static bool flagged(const SuperIn& in, int p) {
    return ((in.slc_valid >> p) & 1) && (((in.clip | in.impulse) >> p) & 1);
  }

 private:
  struct Private {};
  explicit SuperModelT(Private) {}

  bool fault(int n) const { return Hooks && fault_ == n; }

  bool sat_cycle(const SuperIn& in) const {
    if (in.tim_sat) return true;
    for (int p = 0; p < kPairs; ++p)
      if (((in.sat >> p) & 1) && (fault(4) || !flagged(in, p))) return true;
    return false;
  }

  uint8_t exit_commands() const {
    return fault(13) ? uint8_t(kCmdRbStop | kCmdAbandon) : uint8_t(kCmdRbStop | kCmdAbandon | kCmdInvalidate);
  }

  void consume() {
    tloss_seen_ = false;
    ack_seen_ = false;
    ckpt_seen_ = 0;
  }

  void go_idle() {
    state_ = kRecIdle;
    x_ = false;
    ref_valid_ = false;
    ref_t_ = 0;
    for (int p = 0; p < kPairs; ++p) {
      ref_[p] = 0;
      out_count_[p] = 0;
      flag_count_[p] = 0;
    }
    sat_w_ = 0;
    sat_cycles_ = 0;
    episode_t_ = 0;
    state_t_ = 0;
    probation_ = false;
    prob_t_ = 0;
    interval_t_ = 0;
    recent_ = false;
    rollback_age_ = 0;
  }

  void enter_watch() {
    state_ = kRecWatch;
    interval_t_ = 0;
    probation_ = false;
  }

  // leaving WATCH for ROLLBACK or FR_REQ, whatever the bank states
  uint8_t leave_watch() {
    const bool was_probation = probation_;
    probation_ = false;
    if (fault(18)) return was_probation ? kCmdDiscard : 0;
    return kCmdAbandon | kCmdDiscard;
  }

  void enter_fr_req(uint8_t& evt, bool& fr_req) {
    state_ = kRecFrReq;
    state_t_ = 0;
    if (!fault(7)) episode_t_ = 0;
    fr_req = true;
    evt |= kEvtFastRetrain;
  }

  void enter_full(uint8_t& evt, bool& fr_req) {
    state_ = kRecFull;
    fr_req = false;
    full_set_ = true;
    evt |= kEvtFullRetrain;
  }

  void judge(const SuperIn& in, const RecCfg& c, uint8_t& cmd, uint8_t& evt, bool& fr_req) {
    // health of the strobe
    bool out[kPairs];
    bool any_out = false;
    bool any_flag = false;
    for (int p = 0; p < kPairs; ++p) {
      const uint64_t mse = in.mse[p];
      const uint64_t margin = uint64_t(ref_[p]) + (uint64_t(ref_[p]) >> c.div_shift);
      const bool ceil = fault(3) ? mse >= c.mse_ceil : mse > c.mse_ceil;
      out[p] = ceil || (ref_valid_ && (fault(20) ? mse >= margin : mse > margin));
      any_out = any_out || out[p];
      any_flag = any_flag || flagged(in, p);
    }
    const bool leave = in.mode != kModeData || (!in.cfg.rec_en && !(fault(12) && state_ == kRecFull))
                       || in.phase != kPhaseDtrk;

    if (state_ == kRecIdle) {
      if (!leave) {
        go_idle();
        enter_watch();
      }
      return;
    }
    if (leave) {
      cmd |= exit_commands();
      go_idle();
      fr_req = false;
      return;
    }

    // counts
    bool count_reached = false;
    bool flag_exceeded = false;
    for (int p = 0; p < kPairs; ++p) {
      out_count_[p] = out[p] ? std::min(out_count_[p] + 1, 1 << 20) : 0;
      flag_count_[p] = flagged(in, p) ? std::min(flag_count_[p] + 1, 1 << 20) : 0;
      const int div_count = fault(6) ? in.cfg.div_count : c.div_count;
      count_reached = count_reached || out_count_[p] >= div_count;
      flag_exceeded = flag_exceeded || flag_count_[p] > c.flag_limit;
    }
    const bool sat_exceeded = sat_cycles_ > c.sat_limit;
    if (sat_w_ + 1 >= c.sat_window) {
      sat_w_ = 0;
      if (!fault(11)) sat_cycles_ = 0;
    } else {
      ++sat_w_;
    }
    const bool divergence = count_reached || sat_exceeded;
    const bool failure = tloss_seen_ || flag_exceeded;

    // reference, judged on its registered validity
    const bool ref_was_valid = ref_valid_;
    if (!ref_valid_) {
      if (ref_t_ + 1 >= c.ref_settle) {
        ref_valid_ = true;
        for (int p = 0; p < kPairs; ++p) ref_[p] = in.mse[p];
      } else {
        ++ref_t_;
      }
    } else if (!fault(9)) {
      for (int p = 0; p < kPairs; ++p) ref_[p] = std::min(ref_[p], in.mse[p]);
    }

    // A rollback is recent for EPISODE_LIMIT * 256 strobes from the strobe
    // that enters ROLLBACK, counted in every state but IDLE (fault 21 drops
    // the rule).
    if (recent_) rollback_age_ = std::min(rollback_age_ + 1, 1 << 20);
    const bool recent = recent_ && rollback_age_ < c.episode_limit * 256 && !fault(21);

    // episode timer
    bool episode_end = false;
    if (x_ && (state_ == kRecWatch || state_ == kRecRollback || state_ == kRecVerify)) {
      ++episode_t_;
      episode_end = episode_t_ >= c.episode_limit * 256;
    }

    switch (state_) {
      case kRecWatch: {
        // bank states as known in the strobe cycle
        const uint8_t status = in.ckpt_status;
        const bool done = (ckpt_seen_ & kEvtSnapDone) != 0;
        const bool running = (cmd_ & kCmdSnapStart) || (status & 2);
        const bool pending = bank_is(status, kBankPending) || done;
        const bool valid = bank_is(status, kBankValid) || (fault(17) && (cmd_ & kCmdPromote));

        interval_t_ = std::min(interval_t_ + 1, 1 << 20);
        if (ckpt_seen_ & (kEvtSnapDone | kEvtSnapAbandon)) interval_t_ = 0;

        // fault 1 ranks a divergence above a failure
        if (failure && !(fault(1) && divergence)) {
          cmd |= leave_watch();
          enter_fr_req(evt, fr_req);
        } else if (episode_end) {
          cmd |= leave_watch();
          enter_fr_req(evt, fr_req);
        } else if (divergence) {
          if (!x_ && valid && !recent) {
            enter_rollback(cmd, evt);
          } else {
            cmd |= leave_watch();
            enter_fr_req(evt, fr_req);
          }
        } else {
          snapshot_rules(c, running, pending, done, any_out || any_flag, ref_was_valid, cmd, evt);
        }
        break;
      }

      case kRecRollback:
        if (episode_end) {
          cmd |= kCmdRbStop;
          enter_fr_req(evt, fr_req);
        } else if (ckpt_seen_ & (kEvtRbUncorrectable | kEvtRbEmpty)) {
          enter_fr_req(evt, fr_req);
        } else if (ckpt_seen_ & kEvtRbDone) {
          state_ = kRecVerify;
          state_t_ = 0;
          for (int p = 0; p < kPairs; ++p) out_count_[p] = 0;
        }
        break;

      case kRecVerify: {
        ++state_t_;
        const int length = fault(16) ? c.verify : verify_length(c);
        if (failure || episode_end || (divergence && state_t_ > c.verify_settle)) {
          enter_fr_req(evt, fr_req);
        } else if (state_t_ >= length) {
          enter_watch();
        }
        break;
      }

      case kRecFrReq:
        if (ack_seen_) {
          state_ = kRecReadapt;
          state_t_ = 0;
        } else if (++state_t_ >= c.ack_timeout) {
          enter_full(evt, fr_req);
        }
        break;

      case kRecReadapt:
        if (++state_t_ >= c.readapt) {
          if (any_out) enter_full(evt, fr_req);
          else enter_watch();
        }
        break;

      default:
        break;
    }
  }

  void enter_rollback(uint8_t& cmd, uint8_t& evt) {
    cmd |= kCmdRbStart | (fault(14) ? kCmdAbandon : leave_watch());
    probation_ = false;
    state_ = kRecRollback;
    x_ = true;
    episode_t_ = 0;
    recent_ = true;
    rollback_age_ = 0;
    evt |= kEvtRollback;
  }

  static bool bank_is(uint8_t status, int state) {
    return ((status >> 2) & 3) == state || ((status >> 4) & 3) == state;
  }

  void snapshot_rules(const RecCfg& c, bool running, bool pending, bool done, bool bad, bool ref_was_valid,
                      uint8_t& cmd, uint8_t& evt) {
    if (running && bad) cmd |= kCmdAbandon;
    if (done) {
      probation_ = true;
      prob_t_ = 0;
    } else if (probation_) {
      ++prob_t_;
      const int length = fault(2) ? c.probation : probation_length(c);
      if (bad) {
        cmd |= kCmdDiscard;
        probation_ = false;
        interval_t_ = 0;
      } else if (prob_t_ >= length) {
        cmd |= kCmdPromote;
        evt |= kEvtPromoted;
        probation_ = false;
        if (!fault(10)) x_ = false;
        interval_t_ = 0;
      }
    } else if (!running && !pending && ref_was_valid && !bad && interval_t_ >= c.snap_interval) {
      cmd |= kCmdSnapStart;
    }
  }

  // registers
  int      fault_ = 0;
  int      state_ = kRecIdle;
  bool     x_ = false;
  int      episode_t_ = 0;
  int      state_t_ = 0;
  int      ref_t_ = 0;
  bool     ref_valid_ = false;
  uint32_t ref_[kPairs] = {};
  int      out_count_[kPairs] = {};
  int      flag_count_[kPairs] = {};
  int      sat_w_ = 0;
  int64_t  sat_cycles_ = 0;
  bool     probation_ = false;
  int      prob_t_ = 0;
  int      interval_t_ = 0;
  bool     recent_ = false;
  int      rollback_age_ = 0;
  bool     fr_req_ = false;
  uint8_t  cmd_ = 0;
  uint8_t  evt_ = 0;
  bool     full_set_ = false;

  // collected since the last strobe
  bool    tloss_seen_ = false;
  bool    ack_seen_ = false;
  uint8_t ckpt_seen_ = 0;
};

using SuperModel = SuperModelT<false>;
using SuperMutant = SuperModelT<true>;

}  // namespace dk

#endif
