// ============================================================================
// model_regs.cpp : dk_dsp model registers and coefficient bus
// ============================================================================

#include "model_state.h"

namespace dk {

namespace {

uint32_t byte_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

uint32_t merge(uint32_t old_value, uint32_t wdata, uint8_t strb, uint32_t field_mask) {
  const uint32_t bytes = byte_mask(strb);
  return ((old_value & ~bytes) | (wdata & bytes)) & field_mask;
}

uint16_t count_up(uint16_t value) { return value == 0xFFFF ? value : uint16_t(value + 1); }

bool window_register(uint32_t offset) {
  return offset == kRegCoefAddr || offset == kRegCoefWdata || offset == kRegCoefCmd;
}

}  // namespace

// ============================================================================
// Coefficient bus
// ============================================================================

bool Model::State::bus_mapped(uint32_t addr) const {
  addr &= 0x1FFF;
  if (addr == 0x1000 || addr == 0x1001) return true;
  if (addr >= 0x1000) return false;
  const uint32_t local = addr & 0x3FF;
  if (local < 0x100) return int(local) < echo_taps;
  if (local < 0x1C0) return int((local - 0x100) & 0x3F) < next_taps;
  if (local < 0x1C0 + kFfeTaps) return true;
  if (local >= 0x1E0 && local < 0x1E0 + kFfeTaps) return true;
  if (local >= 0x201 && local <= 0x230) return true;
  if (local >= 0x240 && local <= 0x242) return true;
  if (local >= 0x301 && local <= 0x330) return true;
  if (local >= 0x341 && local <= 0x370) return true;
  return local == 0x250;
}

uint32_t Model::State::bus_read(uint32_t addr) const {
  addr &= 0x1FFF;
  if (addr == 0x1000) return uint32_t(phase_common);
  if (addr == 0x1001) return uint32_t(integrator);
  if (!bus_mapped(addr)) return 0;
  const int      pair  = int(addr >> 10);
  const uint32_t local = addr & 0x3FF;
  if (local < 0x100) return uint32_t(echo_word[pair][local]);
  if (local < 0x1C0) return uint32_t(next_word[pair][(local - 0x100) >> 6][local & 0x3F]);
  if (local < 0x1E0) return uint32_t(ffe_word[pair][local - 0x1C0]);
  if (local < 0x200) return uint32_t(ffe_preset[pair][local - 0x1E0]);
  if (local < 0x240) return uint32_t(int32_t(shadow[pair][local - 0x201]));
  if (local == 0x240) return uint32_t(gain_state[pair]);
  if (local == 0x241) return uint32_t(dc_state[pair]);
  if (local == 0x242) return uint32_t(blw_state[pair]);
  if (local >= 0x341) return uint32_t(dfe_preset[pair][local - 0x341]);
  if (local >= 0x301) return uint32_t(dfe_word[pair][local - 0x301]);
  return uint32_t(offset[pair]);
}

void Model::State::bus_write(uint32_t addr, uint32_t data) {
  addr &= 0x1FFF;
  if (!bus_mapped(addr)) return;
  if (addr == 0x1000) { phase_common = wrap_s(data, 32); return; }
  if (addr == 0x1001) { integrator = wrap_s(data, 32); return; }
  const int      pair  = int(addr >> 10);
  const uint32_t local = addr & 0x3FF;
  if (local < 0x100) {
    const int32_t word = int32_t(wrap_s(data, 26));
    echo_word[pair][local] = word;
    echo_filt[pair][local] = int32_t(floor_shift(word, 8));
  } else if (local < 0x1C0) {
    const int32_t word = int32_t(wrap_s(data, 26));
    const int j = int((local - 0x100) >> 6);
    const int k = int(local & 0x3F);
    next_word[pair][j][k] = word;
    next_filt[pair][j][k] = int32_t(floor_shift(word, 8));
  } else if (local < 0x1E0) {
    const int32_t word = int32_t(wrap_s(data, 28));
    ffe_word[pair][local - 0x1C0] = word;
    ffe_filt[pair][local - 0x1C0] = int32_t(floor_shift(word, 8));
  } else if (local < 0x200) {
    ffe_preset[pair][local - 0x1E0] = int32_t(wrap_s(data, 28));
  } else if (local < 0x240) {
    // tap 1 limited to the load stream's range, reported in the next cycle
    const int tap = int(local - 0x200);
    int64_t coef = wrap_s(data, 16);
    if (tap == 1 && (coef >= 16384 || coef <= -16384)) {
      coef = coef > 0 ? 16383 : -16383;
      tx_events.load_error = true;
    }
    shadow[pair][tap - 1] = int16_t(coef);
    shadow_valid[pair] |= uint64_t(1) << (tap - 1);
    last_change[pair] = cycle;
  } else if (local == 0x240) {
    gain_state[pair] = data & 0xFFFFFF;
  } else if (local == 0x241) {
    dc_state[pair] = wrap_s(data, 24);
  } else if (local == 0x242) {
    blw_state[pair] = wrap_s(data, 24);
  } else if (local >= 0x341) {
    dfe_preset[pair][local - 0x341] = int32_t(wrap_s(data, 24));
  } else if (local >= 0x301) {
    dfe_word[pair][local - 0x301] = int32_t(wrap_s(data, 24));
  } else {
    offset[pair] = wrap_s(data, 32);
  }
}

void Model::State::bus_sample() {
  if (bus_sampling.valid && !bus_sampling.write) bus_sampling.data = bus_read(bus_sampling.addr);
}

// dk_ckpt grants the APB window first in the cycle dk_regs raises it, then
// the rollback or the snapshot. The granted request is on the bus in the
// next cycle.
void Model::State::bus_request(bool strobe) {
  const BusOp apb = apb_request;

  CkptIn ci;
  ci.rst_n     = true;
  ci.strobe    = strobe;
  ci.flush     = flush_now;
  ci.rate      = rate;
  ci.mode      = mode;
  ci.apb.valid = apb.valid;
  ci.apb.write = apb.write;
  ci.apb.addr  = uint16_t(apb.addr);
  ci.apb.wdata = apb.data;
  if (bus_answer.valid && !bus_answer.write) {
    ci.rsp[0].hit   = bus_mapped(bus_answer.addr);
    ci.rsp[0].rdata = bus_answer.data;
  }
  ci.cmd               = recov.cmd;
  ci.inject.en         = ckpt_inject & 1u;
  ci.inject.double_bit = (ckpt_inject >> 1) & 1u;
  ci.inject.bit_a      = int((ckpt_inject >> 2) & 0x3F);
  ci.inject.bit_b      = int((ckpt_inject >> 8) & 0x3F);
  ci.inject.index      = int((ckpt_inject >> 16) & 0x7FF);

  const CkptOut out = ckpt.outputs(ci);
  bus_now.valid = out.req.valid;
  bus_now.write = out.req.write;
  bus_now.apb   = apb_granted;
  bus_now.diag  = false;
  apb_granted   = apb.valid;
  bus_now.addr  = out.req.addr & 0x1FFF;
  bus_now.data  = out.req.wdata;
  if (diag.granted) {
    bus_now.valid = true;
    bus_now.write = false;
    bus_now.diag  = true;
    bus_now.addr  = diag.granted_addr & 0x1FFF;
    bus_now.data  = 0;
  }
  diag_arbitrate(ckpt.grant(ci).valid);
  recov.ckpt_now = out.evt;
  recov.ckpt_seen = ckpt_status();
  ckpt_stat      = out.evt;
  ckpt.clock(ci);
}

// Write lands at the end of the cycle after its request, after every loop
// update of that cycle, so the bus write wins.
void Model::State::bus_apply() {
  if (bus_land.valid && bus_land.write) bus_write(bus_land.addr, bus_land.data);
  if (bus_answer.valid && !bus_answer.write && bus_answer.apb) coef_rdata = bus_answer.data;
  if (bus_answer.valid && !bus_answer.write && bus_answer.diag) diag_answer(bus_answer.data);

  bus_answer   = bus_sampling;
  bus_sampling = BusOp();
  bus_land     = BusOp();
  if (bus_now.valid && bus_now.write) {
    bus_land = bus_now;
  } else if (bus_now.valid) {
    bus_sampling = bus_now;
  }
  bus_now     = BusOp();
  apb_request = BusOp();
}

// ============================================================================
// Register file
// ============================================================================

uint32_t Model::State::build_word() const {
  return (uint32_t(echo_taps) << 16) | (uint32_t(next_taps) << 8) | (ap_build ? 1u : 0u);
}

uint32_t Model::State::snr_margin(int pair) const {
  bool hit = false;
  const int64_t margin = sat_s(int64_t(mse_target) - int64_t(mse_acc[pair] >> 8), 24, hit);
  return uint32_t(margin) & 0xFFFFFF;
}

bool Model::State::reg_mapped(uint32_t offset) const {
  if (offset <= kRegFfeStep) return true;
  if (offset >= kRegCoefAddr && offset <= kRegFfeStepLive) return true;
  if (offset >= kRegUnderrunCnt && offset <= kRegTimSatCnt) return true;
  if (offset >= kRegSchedHold && offset <= kRegLast) return true;
  if (diag_reg_mapped(offset)) return true;
  if (offset >= kRegPairBase && offset < kRegPairBase + kPairs * kRegPairStride) {
    return ((offset - kRegPairBase) % kRegPairStride) <= kRegPairGuardGain;
  }
  return false;
}

bool Model::State::reg_read_only(uint32_t offset) const {
  switch (offset) {
    case kRegId:
    case kRegBuild:
    case kRegStatus:
    case kRegLoopStepLive:
    case kRegTimStepLive:
    case kRegCoefRdata:
    case kRegCancStepLive:
    case kRegFfeStepLive:
    case kRegSuperStatus:
    case kRegCkptStatus:
    case kRegRecStatus:
    case kRegGuardStatus:
    case kRegDiagStatus:
      return true;
    default:
      break;
  }
  if (offset >= kRegDiagResult && offset < kRegDiagSet) return true;
  if (offset >= kRegPairBase && offset < kRegDiagResult) {
    const uint32_t local = (offset - kRegPairBase) % kRegPairStride;
    return (local >= 0x24 && local <= 0x2C) || local == kRegPairMseRef || local == kRegPairGuardGain;
  }
  return false;
}

uint32_t Model::State::reg_read(uint32_t offset) const {
  switch (offset) {
    case kRegId:    return kIdValue;
    case kRegBuild: return build_word();
    case kRegStatus: {
      return uint32_t(rate) | (uint32_t(mode) << 2) | (uint32_t(status_ready) << 4) | (full_retrain ? 0x100u : 0u);
    }
    case kRegCtrl:         return ctrl;
    case kRegLoopStep:     return loop_step;
    case kRegTimStep:      return tim_step;
    case kRegLoopStepLive: return loop_step_live;
    case kRegTimStepLive:  return tim_step_live;
    case kRegAgcTarget:    return agc_target;
    case kRegImpCfg:       return imp_cfg;
    case kRegTimLimit:     return tim_limit;
    case kRegMseTarget:    return mse_target;
    case kRegCoefAddr:     return coef_addr;
    case kRegCoefWdata:    return coef_wdata;
    case kRegCoefRdata:    return coef_rdata;
    case kRegIrqStatus:    return irq_status;
    case kRegIrqEnable:    return irq_enable;
    case kRegUnderrunCnt:  return underrun_cnt;
    case kRegLoadErrCnt:   return load_err_cnt;
    case kRegTimSatCnt:    return tim_sat_cnt;
    case kRegAdaptCtrl:    return adapt_ctrl;
    case kRegCancStep:     return canc_step;
    case kRegFfeStep:      return ffe_step;
    case kRegCancStepLive: return canc_step_live;
    case kRegFfeStepLive:  return ffe_step_live;
    case kRegSchedHold:    return sched_hold;
    case kRegSchedSettle:  return sched_settle;
    case kRegFfeInit:      return ffe_init;
    case kRegExportMse:    return export_mse;
    case kRegExportDwell:  return export_dwell;
    case kRegSuperStatus:  return super_status();
    case kRegExportLimCnt: return export_limit_cnt;
    case kRegCkptStatus:   return ckpt_status();
    case kRegCkptInject:   return ckpt_inject;
    case kRegRecStatus:    return rec_status();
    case kRegRecCeil:      return rec_ceil;
    case kRegRecDiv:       return rec_div;
    case kRegRecSat:       return rec_sat;
    case kRegRecSnap:      return rec_snap;
    case kRegRecVerify:    return rec_verify;
    case kRegRecRetrain:   return rec_retrain;
    case kRegRecLimit:     return rec_limit;
    case kRegSchedTrain:   return sched_train;
    case kRegGuardGain:    return guard_gain;
    case kRegGuardCtrl:    return guard_ctrl;
    case kRegGuardFailCnt: return guard_fail_cnt;
    case kRegRestartCnt:   return restart_cnt;
    case kRegGuardStatus:  return guard_status();
    default:               break;
  }
  if (offset >= kRegRecCntFirst && offset <= kRegRecCntLast) return rec_cnt[(offset - kRegRecCntFirst) / 4];
  if (diag_reg_mapped(offset)) return diag_reg_read(offset);
  if (offset >= kRegPairBase && offset < kRegPairBase + kPairs * kRegPairStride) {
    const int      pair  = int((offset - kRegPairBase) / kRegPairStride);
    const uint32_t local = (offset - kRegPairBase) % kRegPairStride;
    if (local < 0x24) return pair_cnt[pair][local / 4];
    if (local == 0x24) return mse_acc[pair] >> 8;
    if (local == 0x28) return snr_margin(pair);
    if (local == 0x2C) return phase_word(pair);
    if (local == 0x30) return pair_cnt[pair][kCntSatDfe];
    if (local == kRegPairMseRef) return recov.ref_valid ? recov.ref[pair] : 0;
    if (local == kRegPairGuardGain) return uint32_t(guard[pair].gain);
  }
  return 0;
}

void Model::State::reg_write(uint32_t offset, uint32_t wdata, uint8_t strb) {
  const bool strobe0 = strb & 1u;
  switch (offset) {
    case kRegCtrl:      ctrl       = merge(ctrl, wdata, strb, kMaskCtrl);           return;
    case kRegLoopStep:  loop_step  = merge(loop_step, wdata, strb, kMaskLoopStep);  return;
    case kRegTimStep:   tim_step   = merge(tim_step, wdata, strb, kMaskTimStep);    return;
    case kRegAgcTarget: agc_target = merge(agc_target, wdata, strb, kMaskAgcTarget); return;
    case kRegImpCfg:    imp_cfg    = merge(imp_cfg, wdata, strb, kMaskImpCfg);      return;
    case kRegTimLimit:  tim_limit  = merge(tim_limit, wdata, strb, kMaskTimLimit);  return;
    case kRegMseTarget: mse_target = merge(mse_target, wdata, strb, kMaskMseTarget); return;
    case kRegCoefAddr:  coef_addr  = merge(coef_addr, wdata, strb, kMaskCoefAddr);  return;
    case kRegCoefWdata:
      coef_wdata = merge(coef_wdata, wdata, strb, 0xFFFFFFFFu);
      coef_armed = true;
      return;
    case kRegCommit:
      if (strobe0 && (wdata & 1u)) commit_pending = true;
      return;
    case kRegIrqStatus:
      irq_status &= ~(wdata & byte_mask(strb) & kMaskIrq);
      return;
    case kRegIrqEnable: irq_enable = merge(irq_enable, wdata, strb, kMaskIrq); return;
    case kRegUnderrunCnt: if (strobe0) underrun_cnt = 0; return;
    case kRegLoadErrCnt:  if (strobe0) load_err_cnt = 0; return;
    case kRegTimSatCnt:   if (strobe0) tim_sat_cnt = 0; return;
    case kRegAdaptCtrl:   adapt_ctrl   = merge(adapt_ctrl, wdata, strb, kMaskAdaptCtrl);  return;
    case kRegCancStep:    canc_step    = merge(canc_step, wdata, strb, kMaskStepFields);  return;
    case kRegFfeStep:     ffe_step     = merge(ffe_step, wdata, strb, kMaskStepFields);   return;
    case kRegSchedHold:   sched_hold   = merge(sched_hold, wdata, strb, 0xFFFFFFFFu);     return;
    case kRegSchedSettle: sched_settle = merge(sched_settle, wdata, strb, 0xFFFFFFFFu);   return;
    case kRegFfeInit:     ffe_init     = merge(ffe_init, wdata, strb, kMaskFfeInit);      return;
    case kRegExportMse:   export_mse   = merge(export_mse, wdata, strb, kMaskMseTarget);  return;
    case kRegExportDwell: export_dwell = merge(export_dwell, wdata, strb, 0x0000FFFFu);   return;
    case kRegExportLimCnt: if (strobe0) export_limit_cnt = 0; return;
    case kRegCkptInject:  ckpt_inject = merge(ckpt_inject, wdata, strb, kMaskCkptInject); return;
    case kRegRecCeil: {
      // the ceiling is limited on write
      uint32_t value = merge(rec_ceil, wdata, strb, kMaskRecCeil);
      if ((value & 0x1FFF) > kMseCeilMax) value = (value & ~0x1FFFu) | kMseCeilMax;
      rec_ceil = value;
      return;
    }
    case kRegRecDiv:      rec_div     = merge(rec_div, wdata, strb, 0xFFFFFFFFu);     return;
    case kRegRecSat:      rec_sat     = merge(rec_sat, wdata, strb, 0xFFFFFFFFu);     return;
    case kRegRecSnap:     rec_snap    = merge(rec_snap, wdata, strb, 0xFFFFFFFFu);    return;
    case kRegRecVerify:   rec_verify  = merge(rec_verify, wdata, strb, 0xFFFFFFFFu);  return;
    case kRegRecRetrain:  rec_retrain = merge(rec_retrain, wdata, strb, 0xFFFFFFFFu); return;
    case kRegRecLimit:    rec_limit   = merge(rec_limit, wdata, strb, kMaskRecLimit); return;
    case kRegSchedTrain:  sched_train = merge(sched_train, wdata, strb, 0xFFFFFFFFu);   return;
    case kRegGuardGain:   guard_gain  = merge(guard_gain, wdata, strb, kMaskGuardGain); return;
    case kRegGuardCtrl:   guard_ctrl  = merge(guard_ctrl, wdata, strb, kMaskGuardCtrl); return;
    case kRegGuardFailCnt: if (strobe0) guard_fail_cnt = 0; return;
    case kRegRestartCnt:   if (strobe0) restart_cnt = 0; return;
    default: break;
  }
  if (offset >= kRegRecCntFirst && offset <= kRegRecCntLast) {
    if (strobe0) rec_cnt[(offset - kRegRecCntFirst) / 4] = 0;
    return;
  }
  if (diag_reg_mapped(offset)) {
    diag_reg_write(offset, wdata, strb);
    return;
  }
  if (offset >= kRegPairBase && offset < kRegPairBase + kPairs * kRegPairStride) {
    const int      pair  = int((offset - kRegPairBase) / kRegPairStride);
    const uint32_t local = (offset - kRegPairBase) % kRegPairStride;
    if (local < 0x24 && strobe0) pair_cnt[pair][local / 4] = 0;
    if (local == 0x30 && strobe0) pair_cnt[pair][kCntSatDfe] = 0;
  }
}

// ============================================================================
// APB4 slave
// ============================================================================

// Called at the start of the cycle with the state of the cycle. Returns true
// when a write completes now; its effect is applied at the end of the cycle.
bool Model::State::apb_cycle(const PortsIn& in) {
  irq = (irq_status & irq_enable) != 0;

  const bool access = in.psel && in.penable;
  const bool setup  = in.psel && !in.penable;

  if (pready && apb_busy && access) {
    const bool apply = apb_write && !apb_err;
    apb_busy = false;
    pready   = false;
    prdata   = 0;
    pslverr  = false;
    return apply;
  }

  pready  = false;
  prdata  = 0;
  pslverr = false;

  // an access phase whose setup cycle was not seen out of reset
  if (!apb_busy && access) {
    apb_busy        = true;
    apb_write       = false;
    apb_err         = true;
    apb_read_issued = false;
    pready          = true;
    pslverr         = true;
    return false;
  }

  if (!apb_busy && setup) {
    apb_busy        = true;
    apb_write       = in.pwrite;
    apb_offset      = in.paddr & 0xFFC;
    apb_wdata       = in.pwdata;
    apb_strb        = in.pstrb & 0xF;
    apb_err         = false;
    apb_read_issued = false;
  } else if (apb_busy && !in.psel && !apb_read_issued) {
    apb_busy = false;
  }
  if (!apb_busy) return false;

  if (apb_read_issued) {
    if (cycle == apb_read_return) pready = true;
    return false;
  }

  const bool pending  = commit_pending && coef_armed;
  const bool read_cmd = apb_write && apb_offset == kRegCoefCmd && (apb_strb & 1u) && (apb_wdata & 1u);
  const bool addr_ok  = bus_mapped(coef_addr & 0x1FFF);

  if (window_register(apb_offset) && pending) return false;

  // A read command is taken in its setup cycle, or in the cycle after the
  // commit strobe when it waited; the request goes out in the next cycle.
  if (read_cmd && addr_ok) {
    apb_raise_next.valid = true;
    apb_raise_next.write = false;
    apb_raise_next.apb   = true;
    apb_raise_next.addr  = coef_addr & 0x1FFF;
    apb_read_issued      = true;
    apb_read_return      = cycle + 4;
    if (coef_addr >> 31) coef_addr = (coef_addr & 0x80000000u) | ((coef_addr + 1) & 0x1FFF);
    return false;
  }

  bool err = !reg_mapped(apb_offset);
  if (apb_write && reg_read_only(apb_offset)) err = true;
  if (apb_write && apb_offset == kRegCoefWdata && !addr_ok) err = true;
  if (read_cmd && !addr_ok) err = true;

  apb_err = err;
  pready  = true;
  pslverr = err;
  prdata  = (!apb_write && !err) ? reg_read(apb_offset) : 0;
  return false;
}

void Model::State::commit_strobe() {
  loop_step_live = loop_step;
  tim_step_live  = tim_step;
  canc_step_live = canc_step;
  ffe_step_live  = ffe_step;
  // the armed write is raised in the next cycle
  if (coef_armed) {
    apb_raise_next.valid = true;
    apb_raise_next.write = true;
    apb_raise_next.apb   = true;
    apb_raise_next.addr  = coef_addr & 0x1FFF;
    apb_raise_next.data  = coef_wdata;
    coef_armed = false;
    if (coef_addr >> 31) coef_addr = (coef_addr & 0x80000000u) | ((coef_addr + 1) & 0x1FFF);
  }
  commit_pending = false;
}

// ============================================================================
// Statistics and interrupts
// ============================================================================

void Model::State::count_events() {
  uint32_t status = 0;
  for (int p = 0; p < kPairs; ++p) {
    for (int k = 0; k < kPairCounters; ++k) {
      if ((events.pair[k] >> p) & 1u) pair_cnt[p][k] = count_up(pair_cnt[p][k]);
    }
  }
  if (events.underrun)   underrun_cnt = count_up(underrun_cnt);
  if (events.load_error) load_err_cnt = count_up(load_err_cnt);
  if (events.tim_sat)    tim_sat_cnt  = count_up(tim_sat_cnt);
  if (events.export_limit) export_limit_cnt = count_up(export_limit_cnt);
  if (events.guard_fail)   guard_fail_cnt   = count_up(guard_fail_cnt);
  if (events.restart)      restart_cnt      = count_up(restart_cnt);
  if (events.diag_error)   diag.err_cnt     = count_up(diag.err_cnt);

  if (events.pair[kCntAdcMiss])    status |= kIrqAdcMissing;
  if (events.pair[kCntAdcOff])     status |= kIrqAdcOffstrobe;
  if (events.underrun)             status |= kIrqUnderrun;
  if (events.load_error)           status |= kIrqLoadError;
  if (events.incomplete)           status |= kIrqIncomplete;
  if (events.rate_refused)         status |= kIrqRateRefused;
  if (events.pair[kCntTimingLoss]) status |= kIrqTimingLoss;
  if (events.pair[kCntSatCond] || events.pair[kCntSatEcho] || events.pair[kCntSatNext] ||
      events.pair[kCntSatFfe] || events.pair[kCntSatDfe] || events.tim_sat) {
    status |= kIrqSaturation;
  }
  if (events.export_done)  status |= kIrqExportDone;
  if (events.export_abort) status |= kIrqExportAbort;
  if (events.restart)      status |= kIrqRestart;
  if (events.diag_done)    status |= kIrqDiagDone;

  // checkpoint store, reported to the statistics and the supervisor alike
  static const struct { uint8_t event; int counter; uint32_t irq; } kCkptStats[] = {
    {kEvtRbCorrected,     kCntEccCorr,     kIrqEccCorrected},
    {kEvtRbUncorrectable, kCntEccUncorr,   kIrqEccUncorr},
    {kEvtSnapDone,        kCntSnapDone,    0},
    {kEvtSnapAbandon,     kCntSnapAbandon, kIrqSnapAbandon},
  };
  static const struct { uint8_t event; int counter; uint32_t irq; } kRecStats[] = {
    {kRecEvtPromoted,    kCntSnapPromote, kIrqPromoted},
    {kRecEvtRollback,    kCntRollback,    kIrqRollback},
    {kRecEvtFastRetrain, kCntFastRetrain, kIrqFastRetrain},
    {kRecEvtFullRetrain, kCntFullRetrain, kIrqFullRetrain},
    {kRecEvtAckIgnored,  kCntAckIgnored,  kIrqAckIgnored},
  };
  if (ckpt_stat != 0) {
    for (const auto& s : kCkptStats) {
      if (ckpt_stat & s.event) {
        rec_cnt[s.counter] = count_up(rec_cnt[s.counter]);
        status |= s.irq;
      }
    }
  }
  if (recov.evt != 0) {
    for (const auto& s : kRecStats) {
      if (recov.evt & s.event) {
        rec_cnt[s.counter] = count_up(rec_cnt[s.counter]);
        status |= s.irq;
      }
    }
  }
  irq_status |= status;
}

}  // namespace dk
