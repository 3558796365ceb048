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

struct CaseFile {
  std::string path;
  Channel channel;
  std::array<std::array<int, kThpTaps + 1>, kPairs> thp{};
  std::map<uint32_t, int64_t> coef;            // coefficient bus word address to stored word
  std::array<int, kPairs> delay{};             // symbols from partner symbol to decision
  std::array<double, kPairs> snr_clean{};      // reference slicer SNR, dB
  std::array<double, kPairs> snr_noisy{};

  bool load(const std::string& file, std::string& error);
};

}  // namespace tb

#endif
