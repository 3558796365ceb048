// ============================================================================
// model_diag.cpp : dk_dsp model cable diagnostics
// ============================================================================

#include <algorithm>

#include "model_state.h"

namespace dk {

namespace {

// reset rate sets: 10G, 5G, 2.5G, the 10G set alike in both builds
constexpr uint32_t kWindowReset[kDiagSets] = {0x000F0E02u, 0x00080D03u, 0x00050B05u};
constexpr uint32_t kScaleFull[kDiagSets]   = {0x00050CBEu, 0x0005197Bu, 0x000532F7u};
constexpr uint32_t kScaleAp[kDiagSets]     = {0x00050CBEu, 0x0004197Bu, 0x000432F7u};

// MISMATCH / FAULT per segment
constexpr uint16_t kThFull[kDiagSets][kDiagSegments][2] = {
  {{2299, 15000}, {2341, 13815}, {1859, 11778}, {1498, 9522}, {867, 7384}, {1003, 5533}, {873, 4439}, {803, 4010}},
  {{2282, 12934}, {1886, 11070}, {1073, 8436}, {672, 5947}, {490, 4193}, {643, 3327}, {512, 2744}, {416, 2229}},
  {{1929, 11163}, {1026, 8126}, {569, 5158}, {351, 3328}, {181, 2365}, {298, 1716}, {230, 1249}, {183, 905}},
};
constexpr uint16_t kThAp[kDiagSets][kDiagSegments][2] = {
  {{2299, 15000}, {2341, 13815}, {1859, 11778}, {1498, 9522}, {867, 7384}, {1003, 5533}, {873, 4439}, {803, 4010}},
  {{2173, 13365}, {2282, 12816}, {2009, 11789}, {1546, 10525}, {1163, 9170}, {1073, 7829}, {819, 6567}, {762, 5775}},
  {{2048, 11852}, {1893, 10511}, {1096, 9039}, {946, 7444}, {748, 5912}, {569, 4558}, {423, 3478}, {391, 2955}},
};

uint16_t count_up(uint16_t value) { return value == 0xFFFF ? value : uint16_t(value + 1); }

uint32_t merge(uint32_t old_value, uint32_t wdata, uint8_t strb, uint32_t field_mask) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) bytes |= 0xFFu << (8 * b);
  }
  return ((old_value & ~bytes) | (wdata & bytes)) & field_mask;
}

// filter bits [25:8] of a read echo word
int32_t filter_bits(uint32_t word) { return int32_t(wrap_s(int64_t(int32_t(word)) >> 8, 18)); }

int32_t magnitude(int32_t value) { return value < 0 ? -value : value; }

DiagResult aborted_result() {
  DiagResult r{};
  r.result = kDiagAborted;
  return r;
}

}  // namespace

// ============================================================================
// Reset
// ============================================================================

void Model::State::diag_reset() {
  Diag& d = diag;
  d.ctrl = 0;
  for (int r = 0; r < kDiagSets; ++r) {
    d.set[r].window = kWindowReset[r];
    d.set[r].scale  = ap_build ? kScaleAp[r] : kScaleFull[r];
    for (int s = 0; s < kDiagSegments; ++s) {
      const uint16_t* th = ap_build ? kThAp[r][s] : kThFull[r][s];
      d.set[r].th[s] = (uint32_t(th[1]) << 16) | th[0];
    }
  }
  d.err_cnt = 0;
  d.aborted = false;
  for (int p = 0; p < kPairs; ++p) d.result[p] = DiagResult{};

  d.start        = false;
  d.start_next   = false;
  d.busy         = false;
  d.pairs        = 0;
  d.polarity     = false;
  d.cfg          = d.set[0];
  d.pair         = 0;
  d.kind         = kReadGa;
  d.next_tap     = 0;
  d.issue_done   = true;
  d.present      = false;
  d.present_addr = 0;
  d.present_kind = kReadGa;
  d.present_tap  = 0;
  d.accepted     = false;
  d.ga_at        = -1;
  d.scan_at      = -1;
  d.result_at    = -1;
  d.now          = DiagPair{};
  d.pending.clear();
  d.prev_mode    = kModeOff;
  d.flush        = false;

  d.buffer.clear();
  d.ready         = false;
  d.granted       = false;
  d.granted_addr  = 0;
  d.rsp_valid     = false;
  d.rsp_data      = 0;
  d.rsp_next_valid = false;
  d.rsp_next_data  = 0;

  d.done_next  = false;
  d.error_next = false;
}

