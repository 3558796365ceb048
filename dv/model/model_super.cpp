// ============================================================================
// model_super.cpp : dk_dsp model training schedule and export stream
// ============================================================================

#include "model_state.h"

namespace dk {

namespace {

int log2_period(int period) { return period >= 4 ? 2 : (period >= 2 ? 1 : 0); }

uint32_t at_least_one(uint32_t limit) { return limit == 0 ? 1 : limit; }

}  // namespace

// ============================================================================
// Reset
// ============================================================================

void Model::State::super_reset() {
  adapt_ctrl       = 0;
  canc_step        = kCancStepReset;
  canc_step_live   = kCancStepReset;
  ffe_step         = kFfeStepReset;
  ffe_step_live    = kFfeStepReset;
  sched_hold       = kSchedHoldReset;
  sched_settle     = kSchedSetReset;
  ffe_init         = kFfeInitReset;
  export_mse       = kExportMseReset;
  export_dwell     = kExportDwlReset;
  export_limit_cnt = 0;
  sched_train      = kSchedTrainReset;
  guard_gain       = kGuardGainReset;
  guard_ctrl       = kGuardCtrlReset;
  guard_fail_cnt   = 0;
  restart_cnt      = 0;

  std::memset(&super, 0, sizeof(super));
  super.phase    = kPhaseOff;
  super.ctl_prev = ctl_regs();
  super.adapt    = super_controls();
}

// ============================================================================
// Controls to the data path
// ============================================================================

// The phase, A, the recovery state, the export freeze and the mode are
// taken as they stand now, the register fields and the rate as they stood
// in the previous cycle.
Adapt Model::State::super_controls() const {
  Adapt a;
  std::memset(&a, 0, sizeof(a));

  const CtlRegs& r          = super.ctl_prev;
  const bool     sched      = (r.adapt_ctrl >> 8) & 1u;
  const bool     echo_on    = r.adapt_ctrl & 1u;
  const bool     next_on    = (r.adapt_ctrl >> 1) & 1u;
  const bool     ffe_on     = (r.adapt_ctrl >> 2) & 1u;
  const bool     dfe_on     = (r.adapt_ctrl >> 3) & 1u;
  const int      canc_q     = r.canc_step_live & 0x1F;
  const int      canc_t     = (r.canc_step_live >> 8) & 0x1F;
  const int      canc_d     = (r.canc_step_live >> 16) & 0x1F;
  const int      ffe_first  = r.ffe_step_live & 0x1F;
  const int      ffe_last   = (r.ffe_step_live >> 8) & 0x1F;
  const int      dfe_step   = (r.ffe_step_live >> 16) & 0x1F;
  const int      rate_shift = log2_period(strobe_period(r.rate));

  bool canc  = false;
  bool ffe   = false;
  bool dfe   = false;
  int  cstep = 0;
  int  fstep = ffe_last;

  // the error source follows the mode in every phase
  a.canc_quiet = mode == kModeQuiet;

  if (sched) {
    const int phase = super.phase;
    a.agc_hold = !(phase == kPhaseQset || phase == kPhaseTset);
    a.dc_hold  = phase == kPhaseOff || phase == kPhaseHold;
    a.blw_hold = !(phase == kPhaseTdfe || phase == kPhaseTadp || phase == kPhaseDtrk);
    a.tim_hold = a.blw_hold || phase == kPhaseTdfe || (phase == kPhaseTadp && super.anneal < ffe_last);
    switch (phase) {
      // the FFE reads its shift a cycle early, so TADP starts on FFE_START
      case kPhaseTset:
        fstep = ffe_first;
        break;
      case kPhaseTdfe:
        canc  = true;
        cstep = canc_t;
        fstep = ffe_first;
        dfe   = true;
        break;
      case kPhaseQcan:
        canc         = true;
        cstep        = canc_q;
        break;
      case kPhaseTadp:
        canc  = true;
        cstep = canc_t;
        ffe   = true;
        fstep = super.anneal;
        dfe   = true;
        break;
      case kPhaseDtrk:
        canc  = true;
        cstep = canc_d;
        ffe   = true;
        break;
      default:
        break;
    }
  } else {
    // no holds: the current mode picks the source and step
    switch (mode) {
      case kModeQuiet:
        canc         = true;
        cstep        = canc_q;
        break;
      case kModeTrain:
        canc  = true;
        cstep = canc_t;
        ffe   = true;
        dfe   = true;
        break;
      case kModeData:
        canc  = true;
        cstep = canc_d;
        ffe   = true;
        break;
      default:
        break;
    }
  }

  a.echo_en    = canc && echo_on;
  a.next_en    = canc && next_on;
  a.canc_shift = cstep + rate_shift;
  a.ffe_en     = ffe && ffe_on;
  a.ffe_shift  = fstep;
  a.ffe_init   = super.ffe_init_q;
  a.dfe_en     = dfe_on;
  a.dfe_upd    = dfe && dfe_on && !super.dfe_drop;
  a.dfe_shift  = dfe_step;
  a.dfe_init   = super.dfe_init_q;
  a.preset     = (r.adapt_ctrl >> 4) & 1u;
  a.ffe_pc     = (r.adapt_ctrl >> 5) & 1u;

  // recovery overrides on top of the schedule
  if (recov.state == kRecRollback) {
    a.agc_hold = true;
    a.dc_hold  = true;
    a.blw_hold = true;
    a.tim_hold = true;
    a.echo_en  = false;
    a.next_en  = false;
    a.ffe_en   = false;
    a.dfe_upd  = false;
  } else if (recov.state == kRecReadapt) {
    a.canc_shift = canc_t + rate_shift;
    a.ffe_shift  = ffe_first;
  }
  return a;
}

// ============================================================================
// Export trigger and words
// ============================================================================

// Conditions of the dwell counter other than the MSE comparison
bool Model::State::export_condition() const {
  return super.phase == kPhaseTadp && sched_en() && dfe_adapt_en() && super.anneal == ffe_floor() &&
         !super.exported && !super.starting && !super.ex_valid && !super.stop;
}

// Every enabled rule on every pair, from the measures, taps and fields as
// they stand now, as failure bits (GAIN in bit p, MAIN in bit 4 + p, B1 in
// bit 8 + p); the result is registered for the next cycle.
uint32_t Model::State::guard_rules() const {
  uint32_t fails = 0;
  for (int p = 0; p < kPairs; ++p) {
    const Guard& g = guard[p];
    if (gain_rule() && (g.gain < gain_min() || g.gain > gain_max())) fails |= 1u << p;
    if (main_rule() && !((g.main_line >> kMainTapDelay) & 1u)) fails |= 1u << (4 + p);
    if (b1_rule() && super.b1_armed) {
      const int64_t diff = floor_shift(dfe_word[p][0], 8) - g.b1_preset;
      if ((diff < 0 ? -diff : diff) > b1_window()) fails |= 1u << (8 + p);
    }
  }
  return fails;
}

uint32_t Model::State::guard_status() const {
  return super.rules_last | ((super.restarts & 0xFu) << 16);
}

// A due retry restarts from TSET while Rc is below RESTART_LIMIT and stops
// the schedule otherwise. Returns true for a restart.
bool Model::State::train_retry() {
  Super& s = super;
  if (s.restarts < restart_limit()) {
    ++s.restarts;
    s.restart_event = true;
    tset_entry();
    return true;
  }
  s.stop           = true;
  full_retrain_set = true;
  recov.evt_next  |= kRecEvtFullRetrain;
  return false;
}

// TSET from HOLD or a restart; the cursor-only start is given here
void Model::State::tset_entry() {
  Super& s = super;
  s.phase       = kPhaseTset;
  s.timer       = 0;
  s.train_timer = 0;
  s.b1_armed    = false;
  if (sched_en() && !preset_en()) {
    s.ffe_init_q = ffe_adapt_en();
    s.dfe_init_q = dfe_adapt_en();
  }
}

void Model::State::tadp_entry() {
  Super& s = super;
  s.phase    = kPhaseTadp;
  s.timer    = 0;
  s.anneal   = ffe_start();
  s.exported = false;
  s.dwell    = 0;
}

// Phase OFF or HOLD ends the training attempt
void Model::State::train_clear() {
  super.train_timer = 0;
  super.restarts    = 0;
  super.stop        = false;
  super.b1_armed    = false;
}

void Model::State::export_sample(int index) {
  const int pair = index / 48;
  const int tap  = index % 48 + 1;
  int64_t coef = floor_shift(dfe_word[pair][tap - 1], 8);
  bool limited = false;
  if (tap == 1 && coef > 16383) {
    coef    = 16383;
    limited = true;
  } else if (tap == 1 && coef < -16383) {
    coef    = -16383;
    limited = true;
  }
  super.next_coef    = int16_t(coef);
  super.next_limited = limited;
}

uint32_t Model::State::super_status() const {
  uint32_t value = uint32_t(super.phase) & 0x7u;
  value |= (uint32_t(super.anneal) & 0x1Fu) << 8;
  if (super.ex_valid)       value |= 1u << 16;
  if (super.status_done)    value |= 1u << 17;
  if (super.status_aborted) value |= 1u << 18;
  if (super.status_limited) value |= 1u << 19;
  return value;
}

// ============================================================================
// Start of a cycle: controls, trigger, word sampling
// ============================================================================

void Model::State::super_begin(const PortsIn& in) {
  Super& s = super;

  events.export_done  = s.done_event;
  events.export_abort = s.abort_event;
  events.export_limit = s.limit_event;
  events.guard_fail   = s.guard_event;
  events.restart      = s.restart_event;
  s.done_event    = false;
  s.abort_event   = false;
  s.limit_event   = false;
  s.guard_event   = false;
  s.restart_event = false;

  // guard rules of the previous cycle
  s.rules_q    = s.rules_next;
  s.rules_next = guard_rules();
  s.guard_ok   = s.rules_q == 0;

  // dwell counter and trigger on the MSE registers as they stand now
  const bool strobe = strobe_now();
  bool below = true;
  for (int p = 0; p < kPairs; ++p) {
    if ((mse_acc[p] >> 8) >= (export_mse & 0xFFFFFF)) below = false;
  }
  const bool counting = strobe && export_condition() && (in.mode & 3) == kModeTrain;
  const bool holds    = counting && below && s.dwell + 1 >= (export_dwell & 0xFFFF);
  s.trigger    = holds && s.guard_ok;
  s.guard_fail = holds && !s.guard_ok;
  if (strobe) s.dwell = (counting && below && !holds) ? s.dwell + 1 : 0;

  s.adapt    = super_controls();
  s.ctl_prev = ctl_regs();

  // tap value in the cycle before its word first appears
  if (s.starting) {
    export_sample(0);
  } else if (s.ex_valid && in.ex_ready && s.ex_index + 1 < kExportWords) {
    export_sample(s.ex_index + 1);
  }
}

// ============================================================================
// End of a cycle: export engine and schedule registers
// ============================================================================

void Model::State::super_end(const PortsIn& in, bool strobe) {
  Super& s = super;
  const bool ex_running     = s.ex_valid;
  const bool started_before = s.exported;
  s.ffe_shift_prev = s.adapt.ffe_shift;
  const int  sampled   = in.mode & 3;
  const bool off_train = strobe && sampled != kModeTrain;
  // a flush ends the export and the freeze like a strobe leaving TRAIN
  const bool leave = off_train || flush_now;

  // status bits follow the events reported in this cycle
  if (events.export_done)  s.status_done = true;
  if (events.export_abort) s.status_aborted = true;
  if (events.export_limit) s.status_limited = true;

  // export engine; a last transfer in the aborting cycle still completes
  bool advanced = false;
  if (s.ex_valid) {
    if (s.ex_fresh && s.ex_limited) s.limit_event = true;
    if (in.ex_ready && s.ex_index == kExportWords - 1) {
      s.ex_valid   = false;
      s.done_event = true;
    } else if (leave) {
      s.ex_valid    = false;
      s.abort_event = true;
    } else if (in.ex_ready) {
      ++s.ex_index;
      s.ex_coef    = s.next_coef;
      s.ex_limited = s.next_limited;
      advanced     = true;
    }
  }
  // export start in the cycle after the trigger; a strobe leaving TRAIN or a
  // flush in that cycle aborts it before the first word
  if (s.starting) {
    s.starting       = false;
    s.status_done    = false;
    s.status_aborted = false;
    if (leave) {
      s.abort_event = true;
    } else {
      s.ex_valid   = true;
      s.ex_index   = 0;
      s.ex_coef    = s.next_coef;
      s.ex_limited = s.next_limited;
      advanced     = true;
    }
  }
  s.ex_fresh = advanced;
  if (s.trigger) {
    s.starting = true;
    s.exported = true;
    s.dfe_drop = true;
  }
  if (leave) s.dfe_drop = false;

  // a disarming phase change below wins over the pulse
  if (s.adapt.dfe_init && s.adapt.preset) s.b1_armed = true;

  // schedule
  s.ffe_init_q = false;
  s.dfe_init_q = false;
  if (flush_now) {
    s.phase = mode == kModeOff ? kPhaseOff : kPhaseHold;
    s.timer = 0;
    s.dwell = 0;
    train_clear();
    return;
  }
  if (!strobe) return;

  if (sampled != mode) {
    s.phase = sampled == kModeOff ? kPhaseOff : kPhaseHold;
    s.timer = 0;
    s.dwell = 0;
    train_clear();
    return;
  }

  // retry by the guard or TRAIN_LIMIT, judged on the export state of this cycle
  const bool training = s.phase == kPhaseTdfe || s.phase == kPhaseTadp;
  if (training && sched_en() && !s.stop) {
    if (s.guard_fail) {
      s.guard_event = true;
      s.rules_last  = s.rules_q;
    }
    const bool limit_due = train_limit() != 0 && s.train_timer + 1 >= train_limit() * 256u && !ex_running &&
                           !s.trigger && (s.phase == kPhaseTdfe || !started_before);
    if ((s.guard_fail || limit_due) && train_retry()) return;
  }
  if (training && s.train_timer < kTrainTimerMax) ++s.train_timer;

  uint32_t limit = 0;
  switch (s.phase) {
    case kPhaseHold: limit = sched_hold & 0xFFFF; break;
    case kPhaseQset: limit = sched_settle & 0xFFFF; break;
    case kPhaseTset: limit = sched_settle >> 16; break;
    case kPhaseTdfe: limit = ffe_hold(); break;
    case kPhaseTadp: limit = sched_hold >> 16; break;
    default: return;
  }

  if (s.phase == kPhaseTadp) {
    if (s.anneal < ffe_floor()) {
      if (s.timer + 1 >= at_least_one(limit)) {
        ++s.anneal;
        s.timer = 0;
      } else {
        ++s.timer;
      }
    }
    return;
  }

  if (s.timer + 1 < at_least_one(limit)) {
    ++s.timer;
    return;
  }
  s.timer = 0;
  switch (s.phase) {
    case kPhaseHold:
      if (sampled == kModeQuiet) {
        s.phase = kPhaseQset;
      } else if (sampled == kModeTrain) {
        tset_entry();
      } else {
        s.phase = kPhaseDtrk;
      }
      break;
    case kPhaseQset:
      s.phase = kPhaseQcan;
      break;
    case kPhaseTset:
      // the preset start is given at the end of TSET
      if (sched_en() && preset_en()) {
        s.ffe_init_q = ffe_adapt_en();
        s.dfe_init_q = dfe_adapt_en();
      }
      if (ffe_hold() != 0 && preset_en()) {
        s.phase = kPhaseTdfe;
      } else {
        tadp_entry();
      }
      break;
    default:
      tadp_entry();
      break;
  }
}

}  // namespace dk
