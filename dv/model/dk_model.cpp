// ============================================================================
// dk_model.cpp : dk_dsp model top, control and transmit path
// ============================================================================

#include "dk_model.h"

#include "model_state.h"

namespace dk {

// ============================================================================
// Model
// ============================================================================

Model::Model(bool ap_build) : state_(new State(ap_build)) {}

Model::~Model() = default;

PortsOut Model::outputs(bool rst_n) const {
  if (!rst_n || !state_->sync2) return PortsOut();
  return state_->outputs();
}

void Model::clock(const PortsIn& in) {
  State& s = *state_;
  if (!in.rst_n) {
    s.reset();
    return;
  }
  if (!s.sync2) {
    s.sync2 = s.sync1;
    s.sync1 = true;
    return;
  }
  s.step(in);
}

double Model::mse(int pair) const {
  if (pair < 0 || pair >= kPairs) return 0.0;
  return double(state_->mse_acc[pair]) / double(1 << 22);
}

int Model::guard_gain(int pair) const {
  if (pair < 0 || pair >= kPairs) return 0;
  return state_->guard[pair].gain;
}

bool Model::guard_main_tap(int pair) const {
  if (pair < 0 || pair >= kPairs) return false;
  return (state_->guard[pair].main_line >> kMainTapDelay) & 1u;
}

// ============================================================================
// Reset
// ============================================================================

Model::State::State(bool ap) : ap_build(ap), ckpt(ap) {
  lanes     = ap ? 1 : 2;
  echo_taps = ap ? 128 : 256;
  next_taps = ap ? 32 : 64;
  reset();
}

void Model::State::reset() {
  sync1 = false;
  sync2 = false;

  cycle            = 0;
  rate             = ap_build ? kRate5G : kRate10G;
  new_rate         = rate;
  mode             = kModeOff;
  strobe_count     = 0;
  flush_now        = false;
  last_rate_sample = rate;

  std::memset(shadow, 0, sizeof(shadow));
  std::memset(shadow_valid, 0, sizeof(shadow_valid));
  for (int p = 0; p < kPairs; ++p) {
    last_change[p] = INT64_MIN / 2;
    live[p] = thp_zero_set();
    precoder[p].clear();
  }
  new_set      = true;
  status_ready = 0;
  full_retrain      = false;
  full_retrain_set  = false;
  full_retrain_rise = false;
  tx_events    = TxEvents();
  tx_head      = 0;
  tx_count     = 0;

  std::memset(hist, 0, sizeof(hist));
  hist_pos = 0;

  for (int p = 0; p < kPairs; ++p) {
    hold_count[p] = 0;
    gain_state[p] = 0x100000;
    dc_state[p]   = 0;
    blw_state[p]  = 0;
    mse_acc[p]    = 0;
    offset[p]     = 0;
    prev_y[p]     = 0;
    prev_d[p]     = 0;
    prev_flagged[p] = false;
  }
  std::memset(echo_word, 0, sizeof(echo_word));
  std::memset(echo_filt, 0, sizeof(echo_filt));
  std::memset(next_word, 0, sizeof(next_word));
  std::memset(next_filt, 0, sizeof(next_filt));
  std::memset(ffe_word, 0, sizeof(ffe_word));
  std::memset(ffe_filt, 0, sizeof(ffe_filt));
  std::memset(ffe_line, 0, sizeof(ffe_line));
  ffe_pos = 0;
  adapt_reset();

  phase_common = 0;
  integrator   = 0;

  rx_head   = 0;
  rx_count  = 0;
  off_head  = 0;
  off_count = 0;

  ctrl           = 0;
  loop_step      = kLoopStepReset;
  loop_step_live = kLoopStepReset;
  tim_step       = kTimStepReset;
  tim_step_live  = kTimStepReset;
  agc_target     = kAgcTargetReset;
  imp_cfg        = kImpCfgReset;
  tim_limit      = kTimLimitReset;
  mse_target     = kMseTargetReset;
  coef_addr      = 0;
  coef_wdata     = 0;
  coef_rdata     = 0;
  coef_armed     = false;
  commit_pending = false;
  irq_status     = 0;
  irq_enable     = 0;
  underrun_cnt   = 0;
  load_err_cnt   = 0;
  tim_sat_cnt    = 0;
  std::memset(pair_cnt, 0, sizeof(pair_cnt));

  apb_busy        = false;
  apb_write       = false;
  apb_offset      = 0;
  apb_wdata       = 0;
  apb_strb        = 0;
  apb_err         = false;
  apb_read_issued = false;
  apb_read_return = 0;

  apb_request    = BusOp();
  apb_raise_next = BusOp();
  apb_granted    = false;
  bus_now        = BusOp();
  bus_land     = BusOp();
  bus_sampling = BusOp();
  bus_answer   = BusOp();

  ckpt.reset();
  ckpt_inject = 0;
  ckpt_stat   = 0;

  dac_valid = false;
  std::memset(dac_data, 0, sizeof(dac_data));
  rx_valid = false;
  std::memset(rx_soft, 0, sizeof(rx_soft));
  std::memset(rx_dec, 0, sizeof(rx_dec));
  irq     = false;
  pready  = false;
  prdata  = 0;
  pslverr = false;

  std::memset(&events, 0, sizeof(events));
  recov_reset();
  super_reset();
  diag_reset();
}

// ============================================================================
// Outputs
// ============================================================================

PortsOut Model::State::outputs() const {
  PortsOut out;
  out.tx_ready  = strobe_now();
  out.ld_ready  = mode != kModeData;
  out.dac_valid = dac_valid;
  out.rx_valid  = rx_valid;
  for (int p = 0; p < kPairs; ++p) {
    for (int l = 0; l < kMaxLanes; ++l) {
      out.dac_data[p][l] = dac_data[p][l];
      out.rx_soft[p][l]  = rx_soft[p][l];
      out.rx_dec[p][l]   = rx_dec[p][l];
    }
    out.phase[p] = phase_word(p);
  }
  out.ex_valid     = super.ex_valid;
  out.ex_pair      = uint8_t(super.ex_index / 48);
  out.ex_tap       = uint8_t(super.ex_index % 48 + 1);
  out.ex_coef      = super.ex_coef;
  out.ex_last      = super.ex_index == kExportWords - 1;
  out.fr_req       = recov.fr_req;
  out.full_retrain = full_retrain;
  out.irq          = irq;
  out.prdata       = prdata;
  out.pready       = pready;
  out.pslverr      = pslverr;
  return out;
}

// ============================================================================
// One clock out of reset
// ============================================================================

void Model::State::step(const PortsIn& in) {
  const bool strobe = strobe_now();
  std::memset(&events, 0, sizeof(events));

  // flush cycle: in-flight work and the events reported now are dropped
  if (flush_now) {
    rx_count  = 0;
    tx_count  = 0;
    off_count = 0;
  } else {
    events.underrun     = tx_events.underrun;
    events.load_error   = tx_events.load_error;
    events.incomplete   = tx_events.incomplete;
    events.rate_refused = tx_events.rate_refused;
  }
  tx_events = TxEvents();
  super_begin(in);
  recov_begin();

  // Reads use the state at the start of the cycle. Writes then land in this
  // order: loop updates, history, load stream, bus write, register write.
  apb_request    = apb_raise_next;
  apb_raise_next = BusOp();
  bus_sample();
  const bool apb_apply = apb_cycle(in);
  bus_request(strobe);

  // pipelines
  receive_stages(in);
  transmit_stages();

  if (in.ld_valid && mode != kModeData) load_word(in);

  if (strobe) {
    receive_capture(in);
    transmit_strobe(in);
  } else {
    const uint8_t mask = in.adc_valid & 0xF;
    if (mask != 0 && !flush_now && mode != kModeOff) {
      const int slot = (off_head + off_count) % kOffSlots;
      off[slot].cycle = cycle;
      off[slot].mask  = mask;
      ++off_count;
    }
  }

  // end of cycle: recovery, schedule, bus write, commit, register write, counters
  recov_end(in, strobe);
  super_end(in, strobe);
  bus_apply();
  diag_end();
  if (strobe && commit_pending) commit_strobe();
  if (apb_apply) reg_write(apb_offset, apb_wdata, apb_strb);
  count_events();
  status_ready = ready_at_end();
  guard_measures_end();

  // rate, mode and strobe counter
  if (flush_now) {
    flush_clear();
    rate         = new_rate;
    strobe_count = 0;
    flush_now    = false;
  } else if (strobe) {
    const int sampled_rate = in.rate & 3;
    const int sampled_mode = in.mode & 3;
    if (!rate_supported(sampled_rate)) {
      if (sampled_rate != last_rate_sample) tx_events.rate_refused = true;
      strobe_count = (strobe_count + 1) % strobe_period(rate);
    } else if (sampled_rate != rate) {
      new_rate  = sampled_rate;
      flush_now = true;
      // the flush cycle is no strobe cycle, so no DAC vector shows in it
      dac_valid = false;
    } else {
      strobe_count = (strobe_count + 1) % strobe_period(rate);
    }
    last_rate_sample = sampled_rate;
    if (sampled_mode == kModeOff || sampled_mode == kModeQuiet) full_retrain = false;
    mode = sampled_mode;
  } else {
    strobe_count = (strobe_count + 1) % strobe_period(rate);
  }

  // the supervisor's request rises a cycle after its cause and wins over a fall
  if (full_retrain_rise) full_retrain = true;
  full_retrain_rise = full_retrain_set;
  full_retrain_set  = false;

  ++cycle;
}

// ============================================================================
// Rates
// ============================================================================

int Model::State::strobe_period(int r) const {
  switch (r) {
    case kRate10G: return 1;
    case kRate5G:  return ap_build ? 1 : 2;
    default:       return ap_build ? 2 : 4;
  }
}

bool Model::State::rate_supported(int r) const {
  if (r == kRate10G) return !ap_build;
  return r == kRate5G || r == kRate2G5;
}

void Model::State::flush_clear() {
  std::memset(hist, 0, sizeof(hist));
  hist_pos = 0;
  for (int p = 0; p < kPairs; ++p) {
    precoder[p].clear();
    hold_count[p]   = 0;
    prev_y[p]       = 0;
    prev_d[p]       = 0;
    prev_flagged[p] = false;
  }
  std::memset(ffe_line, 0, sizeof(ffe_line));
  ffe_pos = 0;
  adapt_flush();
}

// ============================================================================
// Transmit
// ============================================================================

// A change in this cycle (a load word taken before the strobe work, or a bus
// write landing at its end) already makes the pair not ready.
bool Model::State::set_ready(int pair) const {
  const uint64_t all = (uint64_t(1) << 48) - 1;
  const uint32_t base = uint32_t(pair) * 0x400u + 0x200u;
  const bool bus_change = bus_land.valid && bus_land.write &&
                          bus_land.addr >= base + 1 && bus_land.addr <= base + 48;
  return !bus_change && shadow_valid[pair] == all && cycle >= last_change[pair] + kReadyDelay;
}

// Sets ready in this cycle, taken after its load word and bus write landed:
// a change in this cycle makes the pair not ready in it.
uint8_t Model::State::ready_at_end() const {
  const uint64_t all = (uint64_t(1) << 48) - 1;
  uint8_t mask = 0;
  for (int p = 0; p < kPairs; ++p) {
    if (shadow_valid[p] == all && cycle >= last_change[p] + kReadyDelay) mask |= uint8_t(1u << p);
  }
  return mask;
}

void Model::State::transmit_strobe(const PortsIn& in) {
  const int  vec_mode = in.mode & 3;
  const bool valid    = in.tx_valid;

  // DATA entry
  if (vec_mode == kModeData && mode != kModeData) {
    for (int p = 0; p < kPairs; ++p) {
      if (set_ready(p)) {
        live[p] = thp_prepare(shadow[p]);
      } else {
        live[p] = thp_zero_set();
        tx_events.incomplete = true;
      }
      precoder[p].clear();
    }
    if (tx_events.incomplete) full_retrain = true;
  }

  if (!valid && vec_mode != kModeOff) tx_events.underrun = true;

  const int slot = (tx_head + tx_count) % kTxSlots;
  TxVector& v = tx[slot];
  ++tx_count;
  v.cycle     = cycle;
  v.dac_delay = rate == kRate2G5 ? 8 : 4;
  std::memset(v.code, 0, sizeof(v.code));
  for (int p = 0; p < kPairs; ++p) {
    for (int l = 0; l < lanes; ++l) {
      const int level = thp_level(in.tx_idx[p][l] & 0xF, vec_mode, valid);
      int16_t code = 0;
      if (vec_mode == kModeData) {
        code = precoder[p].step(level, live[p]);
      } else if (vec_mode != kModeOff) {
        code = int16_t(32 * level);
      }
      v.code[p][l] = code;
    }
  }
}

void Model::State::transmit_stages() {
  dac_valid = false;
  std::memset(dac_data, 0, sizeof(dac_data));

  while (tx_count > 0 && cycle - tx[tx_head].cycle >= 8) {
    tx_head = (tx_head + 1) % kTxSlots;
    --tx_count;
  }

  for (int i = 0; i < tx_count; ++i) {
    const TxVector& v = tx[(tx_head + i) % kTxSlots];
    const int64_t age = cycle - v.cycle;

    // history write at the end of the cycle, after every read of this cycle
    if (age == kThpLatency) {
      for (int l = 0; l < lanes; ++l) {
        hist_pos = (hist_pos + 1) & (kHistSize - 1);
        for (int p = 0; p < kPairs; ++p) hist[p][hist_pos] = v.code[p][l];
      }
    }

    if (age + 1 == v.dac_delay) {
      dac_valid = true;
      std::memcpy(dac_data, v.code, sizeof(dac_data));
    }
  }
}

void Model::State::load_word(const PortsIn& in) {
  const int     pair = in.ld_pair & 3;
  const int     tap  = in.ld_tap & 0x3F;
  const int16_t coef = in.ld_coef;

  if (new_set) {
    for (int p = 0; p < kPairs; ++p) shadow_valid[p] = 0;
    new_set = false;
  }

  const bool out_of_range = tap < 1 || tap > 48 || (tap == 1 && (coef >= 16384 || coef <= -16384));
  if (out_of_range) {
    tx_events.load_error = true;
  } else if ((shadow_valid[pair] >> (tap - 1)) & 1u) {
    tx_events.load_error = true;
  } else {
    shadow[pair][tap - 1] = coef;
    shadow_valid[pair] |= uint64_t(1) << (tap - 1);
    last_change[pair] = cycle;
  }

  if (in.ld_last) new_set = true;
}

}  // namespace dk