// ============================================================================
// Registers
// ============================================================================

bool Model::State::diag_reg_mapped(uint32_t offset) const {
  if (offset == kRegDiagCtrl || offset == kRegDiagStatus || offset == kRegDiagErrCnt) return true;
  if (offset >= kRegDiagResult && offset < kRegDiagResult + kPairs * kRegDiagResStride) {
    return (offset - kRegDiagResult) % kRegDiagResStride <= 0x10;
  }
  if (offset >= kRegDiagSet && offset < kRegDiagSet + kDiagSets * kRegDiagSetStride) {
    const uint32_t local = (offset - kRegDiagSet) % kRegDiagSetStride;
    return local == 0x00 || local == 0x08 || (local >= 0x10 && local <= 0x2C);
  }
  return false;
}

int Model::State::diag_pair_status() const { return diag.busy ? diag.pair : 0; }

uint32_t Model::State::diag_reg_read(uint32_t offset) const {
  const Diag& d = diag;
  if (offset == kRegDiagCtrl) return d.ctrl;
  if (offset == kRegDiagStatus) {
    return (d.busy ? 1u : 0u) | (uint32_t(diag_pair_status()) << 4) | (d.aborted ? 0x100u : 0u);
  }
  if (offset == kRegDiagErrCnt) return d.err_cnt;
  if (offset >= kRegDiagResult && offset < kRegDiagResult + kPairs * kRegDiagResStride) {
    const DiagResult& r = d.result[(offset - kRegDiagResult) / kRegDiagResStride];
    switch ((offset - kRegDiagResult) % kRegDiagResStride) {
      case 0x00: return r.result;
      case 0x04: return r.dist;
      case 0x08: return r.peak;
      case 0x0C: return r.hyb;
      case 0x10: return r.ga;
      default:   return 0;
    }
  }
  if (offset >= kRegDiagSet && offset < kRegDiagSet + kDiagSets * kRegDiagSetStride) {
    const DiagSet& s = d.set[(offset - kRegDiagSet) / kRegDiagSetStride];
    const uint32_t local = (offset - kRegDiagSet) % kRegDiagSetStride;
    if (local == 0x00) return s.window;
    if (local == 0x08) return s.scale;
    if (local >= 0x10 && local <= 0x2C) return s.th[(local - 0x10) / 4];
  }
  return 0;
}

// A start written in cycle a acts in a + 1, the start cycle.
void Model::State::diag_reg_write(uint32_t offset, uint32_t wdata, uint8_t strb) {
  Diag& d = diag;
  if (offset == kRegDiagCtrl) {
    d.ctrl = merge(d.ctrl, wdata, strb, kMaskDiagCtrl);
    if ((strb & 1u) && (wdata & 1u)) d.start_next = true;
    return;
  }
  if (offset == kRegDiagErrCnt) {
    if (strb & 1u) d.err_cnt = 0;
    return;
  }
  if (offset >= kRegDiagSet && offset < kRegDiagSet + kDiagSets * kRegDiagSetStride) {
    DiagSet& s = d.set[(offset - kRegDiagSet) / kRegDiagSetStride];
    const uint32_t local = (offset - kRegDiagSet) % kRegDiagSetStride;
    if (local == 0x00) s.window = merge(s.window, wdata, strb, kMaskDiagWindow);
    if (local == 0x08) s.scale = merge(s.scale, wdata, strb, kMaskDiagScale);
    if (local >= 0x10 && local <= 0x2C) s.th[(local - 0x10) / 4] = merge(s.th[(local - 0x10) / 4], wdata, strb, 0xFFFFFFFFu);
  }
}

// ============================================================================
// Fourth requester of the coefficient bus
// ============================================================================

// Called in the arbitration of the cycle, with the grant of the three other
// requesters. The read presented in this cycle is accepted when ready shows,
// and the oldest buffered read is granted when no other request is.
void Model::State::diag_arbitrate(bool bus_taken) {
  Diag& d = diag;
  const bool accept = d.present && d.ready && !d.flush;

  // the flush drops the buffered reads and the answers still on their way
  if (d.flush) {
    d.buffer.clear();
    bus_now.diag      = false;
    bus_sampling.diag = false;
    bus_answer.diag   = false;
  }

  d.granted = false;
  if (!bus_taken && !d.buffer.empty()) {
    d.granted      = true;
    d.granted_addr = d.buffer.front().addr;
    d.buffer.pop_front();
  }
  if (accept) {
    d.buffer.push_back({d.present_addr});
    d.pending.push_back({d.present_kind, d.present_tap, false});
  }
  d.ready = int(d.buffer.size()) < kDiagBuffer;
  d.accepted = accept;
}

