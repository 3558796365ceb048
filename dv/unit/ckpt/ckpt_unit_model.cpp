// ============================================================================
// ckpt_unit_model.cpp : cycle model of the dk_ckpt ports
// ============================================================================

#include "ckpt_unit_model.h"

#include <algorithm>

namespace dk {

// ============================================================================
// SECDED code
// ============================================================================

namespace {

struct SecdedTables {
  int      position[32];
  uint32_t mask[6];        // data bits checked by c[32 + j]

  SecdedTables() {
    int next = 3;
    for (int i = 0; i < 32; ++i) {
      while ((next & (next - 1)) == 0) ++next;
      position[i] = next++;
    }
    for (int j = 0; j < 6; ++j) {
      mask[j] = 0;
      for (int i = 0; i < 32; ++i)
        if (position[i] & (1 << j)) mask[j] |= uint32_t(1) << i;
    }
  }
};

const SecdedTables& tables() {
  static const SecdedTables t;
  return t;
}

int parity(uint64_t value) { return __builtin_parityll(value); }

}  // namespace

int secded_position(int bit) { return tables().position[bit]; }

uint64_t secded_encode(uint32_t data) {
  uint64_t code = data;
  for (int j = 0; j < 6; ++j) code |= uint64_t(parity(data & tables().mask[j])) << (32 + j);
  code |= uint64_t(parity(code)) << 38;
  return code;
}

SecdedResult secded_decode(uint64_t word) {
  const uint32_t data = uint32_t(word);
  int syndrome = 0;
  for (int j = 0; j < 6; ++j)
    syndrome |= (int((word >> (32 + j)) & 1) ^ parity(data & tables().mask[j])) << j;
  const int even = parity(word & ((uint64_t(1) << 39) - 1));

  SecdedResult result;
  result.data = data;
  if (!even && syndrome == 0) return result;
  result.outcome = Secded::kUncorrectable;
  if (!even) return result;

  // odd parity: c[38], a check bit or a data bit
  if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) {
    result.outcome = Secded::kCorrected;
    return result;
  }
  for (int i = 0; i < 32; ++i)
    if (tables().position[i] == syndrome) {
      result.outcome = Secded::kCorrected;
      result.data = data ^ (uint32_t(1) << i);
      return result;
    }
  return result;
}

// ============================================================================
// Snapshot word list
// ============================================================================

int ckpt_words(bool ap_build) {
  const int echo = ap_build ? 128 : 256;
  const int next = ap_build ? 32 : 64;
  return 4 * (echo + 3 * next + 28) + 1;
}

uint16_t ckpt_word_addr(bool ap_build, int word) {
  const int echo = ap_build ? 128 : 256;
  const int next = ap_build ? 32 : 64;
  const int per_pair = echo + 3 * next + 28;
  if (word >= 4 * per_pair) return 0x1001;

  const int pair = word / per_pair;
  int k = word % per_pair;
  const int base = pair * 0x400;
  if (k < echo) return uint16_t(base + k);
  k -= echo;
  if (k < 3 * next) return uint16_t(base + 0x100 + 0x40 * (k / next) + k % next);
  k -= 3 * next;
  if (k < 24) return uint16_t(base + 0x1C0 + k);
  k -= 24;
  static const int kLoops[4] = {0x240, 0x241, 0x242, 0x250};
  return uint16_t(base + kLoops[k]);
}

// ============================================================================
// Unit model
// ============================================================================

CkptUnit::CkptUnit(bool ap_build) : ap_(ap_build), words_(ckpt_words(ap_build)) {
  ram_[0].assign(kCkptDepth, 0);
  ram_[1].assign(kCkptDepth, 0);
  reset();
}

// RAM contents survive a reset, every control register clears
void CkptUnit::reset() {
  bank_[0] = bank_[1] = kBankEmpty;
  prev_mode_ = 0;
  evt_q_ = 0;
  req_q_ = CbusReq();
  snap_run_ = false;
  snap_bank_ = 0;
  snap_next_ = 0;
  snap_flight_.clear();
  rb_run_ = false;
  rb_bank_ = 0;
  rb_next_ = 0;
  rb_start_ = 0;
  rb_done_at_ = -1;
  rb_empty_due_ = false;
  diag_buf_.clear();
  diag_ready_q_ = false;
  diag_flight_.clear();
  diag_rsp_q_ = CbusRdRsp();
}

