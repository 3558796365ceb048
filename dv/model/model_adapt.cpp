// ============================================================================
// model_adapt.cpp : dk_dsp model slicer, DFE and coefficient adaptation
// ============================================================================

#include "model_state.h"

namespace dk {

namespace {

bool training_or_data(int mode) { return mode == kModeTrain || mode == kModeData; }

// Q^T Q on the gradient sums: two passes against the next tap, then two
// against the previous one, each pass over all taps at once.
void precondition(int64_t g[kFfeTaps]) {
  int64_t v[kFfeTaps];
  for (int pass = 0; pass < 2; ++pass) {
    for (int k = 0; k < kFfeTaps; ++k) {
      const int64_t next = k + 1 < kFfeTaps ? g[k + 1] : 0;
      v[k] = g[k] - next + floor_shift(next, 2);
    }
    std::memcpy(g, v, sizeof(v));
  }
  for (int pass = 0; pass < 2; ++pass) {
    for (int k = 0; k < kFfeTaps; ++k) {
      const int64_t prev = k > 0 ? g[k - 1] : 0;
      v[k] = g[k] - prev + floor_shift(prev, 2);
    }
    std::memcpy(g, v, sizeof(v));
  }
}

}  // namespace

// ============================================================================
// Reset, flush and event reporting
// ============================================================================

void Model::State::adapt_reset() {
  std::memset(&adapt_path, 0, sizeof(adapt_path));
  std::memset(dfe_word, 0, sizeof(dfe_word));
  std::memset(ffe_preset, 0, sizeof(ffe_preset));
  std::memset(dfe_preset, 0, sizeof(dfe_preset));
  std::memset(guard, 0, sizeof(guard));
  for (int p = 0; p < kPairs; ++p) guard[p].main_line = kMainTapReset;
}

void Model::State::adapt_flush() {
  std::memset(&adapt_path, 0, sizeof(adapt_path));
  for (int p = 0; p < kPairs; ++p) {
    guard[p].gain_acc   = 0;
    guard[p].gain_count = 0;
    guard[p].gain       = 0;
  }
}

// Update saturations of the previous cycle. Nothing is reported in a flush cycle.
void Model::State::adapt_report() {
  DataAdapt& a = adapt_path;
  if (!flush_now) {
    events.pair[kCntSatEcho] |= a.sat_echo;
    events.pair[kCntSatNext] |= a.sat_next;
    events.pair[kCntSatFfe]  |= a.sat_ffe;
    events.pair[kCntSatDfe]  |= a.sat_dfe;
  }
  a.sat_echo = 0;
  a.sat_next = 0;
  a.sat_ffe  = 0;
  a.sat_dfe  = 0;
}

bool Model::State::window_flagged(int pair, int64_t last, int count) const {
  for (int i = 0; i < count && last - i >= 0; ++i) {
    if (record(last - i).flagged[pair]) return true;
  }
  return false;
}

// ============================================================================
// Slicers with the decision feedback
// ============================================================================

void Model::State::stage_dfe_read(RxVector& v) {
  for (int p = 0; p < kPairs; ++p) {
    for (int k = 0; k < kDfeTaps; ++k) v.dfe_filt[p][k] = int32_t(floor_shift(dfe_word[p][k], 8));
  }
}

// DFE_EN is sampled at the summing point, a cycle after the taps.
void Model::State::stage_slicer(RxVector& v) {
  const bool data     = v.mode == kModeData;
  const bool feedback = v.mode == kModeTrain && super.adapt.dfe_en;
  VecRecord& rec = record(v.seq);

  for (int l = 0; l < lanes; ++l) {
    const int64_t symbol = v.seq * lanes + l;
    for (int p = 0; p < kPairs; ++p) {
      const int64_t yr = v.yr[p][l];
      const int64_t yu = v.yu[p][l];

      // sat12(Yr) clamps raise sat_ffe, with or without the feedback
      int64_t q;
      if (data) {
        q = wrap_s(yr, 12);
      } else {
        bool q_hit = false;
        q = sat_s(yr, 12, q_hit);
        if (q_hit && v.mode != kModeOff) v.sat_ffe[p] = true;
        if (feedback) {
          int64_t sum = 0;
          for (int k = 1; k <= kDfeTaps; ++k) {
            const int64_t m = symbol - k;
            if (m < 0) break;
            sum += int64_t(v.dfe_filt[p][k - 1]) * record(m / lanes).sign[p][m % lanes];
          }
          bool hit = false;
          q = sat_s(yu - floor_shift(9 * sum + 32, 6), 12, hit);
          if (hit) v.sat_dfe[p] = true;
        }
      }

      int64_t d;
      int64_t du;
      uint8_t idx;
      if (data) {
        d   = 2 * floor_shift(q, 8) + 1;
        idx = uint8_t(((q >> 8) & 0xF) ^ 0x8);
        du  = 2 * floor_shift(yu, 8) + 1;
      } else {
        d   = q >= 0 ? 9 : -9;
        idx = q >= 0 ? 1 : 0;
        du  = d;
      }

      v.q[p][l]     = int32_t(q);
      v.idx[p][l]   = idx;
      v.err[p][l]   = int32_t(q - 128 * d);
      v.du[p][l]    = int32_t(du);
      v.tim_y[p][l] = int32_t(data ? yu : q);

      rec.err[p][l]  = v.err[p][l];
      rec.sign[p][l] = int8_t(data ? 0 : (q >= 0 ? 1 : -1));
    }
  }
}

// ============================================================================
// DFE update
// ============================================================================

void Model::State::stage_dfe_update(const RxVector& v) {
  if (v.mode != kModeTrain || !super.adapt.dfe_upd) return;
  const int window = lanes == 2 ? 24 : 48;
  const int shift  = super.adapt.dfe_shift;

  for (int p = 0; p < kPairs; ++p) {
    if (window_flagged(p, v.seq, window + 1)) continue;
    for (int k = 1; k <= kDfeTaps; ++k) {
      int64_t g = 0;
      for (int l = 0; l < lanes; ++l) {
        const int64_t m = v.seq * lanes + l - k;
        if (m < 0) continue;
        g += int64_t(v.err[p][l]) * record(m / lanes).sign[p][m % lanes];
      }
      bool hit = false;
      int32_t& word = dfe_word[p][k - 1];
      word = int32_t(sat_s(word + round_shift(64 * g, shift), 24, hit));
      if (hit) adapt_path.sat_dfe |= uint8_t(1u << p);
    }
  }
}

// ============================================================================
// FFE update
// ============================================================================

void Model::State::stage_ffe_update(const RxVector& v) {
  if (!training_or_data(v.mode) || !super.adapt.ffe_en) return;
  const int window = lanes == 2 ? 12 : 23;
  const int shift  = super.ffe_shift_prev;   // read one cycle before the write

  for (int p = 0; p < kPairs; ++p) {
    if (window_flagged(p, v.seq, window + 1)) continue;

    int64_t g[kFfeTaps];
    for (int k = 0; k < kFfeTaps; ++k) {
      g[k] = 0;
      for (int l = 0; l < lanes; ++l) {
        const int64_t m = v.seq * lanes + l - k;
        if (m < 0) continue;
        g[k] += int64_t(v.err[p][l]) * record(m / lanes).canc[p][m % lanes];
      }
    }
    if (v.mode == kModeTrain && v.ffe_pc) precondition(g);

    int64_t step[kFfeTaps];
    for (int k = 0; k < kFfeTaps; ++k) step[k] = round_shift(g[k], shift);

    // the taps beside the cursor move together in DATA
    if (v.mode == kModeData) {
      const int64_t side = floor_shift(step[kFfeCursor - 1] + step[kFfeCursor + 1], 1);
      step[kFfeCursor - 1] = side;
      step[kFfeCursor + 1] = side;
    }

    for (int k = 0; k < kFfeTaps; ++k) {
      bool hit = false;
      ffe_word[p][k] = int32_t(sat_s(int64_t(ffe_word[p][k]) - step[k], 28, hit));
      ffe_filt[p][k] = int32_t(floor_shift(ffe_word[p][k], 8));
      if (hit) adapt_path.sat_ffe |= uint8_t(1u << p);
    }
  }
}

// ============================================================================
// Adjoint error
// ============================================================================

void Model::State::stage_adjoint(RxVector& v) {
  const int     span  = lanes == 2 ? 12 : 23;
  const int64_t first = v.seq - span;
  v.ef_valid = false;
  if (first < 0 || !training_or_data(record(first).mode)) return;

  v.ef_valid    = true;
  v.ef_hist_ref = record(first).hist_ref;
  for (int p = 0; p < kPairs; ++p) {
    v.ef_flagged[p] = window_flagged(p, v.seq, span + 1);

    int64_t tap[kFfeTaps];
    for (int j = 0; j < kFfeTaps; ++j) tap[j] = floor_shift(ffe_filt[p][j], 4);

    for (int l = 0; l < lanes; ++l) {
      const int64_t n = first * lanes + l;
      int64_t sum = 0;
      for (int j = 0; j < kFfeTaps; ++j) {
        const int64_t m = n + j;
        sum += tap[j] * record(m / lanes).err[p][m % lanes];
      }
      bool hit = false;
      v.ef[p][l] = int32_t(sat_s(round_shift(sum, 8), 16, hit));
      if (hit) v.ef_clamp |= uint8_t(1u << p);
    }
  }
}

void Model::State::stage_adjoint_arrival(const RxVector& v) {
  if (!v.ef_valid || adapt_path.canc_count >= kCancSlots) return;
  CancError& e = adapt_path.canc[adapt_path.canc_count++];
  e.arrival  = cycle;
  e.quiet    = false;
  e.hist_ref = v.ef_hist_ref;
  for (int p = 0; p < kPairs; ++p) {
    e.flagged[p] = v.ef_flagged[p];
    for (int l = 0; l < kMaxLanes; ++l) e.ec[p][l] = l < lanes ? v.ef[p][l] : 0;
  }
}

// ============================================================================
// Echo and NEXT updates, one block of taps per clock
// ============================================================================

void Model::State::canceller_updates() {
  DataAdapt&   a   = adapt_path;
  const Adapt& ctl = super.adapt;

  // the regressor was read under the selection of cycle t - 2
  const bool selection_held = (a.quiet_sel_2 == ctl.canc_quiet);
  a.quiet_sel_2 = a.quiet_sel_1;
  a.quiet_sel_1 = ctl.canc_quiet;

  if (flush_now) {
    a.canc_count = 0;
    return;
  }

  const int    period = strobe_period(rate);
  const int    block  = int(cycle & 7);
  const int    offset = history_offset(rate);

  for (int i = 0; i < a.canc_count; ++i) {
    const CancError& e = a.canc[i];
    if (cycle < e.arrival + 2 || cycle > e.arrival + period + 1) continue;
    if (e.quiet != ctl.canc_quiet || !selection_held) continue;

    for (int p = 0; p < kPairs; ++p) {
      if (e.flagged[p]) continue;

      auto update = [&](int32_t* word, int32_t* filt, int taps, int source, uint8_t& sat) {
        const int32_t* line = hist[source];
        const int      size = taps / 8;
        for (int k = block * size; k < (block + 1) * size; ++k) {
          int64_t g = 0;
          for (int l = 0; l < lanes; ++l) {
            const int lag = offset + (lanes - 1 - l);
            g += int64_t(e.ec[p][l]) * line[(e.hist_ref - k - lag) & (kHistSize - 1)];
          }
          bool hit = false;
          word[k] = int32_t(sat_s(int64_t(word[k]) + round_shift(g, ctl.canc_shift), 26, hit));
          filt[k] = int32_t(floor_shift(word[k], 8));
          if (hit) sat |= uint8_t(1u << p);
        }
      };

      if (ctl.echo_en) update(echo_word[p], echo_filt[p], echo_taps, p, a.sat_echo);
      if (ctl.next_en) {
        for (int j = 0; j < kAggressors; ++j) {
          update(next_word[p][j], next_filt[p][j], next_taps, aggressor(p, j), a.sat_next);
        }
      }
    }
  }

  // retire error vectors after their last cycle
  int kept = 0;
  for (int i = 0; i < a.canc_count; ++i) {
    if (cycle < a.canc[i].arrival + period + 1) a.canc[kept++] = a.canc[i];
  }
  a.canc_count = kept;
}

// ============================================================================
// Initialization, after the updates so that it wins over them
// ============================================================================

void Model::State::equalizer_init() {
  const bool preset = super.adapt.preset;
  if (super.adapt.ffe_init) {
    const int32_t cursor = int32_t(wrap_s(int64_t(ffe_init_value()) * 256, 28));
    for (int p = 0; p < kPairs; ++p) {
      for (int k = 0; k < kFfeTaps; ++k) {
        if (preset) {
          ffe_word[p][k] = ffe_preset[p][k];
        } else {
          ffe_word[p][k] = k == kFfeCursor ? cursor : 0;
        }
        ffe_filt[p][k] = int32_t(floor_shift(ffe_word[p][k], 8));
      }
    }
  }
  if (super.adapt.dfe_init) {
    if (preset) {
      std::memcpy(dfe_word, dfe_preset, sizeof(dfe_word));
      for (int p = 0; p < kPairs; ++p) guard[p].b1_preset = int32_t(floor_shift(dfe_preset[p][0], 8));
    } else {
      std::memset(dfe_word, 0, sizeof(dfe_word));
    }
  }
}

// ============================================================================
// Export guard measures
// ============================================================================

// Mean of s[n] * Yu[n] over blocks of unflagged TRAIN symbols. A vector of
// another mode empties the block and clears the measure.
void Model::State::guard_gain_update(const RxVector& v) {
  for (int p = 0; p < kPairs; ++p) {
    Guard& g = guard[p];
    if (v.mode != kModeTrain) {
      g.gain_acc   = 0;
      g.gain_count = 0;
      g.gain       = 0;
      continue;
    }
    if (v.flagged[p]) continue;
    for (int l = 0; l < lanes; ++l) {
      g.gain_acc += v.q[p][l] >= 0 ? v.yu[p][l] : -int64_t(v.yu[p][l]);
      if (++g.gain_count == kGainBlock) {
        bool hit = false;
        g.gain       = int32_t(sat_s(floor_shift(g.gain_acc, kGainShift), 16, hit));
        g.gain_acc   = 0;
        g.gain_count = 0;
      }
    }
  }
}

// Registered measures from the state at the end of this cycle
void Model::State::guard_measures_end() {
  for (int p = 0; p < kPairs; ++p) {
    Guard& g = guard[p];
    const int64_t cursor = ffe_filt[p][kFfeCursor];
    const int64_t cursor_mag = cursor < 0 ? -cursor : cursor;
    bool main = true;
    for (int k = 0; k < kFfeTaps && main; ++k) {
      const int64_t tap = ffe_filt[p][k];
      if ((tap < 0 ? -tap : tap) > cursor_mag) main = false;
    }
    g.main_line = (g.main_line << 1) | (main ? 1u : 0u);
  }
}

}  // namespace dk
