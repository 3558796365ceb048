// ============================================================================
// tb_case.h : channel case file reader
// ============================================================================

#ifndef TB_CASE_H
#define TB_CASE_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "tb_afe.h"
#include "tb_thp.h"

namespace tb {

// A cable fault of a generated case, at its true position along the pair
struct CaseFault {
  int pair = 0;
  std::string label;                           // open, short, high or low
  double metres = 0.0;
  double round_trip = 0.0;                     // symbols
  double ohms = 0.0;                           // sections only
  double length = 0.0;
};

struct CaseFile {
  std::string path;
  Channel channel;
  std::array<std::array<int, kThpTaps + 1>, kPairs> thp{};
  std::map<uint32_t, int64_t> coef;            // coefficient bus word address to stored word
  std::array<int, kPairs> delay{};             // symbols from partner symbol to decision
  std::array<double, kPairs> snr_clean{};      // reference slicer SNR, dB
  std::array<double, kPairs> snr_noisy{};
  std::vector<CaseFault> faults;

  bool load(const std::string& file, std::string& error);
};

// ============================================================================
// Reference of the adaptive receiver
// ============================================================================

struct AdaptSettings {
  uint32_t canc_step = 0;
  uint32_t ffe_step = 0;
  uint32_t sched_hold = 0;
  uint32_t sched_settle = 0;
  uint32_t ffe_init = 0;
  uint32_t export_mse = 0;
  uint32_t export_dwell = 0;
};

struct AdaptCaseRef {
  int length = 0;
  std::string rate;
  bool ap = false;
  bool noisy = false;
  int64_t quiet = 0;                           // vectors per mode
  int64_t train = 0;
  int64_t data = 0;
  std::array<double, kPairs> snr{};            // steady-state slicer SNR, dB
  std::array<double, kPairs> residual{};       // echo over echo and NEXT residual, dB
  int64_t export_vector = -1;                  // TRAIN vectors before the export
  std::vector<double> extra;                   // the fields after the residual, by file
};

class Bench;

struct AdaptRef {
  AdaptSettings settings;
  std::vector<AdaptCaseRef> cases;
  std::vector<std::pair<int, std::array<double, kPairs>>> phase_table;  // 30 m 10G clean, by phase code
  uint32_t tim_step = 0;                       // TIM_STEP of a closed-loop reference, 0 for none

  bool load(const std::string& file, std::string& error);
  const AdaptCaseRef& find(Bench& b, int length, const std::string& rate, bool ap, bool noisy) const;
};

}  // namespace tb

#endif
