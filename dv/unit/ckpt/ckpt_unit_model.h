// ============================================================================
// ckpt_unit_model.h : cycle model of the dk_ckpt ports
// ============================================================================

#ifndef CKPT_UNIT_MODEL_H
#define CKPT_UNIT_MODEL_H

#include <cstdint>
#include <deque>
#include <vector>

#include "ckpt_bits.h"

namespace dk {

// ============================================================================
// Constants
// ============================================================================

constexpr int kCkptHolders   = 22;
constexpr int kCkptDepth     = 2048;
constexpr int kCkptCodeWidth = 39;

// ============================================================================
// SECDED code
// ============================================================================

enum class Secded { kClean, kCorrected, kUncorrectable };

struct SecdedResult {
  Secded   outcome = Secded::kClean;
  uint32_t data = 0;
};

int      secded_position(int bit);        // q(i)
uint64_t secded_encode(uint32_t data);
SecdedResult secded_decode(uint64_t word);

// ============================================================================
// Snapshot word list
// ============================================================================

int      ckpt_words(bool ap_build);
uint16_t ckpt_word_addr(bool ap_build, int word);

// ============================================================================
// Ports of one cycle
// ============================================================================

struct CbusReq {
  bool     valid = false;
  bool     write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
};

struct CbusRsp {
  bool     hit = false;
  uint32_t rdata = 0;
};

// diagnostic read request and answer
struct CbusRdReq {
  bool     valid = false;
  uint16_t addr = 0;
};

struct CbusRdRsp {
  bool     valid = false;
  uint32_t rdata = 0;
};

struct CkptInject {
  bool en = false;
  bool double_bit = false;
  int  bit_a = 0;
  int  bit_b = 0;
  int  index = 0;
};

struct CkptIn {
  bool       rst_n = false;
  bool       strobe = false;
  bool       flush = false;
  int        rate = 0;
  int        mode = 0;
  CbusReq    apb;
  CbusRsp    rsp[kCkptHolders];
  uint8_t    cmd = 0;
  CkptInject inject;
  CbusRdReq  diag;
  bool       diag_flush = false;
};

// The bus request and the events leave from registers: req is the grant of
// the cycle before and evt the events raised in the cycle before.
struct CkptOut {
  CbusReq req;
  uint8_t evt = 0;
  int     bank[2] = {kBankEmpty, kBankEmpty};
  bool    snap_busy = false;
  bool    rb_busy = false;
  bool      diag_ready = false;
  CbusRdRsp diag_rsp;
};

// ============================================================================
// Unit model
// ============================================================================

class CkptUnit {
 public:
  explicit CkptUnit(bool ap_build);

  void    reset();
  CkptOut outputs(const CkptIn& in) const;
  CbusReq grant(const CkptIn& in) const { return evaluate(in).out.req; }
  uint8_t raised(const CkptIn& in) const { return evaluate(in).out.evt; }
  void    clock(const CkptIn& in);

  int64_t now() const { return now_; }
  int     words() const { return words_; }
  bool    snap_busy() const { return snap_run_; }
  bool    rb_busy() const { return rb_run_; }
  int     bank(int index) const { return bank_[index]; }
  int     snap_bank() const { return snap_bank_; }
  int     rb_bank() const { return rb_bank_; }
  int     snap_issued() const { return snap_next_; }
  int     rb_issued() const { return rb_next_; }
  bool    snap_completes_now() const;    // this cycle is the completion cycle
  bool    rb_done_now() const { return rb_run_ && rb_done_at_ == now_; }
  bool    diag_granted(const CkptIn& in) const { return evaluate(in).diag_read; }
  int     diag_buffered() const { return int(diag_buf_.size()); }
  uint64_t ram(int bank, int word) const { return ram_[bank][word]; }

 private:
  struct Flight {
    int      word;
    int64_t  issued;
    uint64_t code;
  };

  struct Step {
    CkptOut out;
    int     bank[2] = {kBankEmpty, kBankEmpty};   // states at the end of the cycle
    bool    snap_abandon = false;
    bool    snap_read = false;
    bool    snap_done = false;
    bool    snap_begin = false;
    int     snap_begin_bank = 0;
    bool    rb_write = false;
    bool    rb_fail = false;
    bool    rb_end = false;
    bool    rb_begin = false;
    int     rb_begin_bank = 0;
    bool    rb_empty = false;
    bool    diag_read = false;
  };

  Step evaluate(const CkptIn& in) const;
  static CbusRsp combine(const CkptIn& in);
  static uint64_t inject(uint64_t code, const CkptInject& inject, int word);
  static int find(const int bank[2], int state);

  bool ap_;
  int  words_;

  int64_t now_ = 0;
  int     bank_[2] = {kBankEmpty, kBankEmpty};
  int     prev_mode_ = 0;                  // ctrl_i.mode of the previous cycle
  uint8_t evt_q_ = 0;
  CbusReq req_q_;

  bool               snap_run_ = false;
  int                snap_bank_ = 0;
  int                snap_next_ = 0;
  std::deque<Flight> snap_flight_;

  bool    rb_run_ = false;
  int     rb_bank_ = 0;
  int     rb_next_ = 0;
  int64_t rb_start_ = 0;
  int64_t rb_done_at_ = -1;
  bool    rb_empty_due_ = false;

  // diagnostic buffer, grant cycles of the reads in flight and the answer register
  std::deque<uint16_t> diag_buf_;
  bool                 diag_ready_q_ = false;
  std::deque<int64_t>  diag_flight_;
  CbusRdRsp            diag_rsp_q_;

  std::vector<uint64_t> ram_[2];
};

}  // namespace dk

#endif