CbusRsp CkptUnit::combine(const CkptIn& in) {
  CbusRsp out;
  for (const CbusRsp& rsp : in.rsp) {
    out.hit = out.hit || rsp.hit;
    out.rdata |= rsp.rdata;
  }
  return out;
}

uint64_t CkptUnit::inject(uint64_t code, const CkptInject& inject, int word) {
  if (!inject.en || inject.index != word) return code;
  uint64_t flip = 0;
  if (inject.bit_a < kCkptCodeWidth) flip |= uint64_t(1) << inject.bit_a;
  if (inject.double_bit && inject.bit_b < kCkptCodeWidth) flip |= uint64_t(1) << inject.bit_b;
  return code ^ flip;
}

bool CkptUnit::snap_completes_now() const {
  return snap_run_ && snap_next_ == words_ && !snap_flight_.empty()
         && snap_flight_.back().word == words_ - 1 && snap_flight_.back().issued == now_ - 4;
}

int CkptUnit::find(const int bank[2], int state) {
  return bank[0] == state ? 0 : bank[1] == state ? 1 : -1;
}

CkptUnit::Step CkptUnit::evaluate(const CkptIn& in) const {
  Step s;
  CkptOut& out = s.out;
  if (!in.rst_n) return s;

  out.bank[0] = bank_[0];
  out.bank[1] = bank_[1];
  out.snap_busy = snap_run_;
  out.rb_busy = rb_run_;
  if (rb_empty_due_) out.evt |= kEvtRbEmpty;

  // bank commands in their order
  int* bank = s.bank;
  bank[0] = bank_[0];
  bank[1] = bank_[1];
  const uint8_t cmd = in.cmd;
  if (cmd & kCmdInvalidate) bank[0] = bank[1] = kBankEmpty;
  if (cmd & kCmdDiscard)
    for (int b = 0; b < 2; ++b)
      if (bank[b] == kBankPending) bank[b] = kBankEmpty;
  const int pending = find(bank, kBankPending);
  if ((cmd & kCmdPromote) && pending >= 0) {
    bank[pending] = kBankValid;
    bank[1 - pending] = kBankEmpty;
  }

  // APB window first
  const bool apb = in.apb.valid;
  if (apb) out.req = in.apb;

  // running rollback; an rb_stop or flush wins over the word and over rb_done
  bool rb_req = false;
  s.rb_end = rb_run_ && ((cmd & kCmdRbStop) || in.flush);
  if (rb_run_ && !s.rb_end) {
    if (rb_done_at_ == now_) {
      out.evt |= kEvtRbDone;
    } else if (rb_next_ < words_ && now_ >= rb_start_ + 3 && !apb) {
      const SecdedResult r = secded_decode(ram_[rb_bank_][rb_next_]);
      if (r.outcome == Secded::kUncorrectable) {
        out.evt |= kEvtRbUncorrectable;
        s.rb_fail = true;
      } else {
        out.req.valid = true;
        out.req.write = true;
        out.req.addr = ckpt_word_addr(ap_, rb_next_);
        out.req.wdata = r.data;
        rb_req = true;
        s.rb_write = true;
        if (r.outcome == Secded::kCorrected) out.evt |= kEvtRbCorrected;
      }
    }
  }

  // rollback start on the states left by the bank commands
  const bool rb_take = (cmd & kCmdRbStart) && !rb_run_;
  const int valid = find(bank, kBankValid);
  s.rb_empty = rb_take && valid < 0;
  s.rb_begin = rb_take && valid >= 0 && !in.flush && !(cmd & kCmdRbStop);
  s.rb_begin_bank = valid;

  // a mode change shows in the cycle after the strobe that samples it
  const bool abandon = (cmd & (kCmdAbandon | kCmdInvalidate | kCmdRbStart)) || (apb && in.apb.write) || in.flush
                       || in.mode != prev_mode_;

  // snapshot start, ignored when a rollback is taken with a VALID bank
  if ((cmd & kCmdSnapStart) && !snap_run_ && !rb_run_ && !(rb_take && valid >= 0)) {
    const int target = valid >= 0 ? 1 - valid : std::max(find(bank, kBankPending), 0);
    bank[target] = kBankEmpty;
    if (abandon) {
      out.evt |= kEvtSnapAbandon;
    } else {
      s.snap_begin = true;
      s.snap_begin_bank = target;
    }
  }

  // running snapshot last
  if (snap_run_) {
    if (abandon) {
      s.snap_abandon = true;
      out.evt |= kEvtSnapAbandon;
      bank[snap_bank_] = kBankEmpty;
    } else {
      if (snap_next_ < words_ && !apb && !rb_req) {
        out.req.valid = true;
        out.req.write = false;
        out.req.addr = ckpt_word_addr(ap_, snap_next_);
        out.req.wdata = 0;
        s.snap_read = true;
      }
      if (snap_completes_now()) {
        s.snap_done = true;
        out.evt |= kEvtSnapDone;
        bank[snap_bank_] = kBankPending;
      }
    }
  }

  // diagnostic read in a cycle that none of the others takes, never in a flush of the buffer
  if (!out.req.valid && !diag_buf_.empty() && !in.diag_flush) {
    out.req.valid = true;
    out.req.write = false;
    out.req.addr = diag_buf_.front();
    out.req.wdata = 0;
    s.diag_read = true;
  }
  return s;
}

