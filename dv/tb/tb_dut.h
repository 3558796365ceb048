// ============================================================================
// tb_dut.h : pin access to the verilated dk_dsp
// ============================================================================

#ifndef TB_DUT_H
#define TB_DUT_H

#include <cstdint>
#include <memory>

#include "dk_model.h"
#include "verilated.h"
#ifndef TB_MODEL_DUT
#include "Vdk_dsp.h"
#endif

#ifndef TB_AP_BUILD
#define TB_AP_BUILD 0
#endif

namespace tb {

constexpr bool kApBuild = TB_AP_BUILD != 0;
constexpr int  kLanes   = kApBuild ? 1 : 2;

// ============================================================================
// Packed vector helpers
// ============================================================================

template <typename T>
inline void put_bits(T& word, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  uint64_t w = static_cast<uint64_t>(word);
  w &= ~(mask << lsb);
  w |= (value & mask) << lsb;
  word = static_cast<T>(w);
}

template <typename T>
inline uint64_t get_bits(const T& word, int lsb, int width) {
  const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(word) >> lsb) & mask;
}

#ifndef TB_MODEL_DUT
template <std::size_t N>
inline void put_bits(VlWide<N>& word, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t m = 1u << (bit % 32);
    if ((value >> i) & 1) word[bit / 32] |= m;
    else word[bit / 32] &= ~m;
  }
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    if ((word[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
  }
  return value;
}

#endif

inline int sign_extend(uint64_t value, int width) {
  const int64_t v = static_cast<int64_t>(value << (64 - width)) >> (64 - width);
  return static_cast<int>(v);
}

// ============================================================================
// Model standing in for the design
// ============================================================================

#ifdef TB_MODEL_DUT

// Bench self-test: a second copy of the model takes the design's place, so
// every test's own expectations are checked against the model without RTL.
class Dut {
 public:
  explicit Dut(VerilatedContext*) : model_(kApBuild) {}

  void set_clock(bool level) {
    if (level && !clock_) model_.clock(in_);
    clock_ = level;
  }
  void eval() {}
  void drive_reset(bool rst_n) { in_.rst_n = rst_n; }
  void drive(const dk::PortsIn& in) { in_ = in; }
  dk::PortsOut sample() const { return model_.outputs(in_.rst_n); }

 private:
  dk::Model    model_;
  dk::PortsIn  in_;
  bool         clock_ = false;
};

#else

// ============================================================================
// Verilated top
// ============================================================================

class Dut {
 public:
  explicit Dut(VerilatedContext* context) : top_(new Vdk_dsp(context, "dut")) {}
  ~Dut() { top_->final(); }

  void set_clock(bool level) { top_->clk_i = level; }
  void eval() { top_->eval(); }

  void drive_reset(bool rst_n) { top_->rst_ni = rst_n; }

  void drive(const dk::PortsIn& in) {
    top_->rst_ni      = in.rst_n;
    top_->adc_valid_i = in.adc_valid & 0xF;
    top_->tx_valid_i  = in.tx_valid;
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < kLanes; ++l) {
        const int slot = p * kLanes + l;
        put_bits(top_->adc_data_i, slot * 10, 10, static_cast<uint16_t>(in.adc_data[p][l]));
        put_bits(top_->tx_idx_i, slot * 4, 4, in.tx_idx[p][l]);
      }
    }
    top_->ld_valid_i = in.ld_valid;
    top_->ld_pair_i  = in.ld_pair & 0x3;
    top_->ld_tap_i   = in.ld_tap & 0x3F;
    top_->ld_coef_i  = static_cast<uint16_t>(in.ld_coef);
    top_->ld_last_i  = in.ld_last;
    top_->ex_ready_i = in.ex_ready;
    top_->rate_i     = in.rate & 0x3;
    top_->mode_i     = in.mode & 0x3;
    top_->master_i   = in.master;
    top_->fr_ack_i   = in.fr_ack;
    top_->psel_i     = in.psel;
    top_->penable_i  = in.penable;
    top_->pwrite_i   = in.pwrite;
    top_->paddr_i    = in.paddr & 0xFFF;
    top_->pwdata_i   = in.pwdata;
    top_->pstrb_i    = in.pstrb & 0xF;
    top_->pprot_i    = in.pprot & 0x7;
  }

  dk::PortsOut sample() const {
    dk::PortsOut out;
    out.tx_ready  = top_->tx_ready_o;
    out.ld_ready  = top_->ld_ready_o;
    out.dac_valid = top_->dac_valid_o;
    out.rx_valid  = top_->rx_valid_o;
    for (int p = 0; p < dk::kPairs; ++p) {
      for (int l = 0; l < kLanes; ++l) {
        const int slot = p * kLanes + l;
        out.dac_data[p][l] = static_cast<int16_t>(sign_extend(get_bits(top_->dac_data_o, slot * 10, 10), 10));
        out.rx_soft[p][l]  = static_cast<int16_t>(sign_extend(get_bits(top_->rx_soft_o, slot * 12, 12), 12));
        out.rx_dec[p][l]   = static_cast<uint8_t>(get_bits(top_->rx_dec_o, slot * 4, 4));
      }
      out.phase[p] = static_cast<uint16_t>(get_bits(top_->phase_o, p * 10, 10));
    }
    out.ex_valid     = top_->ex_valid_o;
    out.ex_pair      = top_->ex_pair_o;
    out.ex_tap       = top_->ex_tap_o;
    out.ex_coef      = static_cast<int16_t>(top_->ex_coef_o);
    out.ex_last      = top_->ex_last_o;
    out.fr_req       = top_->fr_req_o;
    out.full_retrain = top_->full_retrain_o;
    out.irq          = top_->irq_o;
    out.prdata       = top_->prdata_o;
    out.pready       = top_->pready_o;
    out.pslverr      = top_->pslverr_o;
    return out;
  }

 private:
  std::unique_ptr<Vdk_dsp> top_;
};

#endif

}  // namespace tb

#endif
