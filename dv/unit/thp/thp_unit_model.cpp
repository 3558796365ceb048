// ============================================================================
// thp_unit_model.cpp : cycle model of the dk_thp ports
// ============================================================================

#include "thp_unit_model.h"

#include <algorithm>
#include <cstring>

namespace dk {

ThpUnit::ThpUnit(bool ap_build) : lanes_(ap_build ? 1 : 2) { reset(); }

bool ThpUnit::owns(uint16_t addr) {
  if (addr & 0x1000) return false;
  const int word = addr & 0x3FF;
  return word >= 0x201 && word <= 0x230;
}

bool ThpUnit::complete(int pair) const {
  for (int k = 1; k <= 48; ++k)
    if (!valid_[pair][k]) return false;
  return true;
}

// Pairs whose shadow changes in this cycle. A pair is not ready in the cycle
// of its change, and a word that begins a new set touches every pair.
uint8_t ThpUnit::touched(const ThpIn& in) const {
  uint8_t mask = 0;
  if (!in.rst_n) return mask;
  if (in.ld_valid && in.mode != kModeData) {
    const int pair = in.ld_pair & 3;
    const int tap = in.ld_tap;
    const bool out_of_range =
        tap < 1 || tap > 48 || (tap == 1 && (in.ld_coef >= 16384 || in.ld_coef <= -16384));
    if (new_set_) mask = 0xF;
    else if (!out_of_range && !valid_[pair][tap]) mask |= uint8_t(1u << pair);
  }
  if (stage_valid_ && stage_write_ && owns(stage_addr_)) mask |= uint8_t(1u << ((stage_addr_ >> 10) & 3));
  return mask;
}

uint8_t ThpUnit::set_ready_mask(const ThpIn& in) const {
  uint8_t mask = 0;
  for (int p = 0; p < 4; ++p)
    if (settled(p)) mask |= uint8_t(1u << p);
  return uint8_t(mask & ~touched(in));
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------

void ThpUnit::reset() {
  now_ = 0;
  std::memset(shadow_, 0, sizeof(shadow_));
  std::memset(valid_, 0, sizeof(valid_));
  std::memset(live_taps_, 0, sizeof(live_taps_));
  for (int p = 0; p < 4; ++p) {
    since_[p] = 64;
    live_[p] = thp_zero_set();
    prec_[p].clear();
  }
  new_set_ = true;
  restart_ = true;
  pending_.clear();
  stage_valid_ = false;
  stage_write_ = false;
  stage_addr_ = 0;
  stage_wdata_ = 0;
  out_ = ThpOut();
  dac_vec_.reset();
}

// ----------------------------------------------------------------------------
// Outputs of the current cycle
// ----------------------------------------------------------------------------

ThpOut ThpUnit::outputs(const ThpIn& in) const {
  if (!in.rst_n) return ThpOut();
  ThpOut out = out_;
  out.tx_ready = in.strobe;
  out.ld_ready = in.mode != kModeData;

  // The flush cycle is not a strobe cycle, so a DAC vector due in it is
  // dropped. The history valid bit and the events leave unmasked, and the
  // units behind them drop what falls in the flush cycle.
  if (in.flush) out.dac_valid = false;
  return out;
}

// ----------------------------------------------------------------------------
// Rising edge
// ----------------------------------------------------------------------------

void ThpUnit::clock(const ThpIn& in) {
  ThpOut next;
  next.full_retrain = out_.full_retrain;
  next.set_ready = set_ready_mask(in);
  bool changed[4] = {false, false, false, false};

  // bus answer, sampled before this cycle's writes
  if (stage_valid_) {
    next.rsp_hit = owns(stage_addr_);
    if (next.rsp_hit && !stage_write_) {
      const int pair = (stage_addr_ >> 10) & 3;
      const int tap = (stage_addr_ & 0x3FF) - 0x200;
      next.rsp_rdata = uint32_t(int32_t(shadow_[pair][tap]));
      next.rsp_read = true;
    }
  }

  // transmit vector
  if (in.strobe) {
    const int mode = in.mode_i;
    auto vec = std::make_shared<ThpVector>();
    vec->strobe_cycle = now_;
    vec->mode = mode;

    if (mode == kModeData && in.mode != kModeData) {
      bool missing = false;
      const uint8_t ready = set_ready_mask(in);
      for (int p = 0; p < 4; ++p) {
        if (ready & (1u << p)) {
          int16_t taps[48];
          for (int k = 1; k <= 48; ++k) taps[k - 1] = shadow_[p][k];
          live_[p] = thp_prepare(taps);
          std::memcpy(live_taps_[p], taps, sizeof(taps));
        } else {
          live_[p] = thp_zero_set();
          std::memset(live_taps_[p], 0, sizeof(live_taps_[p]));
          missing = true;
        }
        prec_[p].clear();
      }
      restart_ = true;
      if (missing) {
        next.evt |= kEvtIncomplete;
        next.full_retrain = true;
      }
    }
    if (mode == kModeOff || mode == kModeQuiet) next.full_retrain = false;
    if (!in.tx_valid && mode != kModeOff) next.evt |= kEvtUnderrun;

    if (mode == kModeData) {
      vec->restart = restart_;
      if (restart_) {
        auto table = std::make_shared<ThpTapTable>();
        std::memcpy(table->taps, live_taps_, sizeof(live_taps_));
        vec->live = table;
      }
      restart_ = false;
    }
    for (int p = 0; p < 4; ++p) {
      for (int l = 0; l < lanes_; ++l) {
        const int level = thp_level(in.idx[p][l], mode, in.tx_valid);
        vec->level[p][l] = level;
        if (mode == kModeData) {
          vec->code[p][l] = prec_[p].step(level, live_[p]);
          const ThpStepInfo& info = prec_[p].last();
          Coverage& cov = cov_[l];
          if (info.r == -512) cov.r_low++;
          if (info.r == 512) cov.r_high++;
          if ((info.u & 0x3FFFFF) == 0x200000) cov.tie++;
          if (info.w == 7) cov.w_max++;
          if (info.w == -8) cov.w_min++;
        } else {
          vec->code[p][l] = int16_t(32 * level);
        }
      }
      if (mode != kModeData) prec_[p].clear();
    }
    if (mode != kModeData) restart_ = true;

    pending_.push_back({now_ + 4, false, vec});
    pending_.push_back({now_ + dac_delay(in.rate), true, vec});
  }

  // load stream word
  if (in.ld_valid && in.mode != kModeData) {
    if (new_set_) std::memset(valid_, 0, sizeof(valid_));
    const int pair = in.ld_pair & 3;
    const int tap = in.ld_tap;
    const bool out_of_range =
        tap < 1 || tap > 48 || (tap == 1 && (in.ld_coef >= 16384 || in.ld_coef <= -16384));
    if (out_of_range || valid_[pair][tap]) {
      next.evt |= kEvtLoadError;
    } else {
      shadow_[pair][tap] = in.ld_coef;
      valid_[pair][tap] = true;
      changed[pair] = true;
    }
    new_set_ = in.ld_last;
  }

  // bus write of the previous cycle's request, tap 1 limited to |B1| <= 16383
  if (stage_valid_ && stage_write_ && owns(stage_addr_)) {
    const int pair = (stage_addr_ >> 10) & 3;
    const int tap = (stage_addr_ & 0x3FF) - 0x200;
    int16_t coef = int16_t(stage_wdata_ & 0xFFFF);
    if (tap == 1 && (coef >= 16384 || coef <= -16384)) {
      coef = coef > 0 ? 16383 : -16383;
      next.evt |= kEvtLoadError;
    }
    shadow_[pair][tap] = coef;
    valid_[pair][tap] = true;
    changed[pair] = true;
  }

  for (int p = 0; p < 4; ++p) since_[p] = changed[p] ? 1 : std::min(since_[p] + 1, 64);

  stage_valid_ = in.cb_valid;
  stage_write_ = in.cb_write;
  stage_addr_ = in.cb_addr & 0x1FFF;
  stage_wdata_ = in.cb_wdata;

  // flush drops every vector still in flight
  if (in.flush) {
    pending_.clear();
    for (int p = 0; p < 4; ++p) prec_[p].clear();
    restart_ = true;
  }

  ++now_;

  dac_vec_.reset();
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->due == now_) {
      if (it->dac) {
        next.dac_valid = true;
        std::memcpy(next.dac, it->vec->code, sizeof(next.dac));
        dac_vec_ = it->vec;
      } else {
        next.hist_valid = true;
        std::memcpy(next.hist, it->vec->code, sizeof(next.hist));
      }
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }
  out_ = next;
}

}  // namespace dk