void Model::State::diag_answer(uint32_t data) {
  diag.rsp_next_valid = true;
  diag.rsp_next_data  = data;
}

// ============================================================================
// Engine
// ============================================================================

bool Model::State::diag_abort() const {
  return flush_now || mode != diag.prev_mode || (recov.cmd & kCmdRbStart);
}

void Model::State::diag_take(const DiagPending& read, uint32_t data) {
  Diag& d = diag;
  DiagPair& n = d.now;
  if (read.kind == kReadGa) {
    n.ga = data & 0xFFFFFF;
    const uint64_t gain = (n.ga >> 8) & 0xFFFF;
    for (int s = 0; s < kDiagSegments; ++s) {
      n.tm[s] = uint32_t((d.cfg.mismatch(s) * gain + 2048) >> 12);
      n.tf[s] = uint32_t((d.cfg.fault(s) * gain + 2048) >> 12);
    }
    d.ga_at = cycle;
    return;
  }

  const int32_t value = filter_bits(data);
  const int     k     = read.tap;
  if (read.kind == kReadWindow) {
    if (k == d.cfg.hyb_first() || magnitude(value) > magnitude(n.hyb_value)) {
      n.hyb_tap   = k;
      n.hyb_value = value;
    }
    if (k == std::max(d.cfg.hyb_first(), d.cfg.hyb_last())) {
      n.origin  = n.hyb_tap + d.cfg.cal();
      n.first   = std::max(0, n.origin + d.cfg.skip());
      d.scan_at = std::max(cycle + kDiagWindowWait, d.ga_at + kDiagGaWait);
      if (n.first > echo_taps - 1) d.result_at = d.scan_at;
    }
    return;
  }

  // scanned tap: the first run above the mismatch threshold
  if (!n.run_over) {
    const int seg = std::min(7, (k - n.origin) >> d.cfg.seg_shift());
    const bool above = uint32_t(magnitude(value)) > n.tm[seg];
    if (above) {
      if (!n.in_run) {
        n.in_run    = true;
        n.found     = true;
        n.run_start = k;
        n.peak_tap  = k;
        n.peak_value = value;
      } else if (magnitude(value) > magnitude(n.peak_value)) {
        n.peak_tap   = k;
        n.peak_value = value;
      }
      if (k == echo_taps - 1) n.cut = true;
    } else if (n.in_run) {
      n.in_run   = false;
      n.run_over = true;
    }
  }
  if (k == echo_taps - 1) d.result_at = cycle + kDiagResultWait;
}

void Model::State::diag_finish_pair() {
  Diag& d = diag;
  const DiagPair& n = d.now;
  DiagResult r{};
  r.hyb = uint32_t(n.hyb_value);
  r.ga  = n.ga;
  if (!n.found) {
    r.result = kDiagClear | (uint32_t(n.hyb_tap) << 16);
  } else {
    const int  seg = std::min(7, (n.peak_tap - n.origin) >> d.cfg.seg_shift());
    const bool neg = (n.peak_value < 0) != d.polarity;
    const bool big = uint32_t(magnitude(n.peak_value)) > n.tf[seg];
    const int  cls = big ? (neg ? kDiagShort : kDiagOpen) : (neg ? kDiagLow : kDiagHigh);
    const uint64_t dist = (uint64_t(n.peak_tap - n.origin) * d.cfg.dist_scale() + 128) >> 8;
    r.result = uint32_t(cls) | (n.cut ? 0x10u : 0u) | (n.run_start == n.first ? 0x20u : 0u) |
               (uint32_t(n.peak_tap) << 8) | (uint32_t(n.hyb_tap) << 16);
    r.dist = uint32_t(std::min<uint64_t>(dist, 0xFFFF));
    r.peak = uint32_t(n.peak_value);
  }
  d.result[d.pair] = r;
}

// selected pairs from a pair on are written aborted
void Model::State::diag_write_aborted(int from) {
  for (int p = from; p < kPairs; ++p) {
    if ((diag.pairs >> p) & 1u) diag.result[p] = aborted_result();
  }
}

