// ============================================================================
// dk_model.h : cycle-level port model of dk_dsp
// ============================================================================

#ifndef DK_MODEL_H
#define DK_MODEL_H

#include <cstdint>
#include <memory>

namespace dk {

constexpr int kPairs = 4;
constexpr int kMaxLanes = 2;

// Input ports in one cycle, as driven before the rising edge
struct PortsIn {
  bool     rst_n = false;
  uint8_t  adc_valid = 0;                    // bit per pair
  int16_t  adc_data[kPairs][kMaxLanes] = {}; // 10-bit two's complement
  bool     tx_valid = false;
  uint8_t  tx_idx[kPairs][kMaxLanes] = {};
  bool     ld_valid = false;
  uint8_t  ld_pair = 0;
  uint8_t  ld_tap = 0;
  int16_t  ld_coef = 0;
  bool     ld_last = false;
  bool     ex_ready = false;
  uint8_t  rate = 0;
  uint8_t  mode = 0;
  bool     master = false;
  bool     fr_ack = false;
  bool     psel = false;
  bool     penable = false;
  bool     pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t  pstrb = 0;
  uint8_t  pprot = 0;
};

// Output ports in one cycle; they depend on state and rst_n only
struct PortsOut {
  bool     tx_ready = false;
  bool     ld_ready = false;
  bool     dac_valid = false;
  int16_t  dac_data[kPairs][kMaxLanes] = {};
  bool     rx_valid = false;
  int16_t  rx_soft[kPairs][kMaxLanes] = {};  // 12-bit two's complement
  uint8_t  rx_dec[kPairs][kMaxLanes] = {};
  uint16_t phase[kPairs] = {};
  bool     ex_valid = false;
  uint8_t  ex_pair = 0;
  uint8_t  ex_tap = 0;
  int16_t  ex_coef = 0;
  bool     ex_last = false;
  bool     fr_req = false;
  bool     full_retrain = false;
  bool     irq = false;
  uint32_t prdata = 0;
  bool     pready = false;
  bool     pslverr = false;
};

class Model {
 public:
  explicit Model(bool ap_build);
  ~Model();

  // outputs of the current cycle; rst_n low resets asynchronously
  PortsOut outputs(bool rst_n) const;

  // one rising edge with the inputs of the current cycle
  void clock(const PortsIn& in);

  // observation for reports, not compared with the design
  double mse(int pair) const;   // in level squared
  int    guard_gain(int pair) const;   // gain_o
  bool   guard_main_tap(int pair) const;   // main_tap_o

 private:
  struct State;
  std::unique_ptr<State> state_;
};

}  // namespace dk

#endif
