// ============================================================================
// tb_super.h : supervisor and export registers, scenario helpers
// ============================================================================

#ifndef TB_SUPER_H
#define TB_SUPER_H

#include <array>
#include <cstdint>

#include "tb_tests.h"

namespace tb {

// ============================================================================
// Registers of the schedule and the export
// ============================================================================

namespace sreg {

constexpr uint16_t kAdaptCtrl    = 0x034;
constexpr uint16_t kCancStep     = 0x038;
constexpr uint16_t kFfeStep      = 0x03C;
constexpr uint16_t kCancStepLive = 0x058;
constexpr uint16_t kFfeStepLive  = 0x05C;
constexpr uint16_t kSchedHold    = 0x070;
constexpr uint16_t kSchedSettle  = 0x074;
constexpr uint16_t kFfeInit      = 0x078;
constexpr uint16_t kExportMse    = 0x07C;
constexpr uint16_t kExportDwell  = 0x080;
constexpr uint16_t kSuperStatus  = 0x084;
constexpr uint16_t kExportLimCnt = 0x088;
constexpr uint16_t kSatDfe       = 0x30;   // pair register

constexpr uint32_t kEchoEn  = 1u << 0;
constexpr uint32_t kNextEn  = 1u << 1;
constexpr uint32_t kFfeEn   = 1u << 2;
constexpr uint32_t kDfeEn   = 1u << 3;
constexpr uint32_t kSchedEn = 1u << 8;

constexpr uint32_t kIrqExportDone  = 1u << 8;
constexpr uint32_t kIrqExportAbort = 1u << 9;

constexpr uint32_t kActive  = 1u << 16;
constexpr uint32_t kDone    = 1u << 17;
constexpr uint32_t kAborted = 1u << 18;
constexpr uint32_t kLimited = 1u << 19;

constexpr uint32_t dfe_word(int p, int k) { return 0x400u * p + 0x300 + k; }

}  // namespace sreg

enum Phase { kPhOff = 0, kPhHold, kPhQset, kPhQcan, kPhTset, kPhTadp, kPhDtrk };

inline int status_phase(uint32_t status) { return static_cast<int>(status & 7u); }
inline int status_anneal(uint32_t status) { return static_cast<int>((status >> 8) & 0x1Fu); }

// ============================================================================
// Helpers
// ============================================================================

using TapSet = std::array<std::array<int, kThpTaps + 1>, kPairs>;

// short channel with echo, NEXT and a two-tap cable, PAM2 partner
void super_channel(Bench& b);

// fastest rate of the build: one strobe per clock
int single_clock_rate();

// polls SUPER_STATUS until the phase shows, fails after limit cycles
uint32_t wait_phase(Bench& b, int phase, uint64_t limit);

// DFE filter bits over the bus, random guard bits below them
void write_dfe_taps(Bench& b, const TapSet& taps);

// exported value of a filter value: tap 1 limited to [-16383, 16383]
int export_value(int tap, int value);

// registers for a quick export once DFE_EN is set in TADP
void export_setup(Bench& b, int dfe_shift, uint32_t dwell);

}  // namespace tb

#endif
