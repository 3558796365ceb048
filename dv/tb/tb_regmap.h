// ============================================================================
// tb_regmap.h : register and bus map used by the testbench
// ============================================================================

#ifndef TB_REGMAP_H
#define TB_REGMAP_H

#include <cstdint>

namespace tb::reg {

// ============================================================================
// Global registers
// ============================================================================

constexpr uint16_t kId           = 0x000;
constexpr uint16_t kBuild        = 0x004;
constexpr uint16_t kStatus       = 0x008;
constexpr uint16_t kCtrl         = 0x00C;
constexpr uint16_t kCommit       = 0x010;
constexpr uint16_t kLoopStep     = 0x014;
constexpr uint16_t kTimStep      = 0x018;
constexpr uint16_t kLoopStepLive = 0x01C;
constexpr uint16_t kTimStepLive  = 0x020;
constexpr uint16_t kAgcTarget    = 0x024;
constexpr uint16_t kImpCfg       = 0x028;
constexpr uint16_t kTimLimit     = 0x02C;
constexpr uint16_t kMseTarget    = 0x030;
constexpr uint16_t kCoefAddr     = 0x040;
constexpr uint16_t kCoefWdata    = 0x044;
constexpr uint16_t kCoefRdata    = 0x048;
constexpr uint16_t kCoefCmd      = 0x04C;
constexpr uint16_t kIrqStatus    = 0x050;
constexpr uint16_t kIrqEnable    = 0x054;
constexpr uint16_t kUnderrunCnt  = 0x060;
constexpr uint16_t kLoadErrCnt   = 0x064;
constexpr uint16_t kTimSatCnt    = 0x068;

// ============================================================================
// Checkpoint and recovery registers
// ============================================================================

constexpr uint16_t kAdaptCtrl      = 0x034;
constexpr uint16_t kCkptStatus     = 0x08C;
constexpr uint16_t kCkptInject     = 0x090;
constexpr uint16_t kRecStatus      = 0x094;
constexpr uint16_t kRecCeil        = 0x098;
constexpr uint16_t kRecDiv         = 0x09C;
constexpr uint16_t kRecSat         = 0x0A0;
constexpr uint16_t kRecSnap        = 0x0A4;
constexpr uint16_t kRecVerify      = 0x0A8;
constexpr uint16_t kRecRetrain     = 0x0AC;
constexpr uint16_t kRecLimit       = 0x0B0;
constexpr uint16_t kEccCorrCnt     = 0x0B4;
constexpr uint16_t kEccUncorrCnt   = 0x0B8;
constexpr uint16_t kSnapDoneCnt    = 0x0BC;
constexpr uint16_t kSnapAbandonCnt = 0x0C0;
constexpr uint16_t kSnapPromoteCnt = 0x0C4;
constexpr uint16_t kRollbackCnt    = 0x0C8;
constexpr uint16_t kFastRetrainCnt = 0x0CC;
constexpr uint16_t kFullRetrainCnt = 0x0D0;
constexpr uint16_t kAckIgnoredCnt  = 0x0D4;

// ============================================================================
// Training start, export guard and restarts
// ============================================================================

constexpr uint16_t kSchedTrain   = 0x0D8;
constexpr uint16_t kGuardGain    = 0x0DC;
constexpr uint16_t kGuardCtrl    = 0x0E0;
constexpr uint16_t kGuardFailCnt = 0x0E4;
constexpr uint16_t kRestartCnt   = 0x0E8;
constexpr uint16_t kGuardStatus  = 0x0EC;

constexpr uint32_t kSchedTrainReset = 0x01002000;
constexpr uint32_t kGuardGainReset  = 0x05A00360;
constexpr uint32_t kGuardCtrlReset  = 0x08000307;

// SCHED_TRAIN: FFE_HOLD in strobes, TRAIN_LIMIT in units of 256 strobes
constexpr uint32_t sched_train(uint32_t ffe_hold, uint32_t train_limit) {
  return (ffe_hold & 0xFFFFu) | ((train_limit & 0xFFFFu) << 16);
}

// GUARD_GAIN: GAIN_MIN and GAIN_MAX in 1/128 level
constexpr uint32_t guard_gain(uint32_t gain_min, uint32_t gain_max) {
  return (gain_min & 0xFFFu) | ((gain_max & 0xFFFu) << 16);
}

// GUARD_CTRL fields
constexpr uint32_t kGuardGainEn = 1u << 0;
constexpr uint32_t kGuardMainEn = 1u << 1;
constexpr uint32_t kGuardB1En   = 1u << 2;
constexpr uint32_t guard_ctrl(uint32_t enables, uint32_t restart_limit, uint32_t b1_window) {
  return (enables & 7u) | ((restart_limit & 0xFu) << 8) | ((b1_window & 0x3FFFu) << 16);
}
constexpr uint32_t restart_limit(uint32_t guard_ctrl) { return (guard_ctrl >> 8) & 0xFu; }
constexpr uint32_t b1_window(uint32_t guard_ctrl) { return (guard_ctrl >> 16) & 0x3FFFu; }

// ============================================================================
// Pair registers
// ============================================================================

constexpr uint16_t pair_base(int p) { return static_cast<uint16_t>(0x100 + 0x40 * p); }

constexpr uint16_t kSatCond   = 0x00;
constexpr uint16_t kSatEcho   = 0x04;
constexpr uint16_t kSatNext   = 0x08;
constexpr uint16_t kSatFfe    = 0x0C;
constexpr uint16_t kClipCnt   = 0x10;
constexpr uint16_t kImpCnt    = 0x14;
constexpr uint16_t kAdcMiss   = 0x18;
constexpr uint16_t kAdcOff    = 0x1C;
constexpr uint16_t kTlossCnt  = 0x20;
constexpr uint16_t kMse       = 0x24;
constexpr uint16_t kSnrMargin = 0x28;
constexpr uint16_t kPhase     = 0x2C;
constexpr uint16_t kMseRef    = 0x34;
constexpr uint16_t kGuardGainMeas = 0x38;

// ============================================================================
// Control fields and interrupt bits
// ============================================================================

constexpr uint32_t kCtrlAgc = 1u << 0;
constexpr uint32_t kCtrlDc  = 1u << 1;
constexpr uint32_t kCtrlBlw = 1u << 2;
constexpr uint32_t kCtrlTim = 1u << 3;

constexpr uint32_t kCoefAutoInc = 1u << 31;

constexpr uint32_t kIrqAdcMissing     = 1u << 0;
constexpr uint32_t kIrqAdcOffstrobe   = 1u << 1;
constexpr uint32_t kIrqUnderrun       = 1u << 2;
constexpr uint32_t kIrqLoadError      = 1u << 3;
constexpr uint32_t kIrqThpIncomplete  = 1u << 4;
constexpr uint32_t kIrqRateRefused    = 1u << 5;
constexpr uint32_t kIrqTimingLoss     = 1u << 6;
constexpr uint32_t kIrqSaturation     = 1u << 7;
constexpr uint32_t kIrqExportDone     = 1u << 8;
constexpr uint32_t kIrqExportAbort    = 1u << 9;
constexpr uint32_t kIrqEccCorrected   = 1u << 10;
constexpr uint32_t kIrqEccUncorrected = 1u << 11;
constexpr uint32_t kIrqSnapPromoted   = 1u << 12;
constexpr uint32_t kIrqSnapAbandoned  = 1u << 13;
constexpr uint32_t kIrqRollback       = 1u << 14;
constexpr uint32_t kIrqFastRetrain    = 1u << 15;
constexpr uint32_t kIrqFullRetrain    = 1u << 16;
constexpr uint32_t kIrqAckIgnored     = 1u << 17;
constexpr uint32_t kIrqRestart        = 1u << 18;
constexpr uint32_t kIrqDiagDone       = 1u << 19;
constexpr uint32_t kIrqAll            = 0xFFFFF;

// ADAPT_CTRL training start and recovery enables
constexpr uint32_t kPresetEn = 1u << 4;
constexpr uint32_t kFfePc    = 1u << 5;
constexpr uint32_t kRecEn    = 1u << 9;

// SUPER_STATUS phase of the DFE-first stage
constexpr int kPhaseTdfe = 7;

// CKPT_STATUS fields
enum BankState { kBankEmpty = 0, kBankPending = 1, kBankValid = 2 };
constexpr int bank_state(uint32_t status, int bank) { return static_cast<int>((status >> (2 * bank)) & 3u); }
constexpr uint32_t kCkptSnapRunning     = 1u << 4;
constexpr uint32_t kCkptRollbackRunning = 1u << 5;

// REC_STATUS fields
enum RecState { kStateIdle = 0, kStateWatch, kStateRollback, kStateVerify, kStateFrReq, kStateReadapt, kStateFull };
constexpr int rec_state(uint32_t status) { return static_cast<int>(status & 7u); }
constexpr uint32_t kRecEpisode  = 1u << 3;
constexpr uint32_t kRecRefValid = 1u << 4;

// REC_CEIL fields, MSE_CEIL stored at most 4588
constexpr uint32_t kMseCeilMask  = 0x1FFF;
constexpr uint32_t kMseCeilMax   = 4588;
constexpr uint32_t kDivShiftMask = 0x70000;

// ============================================================================
// Coefficient bus word addresses
// ============================================================================

constexpr uint32_t echo_word(int p, int k)        { return 0x400u * p + k; }
constexpr uint32_t next_word(int p, int j, int k) { return 0x400u * p + 0x100 + 0x40 * j + k; }
constexpr uint32_t ffe_word(int p, int k)         { return 0x400u * p + 0x1C0 + k; }
constexpr uint32_t ffe_preset_word(int p, int k)  { return 0x400u * p + 0x1E0 + k; }
constexpr uint32_t thp_word(int p, int k)         { return 0x400u * p + 0x200 + k; }
constexpr uint32_t agc_word(int p)                { return 0x400u * p + 0x240; }
constexpr uint32_t dc_word(int p)                 { return 0x400u * p + 0x241; }
constexpr uint32_t blw_word(int p)                { return 0x400u * p + 0x242; }
constexpr uint32_t offset_word(int p)             { return 0x400u * p + 0x250; }
constexpr uint32_t dfe_tap_word(int p, int k)     { return 0x400u * p + 0x300 + k; }
constexpr uint32_t dfe_preset_word(int p, int k)  { return 0x400u * p + 0x340 + k; }
constexpr uint32_t kPhaseWord = 0x1000;
constexpr uint32_t kIntegWord = 0x1001;


// ============================================================================
// Cable diagnostics
// ============================================================================

constexpr uint16_t kDiagCtrl   = 0x0F0;
constexpr uint16_t kDiagStatus = 0x0F4;
constexpr uint16_t kDiagErrCnt = 0x0F8;

constexpr uint32_t kDiagStart    = 1u << 0;
constexpr uint32_t kDiagPolarity = 1u << 8;
constexpr uint32_t diag_pairs(uint32_t mask) { return (mask & 0xFu) << 4; }

constexpr uint32_t kDiagBusy    = 1u << 0;
constexpr uint32_t kDiagAborted = 1u << 8;
constexpr int diag_status_pair(uint32_t status) { return static_cast<int>((status >> 4) & 3u); }

// result block of pair p
constexpr uint16_t diag_result_base(int p) { return static_cast<uint16_t>(0x200 + 0x20 * p); }
constexpr uint16_t kDiagResult = 0x00;
constexpr uint16_t kDiagDist   = 0x04;
constexpr uint16_t kDiagPeak   = 0x08;
constexpr uint16_t kDiagHyb    = 0x0C;
constexpr uint16_t kDiagGa     = 0x10;

enum DiagClass { kClassNone = 0, kClassClear, kClassOpen, kClassShort, kClassHigh, kClassLow, kClassAborted };
constexpr int diag_class(uint32_t result) { return static_cast<int>(result & 7u); }
constexpr bool diag_cut(uint32_t result) { return (result >> 4) & 1u; }
constexpr bool diag_tail(uint32_t result) { return (result >> 5) & 1u; }
constexpr int diag_tap(uint32_t result) { return static_cast<int>((result >> 8) & 0xFFu); }
constexpr int diag_hyb_tap(uint32_t result) { return static_cast<int>((result >> 16) & 0xFFu); }

// rate set r (0 10G, 1 5G, 2 2.5G)
constexpr uint16_t diag_set_base(int r) { return static_cast<uint16_t>(0x300 + 0x40 * r); }
constexpr uint16_t kDiagWindow = 0x00;
constexpr uint16_t kDiagScale  = 0x08;
constexpr uint16_t kDiagTh0    = 0x10;

constexpr uint32_t diag_window(int hyb_first, int hyb_last, int skip, int cal) {
  return (static_cast<uint32_t>(hyb_first) & 0x3Fu) | ((static_cast<uint32_t>(hyb_last) & 0x3Fu) << 8) |
         ((static_cast<uint32_t>(skip) & 0xFFu) << 16) | ((static_cast<uint32_t>(cal) & 0xFFu) << 24);
}

struct DiagSetting {
  uint32_t window;
  uint32_t scale;
  uint32_t th[8];
};

// reset values of the rate sets, Interface Specification, section 16.3
inline DiagSetting diag_reset(int rate) {
  static const uint32_t kWindow[3] = {0x000F0E02, 0x00080D03, 0x00050B05};
  static const uint32_t kScale[2][3] = {{0x00050CBE, 0x0005197B, 0x000532F7}, {0x00050CBE, 0x0004197B, 0x000432F7}};
  static const uint16_t kTh[2][3][8][2] = {
      {{{2299, 15000}, {2341, 13815}, {1859, 11778}, {1498, 9522}, {867, 7384}, {1003, 5533}, {873, 4439}, {803, 4010}},
       {{2282, 12934}, {1886, 11070}, {1073, 8436}, {672, 5947}, {490, 4193}, {643, 3327}, {512, 2744}, {416, 2229}},
       {{1929, 11163}, {1026, 8126}, {569, 5158}, {351, 3328}, {181, 2365}, {298, 1716}, {230, 1249}, {183, 905}}},
      {{{2299, 15000}, {2341, 13815}, {1859, 11778}, {1498, 9522}, {867, 7384}, {1003, 5533}, {873, 4439}, {803, 4010}},
       {{2173, 13365}, {2282, 12816}, {2009, 11789}, {1546, 10525}, {1163, 9170}, {1073, 7829}, {819, 6567}, {762, 5775}},
       {{2048, 11852}, {1893, 10511}, {1096, 9039}, {946, 7444}, {748, 5912}, {569, 4558}, {423, 3478}, {391, 2955}}}};
  const int build = TB_AP_BUILD ? 1 : 0;
  DiagSetting s{};
  s.window = kWindow[rate];
  s.scale  = kScale[build][rate];
  for (int k = 0; k < 8; ++k) s.th[k] = (static_cast<uint32_t>(kTh[build][rate][k][1]) << 16) | kTh[build][rate][k][0];
  return s;
}

}  // namespace tb::reg

#endif