// the scan of the next selected pair from a pair on, or the end of the scan
void Model::State::diag_next_pair(int from) {
  Diag& d = diag;
  int p = from;
  while (p < kPairs && !((d.pairs >> p) & 1u)) ++p;
  if (p == kPairs) {
    d.busy       = false;
    d.issue_done = true;
    d.done_next  = true;
    d.pair       = 0;
    return;
  }
  d.busy       = true;
  d.pair       = p;
  d.kind       = kReadGa;
  d.next_tap   = 0;
  d.issue_done = false;
  d.scan_at    = -1;
  d.result_at  = -1;
  d.now        = DiagPair{};
}

// the read to present in the next cycle
void Model::State::diag_present_next() {
  Diag& d = diag;
  if (d.present && !d.accepted) return;
  d.present = false;
  if (!d.busy || d.issue_done) return;

  if (d.kind == kReadScan && (d.scan_at < 0 || cycle + 1 < d.scan_at)) return;
  if (int(d.pending.size()) >= kDiagUnanswered) return;

  const uint32_t base = uint32_t(d.pair) * 0x400u;
  d.present      = true;
  d.present_kind = d.kind;
  d.present_tap  = d.next_tap;
  d.present_addr = d.kind == kReadGa ? base + 0x240 : base + uint32_t(d.next_tap);
}

// End of a cycle. The start pulse and the answer of the cycle are taken
// first, then the result cycle, the abort and the start, then the read of
// the next cycle.
void Model::State::diag_end() {
  Diag& d = diag;
  const bool start = d.start_next;
  d.start_next = false;
  events.diag_done  = d.done_next;
  events.diag_error = d.error_next;
  d.done_next  = false;
  d.error_next = false;

  const bool abort    = diag_abort();
  const bool was_busy = d.busy;

  // answer of this cycle
  if (d.rsp_valid && !d.pending.empty()) {
    const DiagPending read = d.pending.front();
    d.pending.pop_front();
    if (!read.dropped) diag_take(read, d.rsp_data);
  }
  if (d.flush) d.pending.clear();

  // the read accepted in this cycle moves the order on
  if (d.accepted && was_busy) {
    if (d.kind == kReadGa) {
      d.kind     = kReadWindow;
      d.next_tap = d.cfg.hyb_first();
    } else if (d.kind == kReadWindow) {
      if (d.next_tap >= std::max(d.cfg.hyb_first(), d.cfg.hyb_last())) {
        d.kind = kReadScan;
        d.next_tap = -1;
      } else {
        ++d.next_tap;
      }
    } else if (++d.next_tap > echo_taps - 1) {
      d.issue_done = true;
    }
  }
  if (d.kind == kReadScan && d.next_tap < 0 && d.scan_at >= 0) {
    d.next_tap = d.now.first;
    if (d.now.first > echo_taps - 1) d.issue_done = true;
  }

  // result cycle, abort
  if (was_busy) {
    const bool result_now = d.result_at == cycle;
    int later = d.pair;
    if (result_now) {
      diag_finish_pair();
      later = d.pair + 1;
    }
    if (abort) {
      int rest = later;
      while (rest < kPairs && !((d.pairs >> rest) & 1u)) ++rest;
      if (rest < kPairs) {
        diag_write_aborted(rest);
        d.aborted = true;
      }
      d.busy       = false;
      d.issue_done = true;
      d.present    = false;
      d.accepted   = false;
      d.done_next  = true;
      d.pair       = 0;
      for (DiagPending& read : d.pending) read.dropped = true;
    } else if (result_now) {
      diag_next_pair(d.pair + 1);
      d.present  = false;
      d.accepted = false;
    }
  }

  // start: an error while busy, else taken
  if (start) {
    if (was_busy) {
      d.error_next = true;
    } else {
      d.aborted  = false;
      d.pairs    = uint8_t((d.ctrl >> 4) & 0xF);
      d.polarity = (d.ctrl >> 8) & 1u;
      d.cfg      = d.set[rate < kDiagSets ? rate : 0];
      if (abort) {
        diag_write_aborted(0);
        d.aborted   = d.pairs != 0;
        d.done_next = true;
      } else {
        diag_next_pair(0);
        d.present  = false;
        d.accepted = false;
      }
    }
  }

  diag_present_next();
  d.accepted   = false;
  d.rsp_valid  = d.rsp_next_valid;
  d.rsp_data   = d.rsp_next_data;
  d.rsp_next_valid = false;
  d.prev_mode  = mode;
  d.flush      = abort;
}

}  // namespace dk
