// ============================================================================
// model_recov.cpp : dk_dsp model recovery supervisor
// ============================================================================

#include <algorithm>

#include "model_state.h"

namespace dk {

namespace {

constexpr uint32_t kSatCounters =
    (1u << kCntSatCond) | (1u << kCntSatEcho) | (1u << kCntSatNext) | (1u << kCntSatFfe) | (1u << kCntSatDfe);

uint32_t count_up32(uint32_t value) { return value == 0xFFFFFFFFu ? value : value + 1; }

}  // namespace

// ============================================================================
// Reset and status
// ============================================================================

void Model::State::recov_reset() {
  rec_ceil    = kRecCeilReset;
  rec_div     = kRecDivReset;
  rec_sat     = kRecSatReset;
  rec_snap    = kRecSnapReset;
  rec_verify  = kRecVerifyReset;
  rec_retrain = kRecRetrainReset;
  rec_limit   = kRecLimitReset;
  std::memset(rec_cnt, 0, sizeof(rec_cnt));
  std::memset(&recov, 0, sizeof(recov));
  recov.state = kRecIdle;
}

uint32_t Model::State::rec_status() const {
  return (uint32_t(recov.state) & 7u) | (recov.episode ? 0x8u : 0u) | (recov.ref_valid ? 0x10u : 0u);
}

uint32_t Model::State::ckpt_status() const {
  return uint32_t(ckpt.bank(0)) | (uint32_t(ckpt.bank(1)) << 2) | (ckpt.snap_busy() ? 0x10u : 0u) |
         (ckpt.rb_busy() ? 0x20u : 0u);
}

bool Model::State::out_of_margin(int pair) const {
  const uint32_t mse = recov.mse[pair];
  if (mse > mse_ceil()) return true;
  if (!recov.ref_valid) return false;
  const uint64_t ref = recov.ref[pair];
  return uint64_t(mse) > ref + (ref >> div_shift());
}

// ============================================================================
// Start of a cycle: registered commands and events, inputs
// ============================================================================

void Model::State::recov_begin() {
  Recov& r = recov;
  r.cmd      = r.cmd_next;
  r.cmd_next = 0;
  r.evt      = r.evt_next;
  r.evt_next = 0;
  r.phase    = super.phase;
  r.rx_flag  = 0;
  r.ckpt_now = 0;
  for (int p = 0; p < kPairs; ++p) r.mse[p] = mse_acc[p] >> 8;
}

// ============================================================================
// End of a cycle: collection, acknowledge, judgement
// ============================================================================

void Model::State::recov_end(const PortsIn& in, bool strobe) {
  Recov& r = recov;

  // the first acknowledge of a raised request lowers it, any other is ignored
  if (in.fr_ack) {
    if (r.fr_req) {
      r.fr_req = false;
      r.ack    = true;
    } else {
      r.evt_next |= kRecEvtAckIgnored;
    }
  }

  if (events.pair[kCntTimingLoss] != 0) r.tloss = true;
  r.ckpt_evt |= r.ckpt_now;

  // a saturation cycle, unless only pairs with a flagged slicer output saturate
  if (r.state != kRecIdle) {
    uint8_t sat_pairs = 0;
    for (int k = 0; k < kPairCounters; ++k) {
      if ((kSatCounters >> k) & 1u) sat_pairs |= events.pair[k];
    }
    if ((sat_pairs & ~r.rx_flag & 0xF) != 0 || events.tim_sat) r.sat_cycles = count_up32(r.sat_cycles);
  }

  if (flush_now) {
    // a rate change outside OFF asks for a full retrain
    if (mode != kModeOff) {
      full_retrain_set = true;
      r.evt_next |= kRecEvtFullRetrain;
    }
    recov_idle();
  } else if (strobe) {
    recov_judge(in);
  } else {
    return;
  }

  r.tloss    = false;
  r.ckpt_evt = 0;
  r.ack      = false;
}

// ============================================================================
// State changes
// ============================================================================

void Model::State::recov_idle() {
  Recov& r = recov;
  if (r.state != kRecIdle) r.cmd_next |= kCmdRbStop | kCmdAbandon | kCmdInvalidate;
  r.state           = kRecIdle;
  r.fr_req          = false;
  r.episode         = false;
  r.ref_valid       = false;
  r.ref_timer       = 0;
  r.sat_cycles      = 0;
  r.sat_timer       = 0;
  r.episode_timer   = 0;
  r.rollback_seen   = false;
  r.rollback_age    = 0;
  r.state_timer     = 0;
  r.snap_timer      = 0;
  r.probation       = false;
  r.probation_timer = 0;
  for (int p = 0; p < kPairs; ++p) {
    r.ref[p]        = 0;
    r.out_count[p]  = 0;
    r.flag_count[p] = 0;
  }
}

void Model::State::recov_enter_watch() {
  recov.state           = kRecWatch;
  recov.state_timer     = 0;
  recov.snap_timer      = 0;
  recov.probation       = false;
  recov.probation_timer = 0;
}

// Leaving WATCH abandons a snapshot and discards a PENDING bank. Both go out
// unconditionally because a snapshot started or completed by the previous
// decision is not yet visible in the checkpoint status.
void Model::State::recov_leave_watch() {
  recov.cmd_next |= kCmdAbandon | kCmdDiscard;
  recov.probation = false;
}

void Model::State::recov_enter_fr_req() {
  Recov& r = recov;
  if (r.state == kRecWatch) recov_leave_watch();
  r.state         = kRecFrReq;
  r.fr_req        = true;
  r.episode_timer = 0;
  r.state_timer   = 0;
  r.evt_next     |= kRecEvtFastRetrain;
}

// ============================================================================
// Judgement at a strobe
// ============================================================================

void Model::State::recov_judge(const PortsIn& in) {
  Recov& r = recov;
  const int sampled = in.mode & 3;

  // exit to IDLE first
  if (sampled != kModeData || !rec_en() || r.phase != kPhaseDtrk) {
    recov_idle();
    return;
  }
  if (r.state == kRecIdle) {
    recov_enter_watch();
    return;
  }

  // counts
  bool out[kPairs];
  bool out_any = false;
  for (int p = 0; p < kPairs; ++p) {
    out[p] = out_of_margin(p);
    out_any = out_any || out[p];
    r.out_count[p]  = out[p] ? count_up32(r.out_count[p]) : 0;
    r.flag_count[p] = ((r.rx_flag >> p) & 1u) ? count_up32(r.flag_count[p]) : 0;
  }

  // reference, set after REF_SETTLE strobes and then only falling; the
  // snapshot rules see it valid from the next strobe
  const bool ref_was_valid = r.ref_valid;
  if (!r.ref_valid) {
    r.ref_timer = count_up32(r.ref_timer);
    if (r.ref_timer >= ref_settle()) {
      r.ref_valid = true;
      for (int p = 0; p < kPairs; ++p) r.ref[p] = r.mse[p];
    }
  } else {
    for (int p = 0; p < kPairs; ++p) {
      if (r.mse[p] < r.ref[p]) r.ref[p] = r.mse[p];
    }
  }

  // saturation window, including the cycles of its last strobe
  const bool sat_over = r.sat_cycles > sat_limit();
  r.sat_timer = count_up32(r.sat_timer);
  if (r.sat_timer >= sat_window()) {
    r.sat_timer  = 0;
    r.sat_cycles = 0;
  }

  bool divergence = sat_over;
  bool failure    = r.tloss;
  for (int p = 0; p < kPairs; ++p) {
    if (r.out_count[p] >= div_count()) divergence = true;
    if (r.flag_count[p] > flag_limit()) failure = true;
  }

  bool episode_end = false;
  if (r.episode && (r.state == kRecWatch || r.state == kRecRollback || r.state == kRecVerify)) {
    r.episode_timer = count_up32(r.episode_timer);
    episode_end = r.episode_timer >= episode_limit() * 256u;
  }

  // a rollback stays recent for EPISODE_LIMIT * 256 strobes outside IDLE
  if (r.rollback_seen) r.rollback_age = count_up32(r.rollback_age);
  const bool recent = r.rollback_seen && r.rollback_age < episode_limit() * 256u;

  const uint8_t ckpt_evt = r.ckpt_evt;

  switch (r.state) {
    case kRecWatch: {
      if (failure) {
        recov_enter_fr_req();
      } else if (episode_end) {
        r.cmd_next |= kCmdRbStop;
        recov_enter_fr_req();
      } else if (divergence) {
        const uint32_t seen = r.ckpt_seen;
        const bool valid_bank = (seen & 3u) == kBankValid || ((seen >> 2) & 3u) == kBankValid;
        if (r.episode || recent || !valid_bank) {
          recov_enter_fr_req();
        } else {
          recov_leave_watch();
          r.cmd_next     |= kCmdRbStart;
          r.state         = kRecRollback;
          r.episode       = true;
          r.episode_timer = 0;
          r.rollback_seen = true;
          r.rollback_age  = 0;
          r.evt_next     |= kRecEvtRollback;
        }
      } else {
        recov_snapshot_rules(out, ref_was_valid);
      }
      break;
    }

    case kRecRollback:
      if (episode_end) {
        r.cmd_next |= kCmdRbStop;
        recov_enter_fr_req();
      } else if (ckpt_evt & (kEvtRbUncorrectable | kEvtRbEmpty)) {
        recov_enter_fr_req();
      } else if (ckpt_evt & kEvtRbDone) {
        r.state       = kRecVerify;
        r.state_timer = 0;
        for (int p = 0; p < kPairs; ++p) r.out_count[p] = 0;
      }
      break;

    case kRecVerify: {
      r.state_timer = count_up32(r.state_timer);
      const uint64_t length = std::max<uint64_t>(verify_min(), uint64_t(verify_settle()) + div_count());
      if (failure) {
        recov_enter_fr_req();
      } else if (episode_end) {
        r.cmd_next |= kCmdRbStop;
        recov_enter_fr_req();
      } else if (divergence && r.state_timer > verify_settle()) {
        recov_enter_fr_req();
      } else if (r.state_timer >= length) {
        recov_enter_watch();
      }
      break;
    }

    case kRecFrReq:
      if (r.ack) {
        r.state       = kRecReadapt;
        r.state_timer = 0;
      } else {
        r.state_timer = count_up32(r.state_timer);
        if (r.state_timer >= ack_timeout()) {
          r.state       = kRecFull;
          r.fr_req      = false;
          full_retrain_set = true;
          r.evt_next   |= kRecEvtFullRetrain;
        }
      }
      break;

    case kRecReadapt:
      r.state_timer = count_up32(r.state_timer);
      if (r.state_timer >= readapt_len()) {
        if (out_any) {
          r.state       = kRecFull;
          full_retrain_set = true;
          r.evt_next   |= kRecEvtFullRetrain;
        } else {
          recov_enter_watch();
        }
      }
      break;

    default:
      break;
  }
}

// ============================================================================
// Snapshot, probation and promotion in WATCH
// ============================================================================

void Model::State::recov_snapshot_rules(const bool out[kPairs], bool ref_valid) {
  Recov& r = recov;
  bool unhealthy = r.rx_flag != 0;
  for (int p = 0; p < kPairs; ++p) unhealthy = unhealthy || out[p];

  // CKPT_STATUS as it stands in the strobe cycle; a snapshot commanded in it
  // is not yet shown, and a snap_done collected in it marks its bank PENDING
  const uint32_t seen    = r.ckpt_seen;
  const bool     running = (seen & 0x10u) || (r.cmd & kCmdSnapStart);
  const bool     pending = (seen & 3u) == kBankPending || ((seen >> 2) & 3u) == kBankPending ||
                       (r.ckpt_evt & kEvtSnapDone);

  bool restart = false;
  bool started = false;
  if (r.ckpt_evt & kEvtSnapDone) {
    r.probation       = true;
    r.probation_timer = 0;
    started           = true;
    restart           = true;
  }
  if (r.ckpt_evt & kEvtSnapAbandon) restart = true;

  if (running && unhealthy) r.cmd_next |= kCmdAbandon;

  if (r.probation && !started) {
    const uint32_t length = std::max<uint32_t>(probation(), div_count() + 4096u);
    if (unhealthy) {
      r.cmd_next |= kCmdDiscard;
      r.probation = false;
      restart     = true;
    } else {
      r.probation_timer = count_up32(r.probation_timer);
      if (r.probation_timer >= length) {
        r.cmd_next |= kCmdPromote;
        r.evt_next |= kRecEvtPromoted;
        r.episode   = false;
        r.probation = false;
        restart     = true;
      }
    }
  }

  if (restart) {
    r.snap_timer = 0;
    return;
  }
  r.snap_timer = count_up32(r.snap_timer);
  if (ref_valid && !running && !pending && !unhealthy && r.snap_timer >= snap_interval()) {
    r.cmd_next |= kCmdSnapStart;
  }
}

}  // namespace dk
