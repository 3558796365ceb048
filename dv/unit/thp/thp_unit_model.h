// ============================================================================
// thp_unit_model.h : cycle model of the dk_thp ports
// ============================================================================

#ifndef THP_UNIT_MODEL_H
#define THP_UNIT_MODEL_H

#include <cstdint>
#include <deque>
#include <memory>

#include "thp_model.h"

namespace dk {

constexpr int kModeOff   = 0;
constexpr int kModeQuiet = 1;
constexpr int kModeTrain = 2;
constexpr int kModeData  = 3;

constexpr int kEvtIncomplete = 1;
constexpr int kEvtLoadError  = 2;
constexpr int kEvtUnderrun   = 4;

// Unit inputs of one cycle, ctrl_i included
struct ThpIn {
  bool     rst_n = false;
  bool     strobe = false;
  bool     flush = false;
  int      rate = 0;
  int      mode = 0;          // ctrl_i.mode, current mode
  int      mode_i = 0;        // raw mode port, sampled at the strobe
  bool     tx_valid = false;
  uint8_t  idx[4][2] = {};
  bool     ld_valid = false;
  int      ld_pair = 0;
  int      ld_tap = 0;
  int16_t  ld_coef = 0;
  bool     ld_last = false;
  bool     cb_valid = false;
  bool     cb_write = false;
  uint16_t cb_addr = 0;
  uint32_t cb_wdata = 0;
};

struct ThpOut {
  bool     tx_ready = false;
  bool     ld_ready = false;
  bool     dac_valid = false;
  int16_t  dac[4][2] = {};
  bool     hist_valid = false;
  int16_t  hist[4][2] = {};
  uint8_t  set_ready = 0;      // sets ready in the previous cycle
  bool     full_retrain = false;
  uint8_t  evt = 0;
  bool     rsp_hit = false;
  uint32_t rsp_rdata = 0;
  bool     rsp_read = false;    // rdata is defined (read hit)
};

struct ThpTapTable {
  int16_t taps[4][48];
};

// One transmit vector as it leaves the unit
struct ThpVector {
  int64_t  strobe_cycle = 0;
  int      mode = 0;
  bool     restart = false;     // precoder state was zero before this vector
  int      level[4][2] = {};
  int16_t  code[4][2] = {};
  std::shared_ptr<const ThpTapTable> live;      // live taps on restart
};

class ThpUnit {
 public:
  explicit ThpUnit(bool ap_build);

  void reset();
  ThpOut outputs(const ThpIn& in) const;
  void clock(const ThpIn& in);

  // cycle index since the last reset release
  int64_t now() const { return now_; }

  // vectors whose DAC output is in the current cycle
  const ThpVector* dac_vector() const { return dac_vec_.get(); }

  // state inspection for stimulus planning
  bool complete(int pair) const;
  uint8_t set_ready_mask(const ThpIn& in) const;
  const ThpPrecoder& precoder(int pair) const { return prec_[pair]; }
  const ThpSet& live(int pair) const { return live_[pair]; }

  // fold-corner coverage of DATA symbols, per lane
  struct Coverage {
    int64_t r_low = 0, r_high = 0, tie = 0, w_max = 0, w_min = 0;
  };
  const Coverage& coverage(int lane) const { return cov_[lane]; }

  static bool owns(uint16_t addr);
  static int dac_delay(int rate) { return rate == 2 ? 8 : 4; }

 private:
  uint8_t touched(const ThpIn& in) const;
  bool settled(int pair) const { return complete(pair) && since_[pair] >= 64; }

  struct Pending {
    int64_t due;
    bool    dac;
    std::shared_ptr<ThpVector> vec;
  };

  int     lanes_;
  int64_t now_ = 0;

  int16_t shadow_[4][49];
  bool    valid_[4][49];
  int     since_[4];
  bool    new_set_ = true;

  ThpSet      live_[4];
  int16_t     live_taps_[4][48];
  ThpPrecoder prec_[4];
  bool        restart_ = true;

  std::deque<Pending> pending_;

  // bus stage: request of the previous cycle
  bool     stage_valid_ = false;
  bool     stage_write_ = false;
  uint16_t stage_addr_ = 0;
  uint32_t stage_wdata_ = 0;

  // output registers
  ThpOut out_;
  std::shared_ptr<ThpVector> dac_vec_;

  Coverage cov_[2];
};

}  // namespace dk

#endif