CkptOut CkptUnit::outputs(const CkptIn& in) const {
  CkptOut out = evaluate(in).out;
  out.req = in.rst_n ? req_q_ : CbusReq();
  out.evt = in.rst_n ? evt_q_ : 0;
  out.diag_ready = in.rst_n && diag_ready_q_;
  out.diag_rsp = in.rst_n ? diag_rsp_q_ : CbusRdRsp();
  return out;
}

void CkptUnit::clock(const CkptIn& in) {
  if (!in.rst_n) {
    reset();
    ++now_;
    return;
  }
  const Step s = evaluate(in);

  // snapshot pipeline
  if (snap_run_) {
    if (s.snap_abandon) {
      snap_run_ = false;
      snap_flight_.clear();
    } else {
      while (!snap_flight_.empty() && snap_flight_.front().issued <= now_ - 4) {
        const Flight& f = snap_flight_.front();
        ram_[snap_bank_][f.word] = inject(f.code, in.inject, f.word);
        snap_flight_.pop_front();
      }
      for (Flight& f : snap_flight_)
        if (f.issued == now_ - 3) f.code = secded_encode(combine(in).rdata);
      if (s.snap_read) snap_flight_.push_back({snap_next_++, now_, 0});
      if (s.snap_done) snap_run_ = false;
    }
  }
  if (s.snap_begin) {
    snap_run_ = true;
    snap_bank_ = s.snap_begin_bank;
    snap_next_ = 0;
    snap_flight_.clear();
  }

  // rollback
  if (rb_run_) {
    if (s.rb_end || rb_done_at_ == now_ || s.rb_fail) {
      rb_run_ = false;
    } else if (s.rb_write && ++rb_next_ == words_) {
      rb_done_at_ = now_ + 1;
    }
  }
  rb_empty_due_ = s.rb_empty;
  if (s.rb_begin) {
    rb_run_ = true;
    rb_bank_ = s.rb_begin_bank;
    rb_next_ = 0;
    rb_start_ = now_;
    rb_done_at_ = -1;
  }

  // diagnostic answer of the read granted three cycles back, then the buffer
  diag_rsp_q_.valid = false;
  if (!diag_flight_.empty() && diag_flight_.front() == now_ - 3) {
    diag_rsp_q_.valid = !in.diag_flush;
    diag_rsp_q_.rdata = combine(in).rdata;
    diag_flight_.pop_front();
  }
  if (in.diag_flush) {
    diag_buf_.clear();
    diag_flight_.clear();
  } else {
    const bool push = in.diag.valid && diag_ready_q_;
    if (s.diag_read) {
      diag_buf_.pop_front();
      diag_flight_.push_back(now_);
    }
    if (push) diag_buf_.push_back(in.diag.addr & 0x1FFF);
  }
  diag_ready_q_ = diag_buf_.size() < 2;

  bank_[0] = s.bank[0];
  bank_[1] = s.bank[1];
  prev_mode_ = in.mode;
  evt_q_ = s.out.evt;
  req_q_ = s.out.req;
  ++now_;
}

}  // namespace dk
