// ============================================================================
// model_rx.cpp : dk_dsp model receive path and timing loop
// ============================================================================

#include "model_state.h"

namespace dk {

namespace {

constexpr int64_t kAvgWeight[kPairs + 1] = {0, 256, 128, 85, 64};

bool training_or_data(int mode) { return mode == kModeTrain || mode == kModeData; }

int64_t unwrapped_code(int64_t common, int64_t offset) { return floor_shift(common + offset, 12); }

}  // namespace

// ============================================================================
// Capture
// ============================================================================

void Model::State::receive_capture(const PortsIn& in) {
  const int slot = (rx_head + rx_count) % kRxSlots;
  RxVector& v = rx[slot];
  ++rx_count;
  std::memset(&v, 0, sizeof(v));
  v.cycle = cycle;
  v.mode  = in.mode & 3;
  v.seq   = adapt_path.next_seq++;

  const int thresh = imp_thresh();
  for (int p = 0; p < kPairs; ++p) {
    const bool valid = (in.adc_valid >> p) & 1u;
    bool clip  = false;
    bool event = !valid;
    for (int l = 0; l < lanes; ++l) {
      const int32_t a = valid ? int32_t(wrap_s(in.adc_data[p][l], 10)) : 0;
      v.adc[p][l] = a;
      if (a == -512 || a == 511) clip = true;
      if (thresh != 0 && (a < 0 ? -a : a) >= thresh) event = true;
    }
    const bool impulse = event || hold_count[p] != 0;
    if (event) {
      hold_count[p] = uint16_t(imp_hold());
    } else if (hold_count[p] != 0) {
      --hold_count[p];
    }
    v.missing[p]       = !valid;
    v.clip[p]          = clip;
    v.impulse_event[p] = event;
    v.flagged[p]       = clip || impulse;
  }
}

// ============================================================================
// Stages, youngest vector first so that reads precede older writes
// ============================================================================

void Model::State::receive_stages(const PortsIn& in) {
  rx_valid = false;
  std::memset(rx_soft, 0, sizeof(rx_soft));
  std::memset(rx_dec, 0, sizeof(rx_dec));

  while (rx_count > 0 && cycle - rx[rx_head].cycle > kAgeLast) {
    rx_head = (rx_head + 1) % kRxSlots;
    --rx_count;
  }

  adapt_report();

  for (int i = rx_count - 1; i >= 0; --i) {
    RxVector& v = rx[(rx_head + i) % kRxSlots];
    const int64_t age = cycle - v.cycle;
    if (age == kAgeGainWord) guard_gain_update(v);
    if (age == kAgePcRead) v.ffe_pc = super.adapt.ffe_pc;
    if (age == kAgeFfeWrite) stage_ffe_update(v);
    switch (age) {
      case kAgeGainRead:  stage_gain_read(v);           break;
      case kAgeGainWrite: stage_gain_write(v);          break;
      case kAgeDc:        stage_dc(v);                  break;
      case kAgeBlwRead:   stage_blw_read(v);            break;
      case kAgeFfeRead:   stage_ffe(v);                 break;
      case kAgeDfeRead:   stage_dfe_read(v);            break;
      case kAgeSlicer:    stage_slicer(v);              break;
      case kAgeDfeWrite:  stage_dfe_update(v);          break;
      case kAgeOutput:
        stage_output(v);
        stage_blw_form(v);
        break;
      case kAgeReport:    stage_report(v);              break;
      case kAgeAdjRead:   stage_adjoint(v);             break;
      case kAgeTimRead:   stage_timing_read(v, in.master); break;
      case kAgeTimWrite:  stage_timing(v);              break;
      case kAgeTimReport:  // and the adjoint error arrival
        stage_timing_report(v);
        stage_adjoint_arrival(v);
        break;
      case kAgeAdjReport:
        for (int p = 0; p < kPairs; ++p) {
          if ((v.ef_clamp >> p) & 1u) events.pair[kCntSatFfe] |= uint8_t(1u << p);
        }
        break;
      default: break;
    }
  }

  // coefficient writes after every read of the cycle
  canceller_updates();
  equalizer_init();

  while (off_count > 0 && cycle - off[off_head].cycle >= kEventDelayOff) {
    if (cycle - off[off_head].cycle == kEventDelayOff) events.pair[kCntAdcOff] |= off[off_head].mask;
    off_head = (off_head + 1) % kOffSlots;
    --off_count;
  }
}

// ----------------------------------------------------------------------------
// AGC multiply and replicas
// ----------------------------------------------------------------------------

int64_t Model::State::replica_sum(const int32_t* filt, int taps, int source, int lane) const {
  const int lag = history_offset(rate) + (lanes - 1 - lane);
  const int32_t* line = hist[source];
  int64_t sum = 0;
  for (int k = 0; k < taps; ++k) {
    sum += int64_t(filt[k]) * line[(hist_pos - k - lag) & (kHistSize - 1)];
  }
  return sum;
}

void Model::State::stage_gain_read(RxVector& v) {
  v.hist_ref = hist_pos;
  for (int p = 0; p < kPairs; ++p) {
    const int64_t gain = gain_state[p] >> 8;
    for (int l = 0; l < lanes; ++l) {
      bool hit = false;
      v.y[p][l] = int32_t(sat_s(round_shift(int64_t(v.adc[p][l]) * gain, 10), 16, hit));
      if (hit) v.sat_cond[p] = true;

      int64_t total = 0;
      bool echo_hit = false;
      total += sat_s(round_shift(replica_sum(echo_filt[p], echo_taps, p, l), 12), 20, echo_hit);
      bool next_hit = false;
      for (int j = 0; j < kAggressors; ++j) {
        total += sat_s(round_shift(replica_sum(next_filt[p][j], next_taps, aggressor(p, j), l), 12), 20, next_hit);
      }
      v.replica[p][l] = total;
      if (echo_hit) v.sat_echo[p] = true;
      if (next_hit) v.sat_next[p] = true;
    }
  }
}

void Model::State::stage_gain_write(RxVector& v) {
  if (!agc_en() || super.adapt.agc_hold) return;
  for (int p = 0; p < kPairs; ++p) {
    if (v.flagged[p]) continue;
    int64_t diff = 0;
    for (int l = 0; l < lanes; ++l) {
      const int64_t y = v.y[p][l];
      diff += int64_t(agc_target & 0xFFFF) - (y < 0 ? -y : y);
    }
    bool hit = false;
    gain_state[p] = sat_u(gain_state[p] + floor_shift(diff, agc_shift()), 24, hit);
    if (hit) v.sat_cond[p] = true;
  }
}

// ----------------------------------------------------------------------------
// DC and baseline wander, subtraction
// ----------------------------------------------------------------------------

void Model::State::stage_dc(RxVector& v) {
  for (int p = 0; p < kPairs; ++p) {
    const int64_t dc = floor_shift(dc_state[p], dc_shift());
    int64_t sum = 0;
    for (int l = 0; l < lanes; ++l) {
      bool hit = false;
      v.z[p][l] = int32_t(sat_s(int64_t(v.y[p][l]) - dc, 16, hit));
      if (hit) v.sat_cond[p] = true;
      sum += v.z[p][l];
    }
    if (dc_en() && !super.adapt.dc_hold && !v.flagged[p]) {
      bool hit = false;
      dc_state[p] = sat_s(dc_state[p] + sum, 24, hit);
      if (hit) v.sat_cond[p] = true;
    }
  }
}

void Model::State::stage_blw_read(RxVector& v) {
  for (int p = 0; p < kPairs; ++p) {
    const int64_t blw = floor_shift(blw_state[p], 8);
    for (int l = 0; l < lanes; ++l) {
      bool hit = false;
      const int64_t s = sat_s(int64_t(v.z[p][l]) - blw, 16, hit);
      if (hit) v.sat_cond[p] = true;
      bool canc_hit = false;
      v.canc[p][l] = int32_t(sat_s(4 * s - v.replica[p][l], 18, canc_hit));
      if (canc_hit) v.sat_echo[p] = true;
    }
  }
}

// ----------------------------------------------------------------------------
// Equalizer and slicers
// ----------------------------------------------------------------------------

void Model::State::stage_ffe(RxVector& v) {
  VecRecord& rec = record(v.seq);
  rec.mode     = v.mode;
  rec.hist_ref = v.hist_ref;
  for (int p = 0; p < kPairs; ++p) rec.flagged[p] = v.flagged[p];

  for (int l = 0; l < lanes; ++l) {
    ffe_pos = (ffe_pos + 1) & (kFfeLineSize - 1);
    for (int p = 0; p < kPairs; ++p) {
      ffe_line[p][ffe_pos] = v.canc[p][l];
      rec.canc[p][l]       = v.canc[p][l];
    }

    for (int p = 0; p < kPairs; ++p) {
      int64_t sum = 0;
      for (int k = 0; k < kFfeTaps; ++k) {
        sum += int64_t(ffe_filt[p][k]) * ffe_line[p][(ffe_pos - k) & (kFfeLineSize - 1)];
      }
      const int64_t yr = round_shift(sum, 13);

      bool yu_hit = false;
      const int64_t yu = sat_s(yr, 18, yu_hit);
      if (yu_hit) v.sat_ffe[p] = true;

      v.yr[p][l] = int32_t(wrap_s(yr, 32));
      v.yu[p][l] = int32_t(yu);
    }
  }

  // QUIET error source of the cancellers
  if (v.mode == kModeQuiet && adapt_path.canc_count < kCancSlots) {
    CancError& e = adapt_path.canc[adapt_path.canc_count++];
    e.arrival  = cycle;
    e.quiet    = true;
    e.hist_ref = v.hist_ref;
    for (int p = 0; p < kPairs; ++p) {
      e.flagged[p] = v.flagged[p];
      for (int l = 0; l < kMaxLanes; ++l) e.ec[p][l] = l < lanes ? v.canc[p][l] : 0;
    }
  }
}

void Model::State::stage_output(const RxVector& v) {
  rx_valid = true;
  for (int p = 0; p < kPairs; ++p) {
    for (int l = 0; l < lanes; ++l) {
      rx_soft[p][l] = int16_t(v.q[p][l]);
      rx_dec[p][l]  = v.idx[p][l];
    }
  }
}

// ----------------------------------------------------------------------------
// Port cycle: loops, statistics, events, timing detector
// ----------------------------------------------------------------------------

// The BLW step is formed a cycle before the write, so a bus write landing in
// between is kept and one landing with the write wins.
void Model::State::stage_blw_form(RxVector& v) {
  const bool run = blw_en() && !super.adapt.blw_hold && training_or_data(v.mode);
  for (int p = 0; p < kPairs; ++p) {
    v.blw_update[p] = run && !v.flagged[p];
    int64_t sum = 0;
    for (int l = 0; l < lanes; ++l) sum += v.err[p][l];
    v.blw_step[p] = floor_shift(sum * 64, blw_shift());
  }
}

void Model::State::stage_report(RxVector& v) {
  const bool adapt = training_or_data(v.mode);
  for (int p = 0; p < kPairs; ++p) {
    const uint8_t bit = uint8_t(1u << p);

    if (v.blw_update[p]) {
      bool hit = false;
      blw_state[p] = sat_s(blw_state[p] + v.blw_step[p], 24, hit);
      if (hit) v.sat_cond[p] = true;
    }

    if (adapt && !v.flagged[p]) {
      int64_t acc = mse_acc[p];
      for (int l = 0; l < lanes; ++l) {
        int64_t e = v.err[p][l];
        if (e < -2048) e = -2048;
        if (e > 2047) e = 2047;
        acc += round_shift(((e * e) << 8) - acc, 11);
      }
      mse_acc[p] = uint32_t(acc);
    }

    if (v.flagged[p]) recov.rx_flag |= bit;
    if (v.missing[p] && v.mode != kModeOff) events.pair[kCntAdcMiss] |= bit;
    if (v.clip[p])          events.pair[kCntClip]    |= bit;
    if (v.impulse_event[p]) events.pair[kCntImpulse] |= bit;
    if (v.sat_cond[p])      events.pair[kCntSatCond] |= bit;
    if (v.sat_echo[p])      events.pair[kCntSatEcho] |= bit;
    if (v.sat_next[p])      events.pair[kCntSatNext] |= bit;
    if (v.sat_ffe[p])       events.pair[kCntSatFfe]  |= bit;
    if (v.sat_dfe[p])       events.pair[kCntSatDfe]  |= bit;

    // Mueller-Muller detector, lane 0 against the last symbol of the previous vector
    int64_t zp = 0;
    int64_t y_prev = prev_y[p];
    int64_t d_prev = prev_d[p];
    for (int l = 0; l < lanes; ++l) {
      const int64_t y = v.tim_y[p][l];
      const int64_t d = v.du[p][l];
      zp += y * d_prev - y_prev * d;
      y_prev = y;
      d_prev = d;
    }
    v.zp[p]     = adapt ? zp : 0;
    v.frozen[p] = v.flagged[p] || prev_flagged[p];
    prev_y[p]       = int32_t(y_prev);
    prev_d[p]       = int32_t(d_prev);
    prev_flagged[p] = v.flagged[p];
  }
}

// ============================================================================
// Timing loop
// ============================================================================

void Model::State::stage_timing_read(RxVector& v, bool master) {
  v.tim_kp     = kp_shift();
  v.tim_ki     = ki_shift();
  v.tim_ko     = ko_shift();
  v.tim_limit  = loss_limit();
  v.tim_master = master;
}

void Model::State::stage_timing(RxVector& v) {
  if (!tim_en() || super.adapt.tim_hold || !training_or_data(v.mode)) return;

  int     unfrozen = 0;
  int64_t sum      = 0;
  for (int p = 0; p < kPairs; ++p) {
    if (v.frozen[p]) continue;
    ++unfrozen;
    sum += v.zp[p];
  }
  const int64_t avg = floor_shift(sum * kAvgWeight[unfrozen], 8);

  bool hit = false;
  int64_t next_integrator = integrator;
  if (!v.tim_master) next_integrator = sat_s(integrator + round_shift(avg, v.tim_ki), 32, hit);
  const int64_t next_common = sat_s(phase_common + round_shift(avg, v.tim_kp) + next_integrator, 32, hit);
  int64_t next_offset[kPairs];
  for (int p = 0; p < kPairs; ++p) {
    next_offset[p] = offset[p];
    if (!v.frozen[p]) next_offset[p] = sat_s(offset[p] + round_shift(v.zp[p] - avg, v.tim_ko), 32, hit);
  }

  const int64_t limit = 1024 * int64_t(v.tim_limit);
  for (int p = 0; p < kPairs; ++p) {
    const int64_t before = unwrapped_code(phase_common, offset[p]);
    const int64_t after  = unwrapped_code(next_common, next_offset[p]);
    const bool was_lost = before < -limit || before > limit;
    const bool is_lost  = after < -limit || after > limit;
    v.tim_loss[p] = is_lost && !was_lost;
  }
  v.tim_sat = hit;

  integrator   = next_integrator;
  phase_common = next_common;
  for (int p = 0; p < kPairs; ++p) offset[p] = next_offset[p];
}

void Model::State::stage_timing_report(const RxVector& v) {
  for (int p = 0; p < kPairs; ++p) {
    if (v.tim_loss[p]) events.pair[kCntTimingLoss] |= uint8_t(1u << p);
  }
  if (v.tim_sat) events.tim_sat = true;
}

uint16_t Model::State::phase_word(int pair) const {
  const uint32_t sum = uint32_t(phase_common) + uint32_t(offset[pair]);
  return uint16_t((sum >> 12) & 0x3FF);
}

}  // namespace dk
