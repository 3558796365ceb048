// ============================================================================
// tb_tests_header.cpp : register header against the block
// ============================================================================

#include <cstdio>

#include "dk_regs.h"
#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

static std::string hex_of(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%X", value);
  return text;
}

bool spec_cbus_mapped(uint32_t addr);

struct HeaderEntry {
  const char* name;
  uint32_t header;
  uint32_t spec;
};

#define HDR(name, spec) {#name, static_cast<uint32_t>(name), static_cast<uint32_t>(spec)}

// ============================================================================
// Checkpoint and recovery entries
// ============================================================================

static int recovery_mismatches() {
  const HeaderEntry entries[] = {
      HDR(DK_REG_ADAPT_CTRL, reg::kAdaptCtrl),              HDR(DK_REG_CKPT_STATUS, reg::kCkptStatus),
      HDR(DK_REG_CKPT_INJECT, reg::kCkptInject),            HDR(DK_REG_REC_STATUS, reg::kRecStatus),
      HDR(DK_REG_REC_CEIL, reg::kRecCeil),                  HDR(DK_REG_REC_DIV, reg::kRecDiv),
      HDR(DK_REG_REC_SAT, reg::kRecSat),                    HDR(DK_REG_REC_SNAP, reg::kRecSnap),
      HDR(DK_REG_REC_VERIFY, reg::kRecVerify),              HDR(DK_REG_REC_RETRAIN, reg::kRecRetrain),
      HDR(DK_REG_REC_LIMIT, reg::kRecLimit),                HDR(DK_REG_ECC_CORR_CNT, reg::kEccCorrCnt),
      HDR(DK_REG_ECC_UNCORR_CNT, reg::kEccUncorrCnt),       HDR(DK_REG_SNAP_DONE_CNT, reg::kSnapDoneCnt),
      HDR(DK_REG_SNAP_ABANDON_CNT, reg::kSnapAbandonCnt),   HDR(DK_REG_SNAP_PROMOTE_CNT, reg::kSnapPromoteCnt),
      HDR(DK_REG_ROLLBACK_CNT, reg::kRollbackCnt),          HDR(DK_REG_FAST_RETRAIN_CNT, reg::kFastRetrainCnt),
      HDR(DK_REG_FULL_RETRAIN_CNT, reg::kFullRetrainCnt),   HDR(DK_REG_ACK_IGNORED_CNT, reg::kAckIgnoredCnt),
      HDR(DK_PAIR_MSE_REF, reg::kMseRef),                   HDR(DK_PAIR_SAT_DFE, 0x30),
      HDR(DK_PAIR_GUARD_GAIN_MEAS, reg::kGuardGainMeas),    HDR(DK_REG_GUARD_STATUS, reg::kGuardStatus),
      HDR(DK_RST_PAIR_GUARD_GAIN_MEAS, 0),                  HDR(DK_RST_GUARD_STATUS, 0),
      HDR(DK_GUARD_STATUS_GAIN_FAIL_MASK, 0x0000000F),      HDR(DK_GUARD_STATUS_MAIN_FAIL_MASK, 0x000000F0),
      HDR(DK_GUARD_STATUS_B1_FAIL_MASK, 0x00000F00),        HDR(DK_GUARD_STATUS_RESTARTS_MASK, 0x000F0000),
      HDR(DK_RST_ADAPT_CTRL, 0),                            HDR(DK_RST_CKPT_STATUS, 0),
      HDR(DK_RST_CKPT_INJECT, 0),                           HDR(DK_RST_REC_STATUS, 0),
      HDR(DK_RST_REC_CEIL, 0x000011EC),                     HDR(DK_RST_REC_DIV, 0x20000100),
      HDR(DK_RST_REC_SAT, 0x00400400),                      HDR(DK_RST_REC_SNAP, 0x10000400),
      HDR(DK_RST_REC_VERIFY, 0x40000800),                   HDR(DK_RST_REC_RETRAIN, 0x40001000),
      HDR(DK_RST_REC_LIMIT, 0x00802000),                    HDR(DK_RST_PAIR_MSE_REF, 0),
      HDR(DK_ADAPT_CTRL_REC_EN, reg::kRecEn),               HDR(DK_ADAPT_CTRL_MASK, 0x33F),
      HDR(DK_IRQ_EXPORT_DONE, reg::kIrqExportDone),         HDR(DK_IRQ_EXPORT_ABORT, reg::kIrqExportAbort),
      HDR(DK_IRQ_ECC_CORRECTED, reg::kIrqEccCorrected),     HDR(DK_IRQ_ECC_UNCORRECTED, reg::kIrqEccUncorrected),
      HDR(DK_IRQ_SNAP_PROMOTED, reg::kIrqSnapPromoted),     HDR(DK_IRQ_SNAP_ABANDONED, reg::kIrqSnapAbandoned),
      HDR(DK_IRQ_ROLLBACK, reg::kIrqRollback),              HDR(DK_IRQ_FAST_RETRAIN, reg::kIrqFastRetrain),
      HDR(DK_IRQ_FULL_RETRAIN, reg::kIrqFullRetrain),       HDR(DK_IRQ_ACK_IGNORED, reg::kIrqAckIgnored),
      HDR(DK_CKPT_STATUS_BANK0_MASK, 0x03),                 HDR(DK_CKPT_STATUS_BANK1_MASK, 0x0C),
      HDR(DK_CKPT_STATUS_SNAP_BUSY, reg::kCkptSnapRunning), HDR(DK_CKPT_STATUS_RB_BUSY, reg::kCkptRollbackRunning),
      HDR(DK_BANK_EMPTY, reg::kBankEmpty),                  HDR(DK_BANK_PENDING, reg::kBankPending),
      HDR(DK_BANK_VALID, reg::kBankValid),                  HDR(DK_CKPT_INJECT_EN, 0x1),
      HDR(DK_CKPT_INJECT_DOUBLE, 0x2),                      HDR(DK_CKPT_INJECT_BIT_A_MASK, 0xFC),
      HDR(DK_CKPT_INJECT_BIT_B_MASK, 0x3F00),               HDR(DK_CKPT_INJECT_INDEX_MASK, 0x07FF0000),
      HDR(DK_REC_STATUS_STATE_MASK, 0x7),                   HDR(DK_REC_STATUS_EPISODE, reg::kRecEpisode),
      HDR(DK_REC_STATUS_REF_VALID, reg::kRecRefValid),      HDR(DK_REC_IDLE, reg::kStateIdle),
      HDR(DK_REC_WATCH, reg::kStateWatch),                  HDR(DK_REC_ROLLBACK, reg::kStateRollback),
      HDR(DK_REC_VERIFY, reg::kStateVerify),                HDR(DK_REC_FR_REQ, reg::kStateFrReq),
      HDR(DK_REC_READAPT, reg::kStateReadapt),              HDR(DK_REC_FULL, reg::kStateFull),
      HDR(DK_REC_CEIL_MSE_CEIL_MASK, reg::kMseCeilMask),    HDR(DK_REC_CEIL_DIV_SHIFT_MASK, reg::kDivShiftMask),
      HDR(DK_MSE_CEIL_MAX, reg::kMseCeilMax),               HDR(DK_REC_DIV_COUNT_MASK, 0xFFFF),
      HDR(DK_REC_DIV_REF_SETTLE_MASK, 0xFFFF0000),          HDR(DK_REC_SAT_WINDOW_MASK, 0xFFFF),
      HDR(DK_REC_SAT_LIMIT_MASK, 0xFFFF0000),               HDR(DK_REC_SNAP_INTERVAL_MASK, 0xFFFF),
      HDR(DK_REC_SNAP_PROBATION_MASK, 0xFFFF0000),          HDR(DK_REC_VERIFY_VERIFY_MASK, 0xFFFF),
      HDR(DK_REC_VERIFY_SETTLE_MASK, 0xFFFF0000),           HDR(DK_REC_RETRAIN_ACK_TIMEOUT_MASK, 0xFFFF),
      HDR(DK_REC_RETRAIN_READAPT_MASK, 0xFFFF0000),         HDR(DK_REC_LIMIT_FLAG_MASK, 0xFFFF),
      HDR(DK_REC_LIMIT_EPISODE_MASK, 0xFF0000),             HDR(DK_REC_LIMIT_MASK, 0xFFFFFF),
      HDR(DK_REC_CEIL_MASK, 0x71FFF),                       HDR(DK_CKPT_INJECT_MASK, 0x07FF3FFF),
      HDR(DK_REC_EPISODE_UNIT, 256),                        HDR(DK_CKPT_WORDS_FULL, 4 * (256 + 3 * 64 + 28) + 1),
      HDR(DK_CKPT_WORDS_AP, 4 * (128 + 3 * 32 + 28) + 1),   HDR(DK_CKPT_CODE_BITS, 39),
  };
  int mismatches = 0;
  for (const HeaderEntry& e : entries)
    if (e.header != e.spec) {
      std::printf("NOTE header_check: %s is 0x%X, the specification gives 0x%X\n", e.name, e.header, e.spec);
      ++mismatches;
    }

  // every field shift is the lowest set bit of its mask
  const HeaderEntry shifts[] = {
      {"DK_CKPT_STATUS_BANK0", DK_CKPT_STATUS_BANK0_SHIFT, DK_CKPT_STATUS_BANK0_MASK},
      {"DK_CKPT_STATUS_BANK1", DK_CKPT_STATUS_BANK1_SHIFT, DK_CKPT_STATUS_BANK1_MASK},
      {"DK_CKPT_INJECT_BIT_A", DK_CKPT_INJECT_BIT_A_SHIFT, DK_CKPT_INJECT_BIT_A_MASK},
      {"DK_CKPT_INJECT_BIT_B", DK_CKPT_INJECT_BIT_B_SHIFT, DK_CKPT_INJECT_BIT_B_MASK},
      {"DK_CKPT_INJECT_INDEX", DK_CKPT_INJECT_INDEX_SHIFT, DK_CKPT_INJECT_INDEX_MASK},
      {"DK_REC_STATUS_STATE", DK_REC_STATUS_STATE_SHIFT, DK_REC_STATUS_STATE_MASK},
      {"DK_REC_CEIL_MSE_CEIL", DK_REC_CEIL_MSE_CEIL_SHIFT, DK_REC_CEIL_MSE_CEIL_MASK},
      {"DK_REC_CEIL_DIV_SHIFT", DK_REC_CEIL_DIV_SHIFT_SHIFT, DK_REC_CEIL_DIV_SHIFT_MASK},
      {"DK_REC_DIV_COUNT", DK_REC_DIV_COUNT_SHIFT, DK_REC_DIV_COUNT_MASK},
      {"DK_REC_DIV_REF_SETTLE", DK_REC_DIV_REF_SETTLE_SHIFT, DK_REC_DIV_REF_SETTLE_MASK},
      {"DK_REC_SAT_WINDOW", DK_REC_SAT_WINDOW_SHIFT, DK_REC_SAT_WINDOW_MASK},
      {"DK_REC_SAT_LIMIT", DK_REC_SAT_LIMIT_SHIFT, DK_REC_SAT_LIMIT_MASK},
      {"DK_REC_SNAP_INTERVAL", DK_REC_SNAP_INTERVAL_SHIFT, DK_REC_SNAP_INTERVAL_MASK},
      {"DK_REC_SNAP_PROBATION", DK_REC_SNAP_PROBATION_SHIFT, DK_REC_SNAP_PROBATION_MASK},
      {"DK_REC_VERIFY_VERIFY", DK_REC_VERIFY_VERIFY_SHIFT, DK_REC_VERIFY_VERIFY_MASK},
      {"DK_REC_VERIFY_SETTLE", DK_REC_VERIFY_SETTLE_SHIFT, DK_REC_VERIFY_SETTLE_MASK},
      {"DK_REC_RETRAIN_ACK_TIMEOUT", DK_REC_RETRAIN_ACK_TIMEOUT_SHIFT, DK_REC_RETRAIN_ACK_TIMEOUT_MASK},
      {"DK_REC_RETRAIN_READAPT", DK_REC_RETRAIN_READAPT_SHIFT, DK_REC_RETRAIN_READAPT_MASK},
      {"DK_REC_LIMIT_FLAG", DK_REC_LIMIT_FLAG_SHIFT, DK_REC_LIMIT_FLAG_MASK},
      {"DK_REC_LIMIT_EPISODE", DK_REC_LIMIT_EPISODE_SHIFT, DK_REC_LIMIT_EPISODE_MASK},
  };
  for (const HeaderEntry& e : shifts)
    if (e.spec == 0 || static_cast<uint32_t>(__builtin_ctz(e.spec)) != e.header) {
      std::printf("NOTE header_check: %s shift %u and mask 0x%X disagree\n", e.name, e.header, e.spec);
      ++mismatches;
    }
  return mismatches;
}

TB_TEST(header_check) {
  // offsets, codes and masks against the Interface Specification, section 9
  const HeaderEntry entries[] = {
      HDR(DK_REG_ID, reg::kId),                       HDR(DK_REG_BUILD, reg::kBuild),
      HDR(DK_REG_STATUS, reg::kStatus),               HDR(DK_REG_CTRL, reg::kCtrl),
      HDR(DK_REG_COMMIT, reg::kCommit),               HDR(DK_REG_LOOP_STEP, reg::kLoopStep),
      HDR(DK_REG_TIM_STEP, reg::kTimStep),            HDR(DK_REG_LOOP_STEP_LIVE, reg::kLoopStepLive),
      HDR(DK_REG_TIM_STEP_LIVE, reg::kTimStepLive),   HDR(DK_REG_AGC_TARGET, reg::kAgcTarget),
      HDR(DK_REG_IMP_CFG, reg::kImpCfg),              HDR(DK_REG_TIM_LIMIT, reg::kTimLimit),
      HDR(DK_REG_MSE_TARGET, reg::kMseTarget),        HDR(DK_REG_COEF_ADDR, reg::kCoefAddr),
      HDR(DK_REG_COEF_WDATA, reg::kCoefWdata),        HDR(DK_REG_COEF_RDATA, reg::kCoefRdata),
      HDR(DK_REG_COEF_CMD, reg::kCoefCmd),            HDR(DK_REG_IRQ_STATUS, reg::kIrqStatus),
      HDR(DK_REG_IRQ_ENABLE, reg::kIrqEnable),        HDR(DK_REG_UNDERRUN_CNT, reg::kUnderrunCnt),
      HDR(DK_REG_LOAD_ERR_CNT, reg::kLoadErrCnt),     HDR(DK_REG_TIM_SAT_CNT, reg::kTimSatCnt),
      HDR(DK_NUM_PAIRS, 4),                           HDR(DK_REG_PAIR_BASE, 0x100),
      HDR(DK_REG_PAIR_STRIDE, 0x40),                  HDR(DK_PAIR_SAT_COND, reg::kSatCond),
      HDR(DK_PAIR_SAT_ECHO, reg::kSatEcho),           HDR(DK_PAIR_SAT_NEXT, reg::kSatNext),
      HDR(DK_PAIR_SAT_FFE, reg::kSatFfe),             HDR(DK_PAIR_CLIP_CNT, reg::kClipCnt),
      HDR(DK_PAIR_IMP_CNT, reg::kImpCnt),             HDR(DK_PAIR_ADC_MISS_CNT, reg::kAdcMiss),
      HDR(DK_PAIR_ADC_OFF_CNT, reg::kAdcOff),         HDR(DK_PAIR_TLOSS_CNT, reg::kTlossCnt),
      HDR(DK_PAIR_MSE, reg::kMse),                    HDR(DK_PAIR_SNR_MARGIN, reg::kSnrMargin),
      HDR(DK_PAIR_PHASE, reg::kPhase),                HDR(DK_REG_PAIR(3, DK_PAIR_PHASE), reg::pair_base(3) + reg::kPhase),
      HDR(DK_ID_VALUE, 0x444B0100),                   HDR(DK_BUILD_FULL_VALUE, 0x01004000),
      HDR(DK_BUILD_AP_VALUE, 0x00802001),             HDR(DK_RST_CTRL, 0),
      HDR(DK_RST_LOOP_STEP, 0x000A1008),              HDR(DK_RST_TIM_STEP, 0x000E140C),
      HDR(DK_RST_LOOP_STEP_LIVE, 0x000A1008),         HDR(DK_RST_TIM_STEP_LIVE, 0x000E140C),
      HDR(DK_RST_AGC_TARGET, 0x640),                  HDR(DK_RST_IMP_CFG, 0x00400000),
      HDR(DK_RST_TIM_LIMIT, 2),                       HDR(DK_RST_MSE_TARGET, 0xD9A),
      HDR(DK_RST_COEF_ADDR, 0),                       HDR(DK_RST_COEF_WDATA, 0),
      HDR(DK_RST_COEF_RDATA, 0),                      HDR(DK_RST_IRQ_STATUS, 0),
      HDR(DK_RST_IRQ_ENABLE, 0),                      HDR(DK_RST_COUNTER, 0),
      HDR(DK_RST_PAIR_MSE, 0),                        HDR(DK_RST_PAIR_SNR_MARGIN, 0xD9A),
      HDR(DK_RST_PAIR_PHASE, 0),                      HDR(DK_BUILD_AP_MASK, 0x1),
      HDR(DK_ID_MINOR_MASK, 0xFF),                    HDR(DK_ID_MAJOR_MASK, 0xFF00),
      HDR(DK_ID_CODE_MASK, 0xFFFF0000),               HDR(DK_ID_CODE, 0x444B),
      HDR(DK_BUILD_NEXT_TAPS_MASK, 0xFF00),           HDR(DK_BUILD_ECHO_TAPS_MASK, 0xFFFF0000),
      HDR(DK_STATUS_RATE_MASK, 0x3),                  HDR(DK_STATUS_MODE_MASK, 0xC),
      HDR(DK_STATUS_THP_READY_MASK, 0xF0),            HDR(DK_STATUS_FULL_RETRAIN_MASK, 0x100),
      HDR(DK_RATE_10G, 0),                            HDR(DK_RATE_5G, 1),
      HDR(DK_RATE_2G5, 2),                            HDR(DK_RATE_NONE, 3),
      HDR(DK_MODE_OFF, 0),                            HDR(DK_MODE_QUIET, 1),
      HDR(DK_MODE_TRAIN, 2),                          HDR(DK_MODE_DATA, 3),
      HDR(DK_CTRL_AGC_EN, reg::kCtrlAgc),             HDR(DK_CTRL_DC_EN, reg::kCtrlDc),
      HDR(DK_CTRL_BLW_EN, reg::kCtrlBlw),             HDR(DK_CTRL_TIM_EN, reg::kCtrlTim),
      HDR(DK_COMMIT_GO, 1),                           HDR(DK_LOOP_STEP_AGC_SHIFT_MASK, 0xF),
      HDR(DK_LOOP_STEP_DC_SHIFT_MASK, 0x1F00),        HDR(DK_LOOP_STEP_BLW_SHIFT_MASK, 0xF0000),
      HDR(DK_TIM_STEP_KP_SHIFT_MASK, 0x1F),           HDR(DK_TIM_STEP_KI_SHIFT_MASK, 0x1F00),
      HDR(DK_TIM_STEP_KO_SHIFT_MASK, 0x1F0000),       HDR(DK_AGC_TARGET_MASK, 0xFFFF),
      HDR(DK_IMP_CFG_THRESH_MASK, 0x3FF),             HDR(DK_IMP_CFG_HOLD_MASK, 0xFFFF0000),
      HDR(DK_TIM_LIMIT_MASK, 0x7),                    HDR(DK_TIM_LIMIT_MAX, 4),
      HDR(DK_MSE_MASK, 0xFFFFFF),                     HDR(DK_MSE_FRAC_BITS, 14),
      HDR(DK_COEF_ADDR_WORD_MASK, 0x1FFF),            HDR(DK_COEF_ADDR_AUTOINC, reg::kCoefAutoInc),
      HDR(DK_COEF_CMD_READ, 1),                       HDR(DK_COUNTER_MASK, 0xFFFF),
      HDR(DK_COUNTER_MAX, 0xFFFF),                    HDR(DK_PHASE_MASK, 0x3FF),
      HDR(DK_IRQ_ADC_MISSING, reg::kIrqAdcMissing),   HDR(DK_IRQ_ADC_OFFSTROBE, reg::kIrqAdcOffstrobe),
      HDR(DK_IRQ_UNDERRUN, reg::kIrqUnderrun),        HDR(DK_IRQ_LOAD_ERROR, reg::kIrqLoadError),
      HDR(DK_IRQ_THP_INCOMPLETE, reg::kIrqThpIncomplete), HDR(DK_IRQ_RATE_REFUSED, reg::kIrqRateRefused),
      HDR(DK_IRQ_TIMING_LOSS, reg::kIrqTimingLoss),   HDR(DK_IRQ_SATURATION, reg::kIrqSaturation),
      HDR(DK_IRQ_MASK, reg::kIrqAll),                 HDR(DK_CBUS_ECHO(2, 17), reg::echo_word(2, 17)),
      HDR(DK_CBUS_NEXT(1, 2, 9), reg::next_word(1, 2, 9)), HDR(DK_CBUS_FFE(3, 23), reg::ffe_word(3, 23)),
      HDR(DK_CBUS_THP(0, 48), reg::thp_word(0, 48)),  HDR(DK_CBUS_AGC(1), reg::agc_word(1)),
      HDR(DK_CBUS_DC(2), reg::dc_word(2)),            HDR(DK_CBUS_BLW(3), reg::blw_word(3)),
      HDR(DK_CBUS_OFFSET(3), reg::offset_word(3)),    HDR(DK_CBUS_TIM_PHASE, reg::kPhaseWord),
      HDR(DK_CBUS_TIM_INTEG, reg::kIntegWord),        HDR(DK_ECHO_TAPS_FULL, 256),
      HDR(DK_ECHO_TAPS_AP, 128),                      HDR(DK_NEXT_TAPS_FULL, 64),
      HDR(DK_NEXT_TAPS_AP, 32),                       HDR(DK_FFE_TAPS, 24),
      HDR(DK_THP_TAPS, 48),                           HDR(DK_CBUS_ECHO_BITS, 26),
      HDR(DK_CBUS_NEXT_BITS, 26),                     HDR(DK_CBUS_FFE_BITS, 28),
      HDR(DK_CBUS_THP_BITS, 16),                      HDR(DK_CBUS_AGC_GAIN_BITS, 24),
      HDR(DK_CBUS_DC_ACC_BITS, 24),                   HDR(DK_CBUS_TIM_BITS, 32),
  };
  int mismatches = 0;
  for (const HeaderEntry& e : entries)
    if (e.header != e.spec) {
      std::printf("NOTE header_check: %s is 0x%X, the specification gives 0x%X\n", e.name, e.header, e.spec);
      ++mismatches;
    }
  mismatches += recovery_mismatches();
  b.check(mismatches == 0, std::to_string(mismatches) + " header values differ from the specification");

  // every field shift is the lowest set bit of its mask
  const HeaderEntry shifts[] = {
      {"DK_ID_MINOR", DK_ID_MINOR_SHIFT, DK_ID_MINOR_MASK},
      {"DK_ID_MAJOR", DK_ID_MAJOR_SHIFT, DK_ID_MAJOR_MASK},
      {"DK_ID_CODE", DK_ID_CODE_SHIFT, DK_ID_CODE_MASK},
      {"DK_BUILD_AP", DK_BUILD_AP_SHIFT, DK_BUILD_AP_MASK},
      {"DK_BUILD_NEXT_TAPS", DK_BUILD_NEXT_TAPS_SHIFT, DK_BUILD_NEXT_TAPS_MASK},
      {"DK_BUILD_ECHO_TAPS", DK_BUILD_ECHO_TAPS_SHIFT, DK_BUILD_ECHO_TAPS_MASK},
      {"DK_STATUS_RATE", DK_STATUS_RATE_SHIFT, DK_STATUS_RATE_MASK},
      {"DK_STATUS_MODE", DK_STATUS_MODE_SHIFT, DK_STATUS_MODE_MASK},
      {"DK_STATUS_THP_READY", DK_STATUS_THP_READY_SHIFT, DK_STATUS_THP_READY_MASK},
      {"DK_STATUS_FULL_RETRAIN", DK_STATUS_FULL_RETRAIN_SHIFT, DK_STATUS_FULL_RETRAIN_MASK},
      {"DK_LOOP_STEP_AGC_SHIFT", DK_LOOP_STEP_AGC_SHIFT_SHIFT, DK_LOOP_STEP_AGC_SHIFT_MASK},
      {"DK_LOOP_STEP_DC_SHIFT", DK_LOOP_STEP_DC_SHIFT_SHIFT, DK_LOOP_STEP_DC_SHIFT_MASK},
      {"DK_LOOP_STEP_BLW_SHIFT", DK_LOOP_STEP_BLW_SHIFT_SHIFT, DK_LOOP_STEP_BLW_SHIFT_MASK},
      {"DK_TIM_STEP_KP_SHIFT", DK_TIM_STEP_KP_SHIFT_SHIFT, DK_TIM_STEP_KP_SHIFT_MASK},
      {"DK_TIM_STEP_KI_SHIFT", DK_TIM_STEP_KI_SHIFT_SHIFT, DK_TIM_STEP_KI_SHIFT_MASK},
      {"DK_TIM_STEP_KO_SHIFT", DK_TIM_STEP_KO_SHIFT_SHIFT, DK_TIM_STEP_KO_SHIFT_MASK},
      {"DK_AGC_TARGET", DK_AGC_TARGET_SHIFT, DK_AGC_TARGET_MASK},
      {"DK_IMP_CFG_THRESH", DK_IMP_CFG_THRESH_SHIFT, DK_IMP_CFG_THRESH_MASK},
      {"DK_IMP_CFG_HOLD", DK_IMP_CFG_HOLD_SHIFT, DK_IMP_CFG_HOLD_MASK},
      {"DK_TIM_LIMIT", DK_TIM_LIMIT_SHIFT, DK_TIM_LIMIT_MASK},
      {"DK_MSE", DK_MSE_SHIFT, DK_MSE_MASK},
      {"DK_COEF_ADDR_WORD", DK_COEF_ADDR_WORD_SHIFT, DK_COEF_ADDR_WORD_MASK},
      {"DK_PHASE", DK_PHASE_SHIFT, DK_PHASE_MASK},
  };
  for (const HeaderEntry& e : shifts)
    b.check(e.spec != 0 && static_cast<uint32_t>(__builtin_ctz(e.spec)) == e.header, std::string(e.name) + " shift and mask disagree");
  b.check(DK_CBUS_PAIR_STRIDE == 0x400 && DK_CBUS_ECHO_BASE == 0 && DK_CBUS_NEXT_BASE == 0x100 && DK_CBUS_NEXT_STRIDE == 0x40 &&
              DK_CBUS_FFE_BASE == 0x1C0 && DK_CBUS_THP_BASE == 0x200 && DK_CBUS_AGC_GAIN == 0x240 && DK_CBUS_DC_ACC == 0x241 &&
              DK_CBUS_BLW_ACC == 0x242 && DK_CBUS_TIM_OFFSET == 0x250 && DK_CBUS_ADDR_MASK == 0x1FFF && DK_NEXT_CANCELLERS == 3 &&
              DK_CBUS_BLW_ACC_BITS == 24,
          "coefficient bus constants of the header differ from the specification");

  // reset values and fields through APB
  bring_up(b, kApBuild ? k5G : k10G);
  b.expect_read(DK_REG_ID, DK_ID_VALUE, "DK_ID_VALUE");
  const uint32_t id = b.read(DK_REG_ID);
  b.check(((id & DK_ID_CODE_MASK) >> DK_ID_CODE_SHIFT) == 0x444Bu, "ID block code field");
  b.check(((id & DK_ID_MAJOR_MASK) >> DK_ID_MAJOR_SHIFT) == 1u && ((id & DK_ID_MINOR_MASK) >> DK_ID_MINOR_SHIFT) == 0u,
          "ID version fields give release 1.0");
  b.expect_read(DK_REG_BUILD, kApBuild ? DK_BUILD_AP_VALUE : DK_BUILD_FULL_VALUE, "DK_BUILD value");
  const uint32_t build = b.read(DK_REG_BUILD);
  b.check(((build & DK_BUILD_ECHO_TAPS_MASK) >> DK_BUILD_ECHO_TAPS_SHIFT) == (kApBuild ? DK_ECHO_TAPS_AP : DK_ECHO_TAPS_FULL),
          "BUILD echo taps field");
  b.check(((build & DK_BUILD_NEXT_TAPS_MASK) >> DK_BUILD_NEXT_TAPS_SHIFT) == (kApBuild ? DK_NEXT_TAPS_AP : DK_NEXT_TAPS_FULL),
          "BUILD NEXT taps field");
  b.check(((build & DK_BUILD_AP_MASK) >> DK_BUILD_AP_SHIFT) == (kApBuild ? 1u : 0u), "BUILD ap field");

  const std::pair<uint32_t, uint32_t> resets[] = {
      {DK_REG_STATUS, DK_RST_STATUS},           {DK_REG_CTRL, DK_RST_CTRL},
      {DK_REG_LOOP_STEP, DK_RST_LOOP_STEP},     {DK_REG_TIM_STEP, DK_RST_TIM_STEP},
      {DK_REG_LOOP_STEP_LIVE, DK_RST_LOOP_STEP_LIVE}, {DK_REG_TIM_STEP_LIVE, DK_RST_TIM_STEP_LIVE},
      {DK_REG_AGC_TARGET, DK_RST_AGC_TARGET},   {DK_REG_IMP_CFG, DK_RST_IMP_CFG},
      {DK_REG_TIM_LIMIT, DK_RST_TIM_LIMIT},     {DK_REG_MSE_TARGET, DK_RST_MSE_TARGET},
      {DK_REG_COEF_ADDR, DK_RST_COEF_ADDR},     {DK_REG_COEF_WDATA, DK_RST_COEF_WDATA},
      {DK_REG_COEF_RDATA, DK_RST_COEF_RDATA},   {DK_REG_IRQ_STATUS, DK_RST_IRQ_STATUS},
      {DK_REG_IRQ_ENABLE, DK_RST_IRQ_ENABLE},   {DK_REG_UNDERRUN_CNT, DK_RST_COUNTER},
      {DK_REG_LOAD_ERR_CNT, DK_RST_COUNTER},    {DK_REG_TIM_SAT_CNT, DK_RST_COUNTER},
      {DK_REG_ADAPT_CTRL, DK_RST_ADAPT_CTRL},   {DK_REG_CKPT_STATUS, DK_RST_CKPT_STATUS},
      {DK_REG_CKPT_INJECT, DK_RST_CKPT_INJECT}, {DK_REG_REC_STATUS, DK_RST_REC_STATUS},
      {DK_REG_REC_CEIL, DK_RST_REC_CEIL},       {DK_REG_REC_DIV, DK_RST_REC_DIV},
      {DK_REG_REC_SAT, DK_RST_REC_SAT},         {DK_REG_REC_SNAP, DK_RST_REC_SNAP},
      {DK_REG_REC_VERIFY, DK_RST_REC_VERIFY},   {DK_REG_REC_RETRAIN, DK_RST_REC_RETRAIN},
      {DK_REG_REC_LIMIT, DK_RST_REC_LIMIT},     {DK_REG_ECC_CORR_CNT, DK_RST_COUNTER},
      {DK_REG_ECC_UNCORR_CNT, DK_RST_COUNTER},  {DK_REG_SNAP_DONE_CNT, DK_RST_COUNTER},
      {DK_REG_SNAP_ABANDON_CNT, DK_RST_COUNTER}, {DK_REG_SNAP_PROMOTE_CNT, DK_RST_COUNTER},
      {DK_REG_ROLLBACK_CNT, DK_RST_COUNTER},    {DK_REG_FAST_RETRAIN_CNT, DK_RST_COUNTER},
      {DK_REG_FULL_RETRAIN_CNT, DK_RST_COUNTER}, {DK_REG_ACK_IGNORED_CNT, DK_RST_COUNTER},
      {DK_REG_GUARD_STATUS, DK_RST_GUARD_STATUS},
  };
  for (const auto& r : resets) {
    char what[64];
    std::snprintf(what, sizeof what, "header reset value of 0x%03X", r.first);
    if (r.first == DK_REG_STATUS) {
      // the rate field holds the current rate, 5G after reset in the ap build
      const uint32_t status = b.read(DK_REG_STATUS);
      b.check((status & ~DK_STATUS_RATE_MASK) == (DK_RST_STATUS & ~DK_STATUS_RATE_MASK), "STATUS reset value outside the rate field");
      b.check(((status & DK_STATUS_RATE_MASK) >> DK_STATUS_RATE_SHIFT) == (kApBuild ? DK_RATE_5G : DK_RATE_10G), "STATUS rate after reset");
      if (status != DK_RST_STATUS) b.note("STATUS reads 0x" + std::to_string(status) + " after reset, DK_RST_STATUS is 0");
      continue;
    }
    b.expect_read(static_cast<uint16_t>(r.first), r.second, what);
  }
  for (unsigned p = 0; p < DK_NUM_PAIRS; ++p) {
    for (uint32_t off : {DK_PAIR_SAT_COND, DK_PAIR_SAT_ECHO, DK_PAIR_SAT_NEXT, DK_PAIR_SAT_FFE, DK_PAIR_CLIP_CNT, DK_PAIR_IMP_CNT,
                         DK_PAIR_ADC_MISS_CNT, DK_PAIR_ADC_OFF_CNT, DK_PAIR_TLOSS_CNT})
      b.expect_read(static_cast<uint16_t>(dk_reg_pair(p, off)), DK_RST_COUNTER, "pair counter reset");
    b.expect_read(static_cast<uint16_t>(DK_REG_PAIR(p, DK_PAIR_MSE)), DK_RST_PAIR_MSE, "pair MSE reset");
    b.expect_read(static_cast<uint16_t>(DK_REG_PAIR(p, DK_PAIR_SNR_MARGIN)), DK_RST_PAIR_SNR_MARGIN, "pair SNR_MARGIN reset");
    b.expect_read(static_cast<uint16_t>(DK_REG_PAIR(p, DK_PAIR_PHASE)), DK_RST_PAIR_PHASE, "pair PHASE reset");
    b.expect_read(static_cast<uint16_t>(DK_REG_PAIR(p, DK_PAIR_MSE_REF)), DK_RST_PAIR_MSE_REF, "pair MSE_REF reset");
    b.expect_read(static_cast<uint16_t>(DK_REG_PAIR(p, DK_PAIR_GUARD_GAIN_MEAS)), DK_RST_PAIR_GUARD_GAIN_MEAS,
                  "pair GUARD_GAIN_MEAS reset");
  }

  // every RW field holds all ones and reads back within its mask
  const std::pair<uint32_t, uint32_t> fields[] = {
      {DK_REG_CTRL, DK_CTRL_AGC_EN}, {DK_REG_CTRL, DK_CTRL_DC_EN}, {DK_REG_CTRL, DK_CTRL_BLW_EN}, {DK_REG_CTRL, DK_CTRL_TIM_EN},
      {DK_REG_LOOP_STEP, DK_LOOP_STEP_AGC_SHIFT_MASK}, {DK_REG_LOOP_STEP, DK_LOOP_STEP_DC_SHIFT_MASK},
      {DK_REG_LOOP_STEP, DK_LOOP_STEP_BLW_SHIFT_MASK}, {DK_REG_TIM_STEP, DK_TIM_STEP_KP_SHIFT_MASK},
      {DK_REG_TIM_STEP, DK_TIM_STEP_KI_SHIFT_MASK}, {DK_REG_TIM_STEP, DK_TIM_STEP_KO_SHIFT_MASK},
      {DK_REG_AGC_TARGET, DK_AGC_TARGET_MASK}, {DK_REG_IMP_CFG, DK_IMP_CFG_THRESH_MASK}, {DK_REG_IMP_CFG, DK_IMP_CFG_HOLD_MASK},
      {DK_REG_TIM_LIMIT, DK_TIM_LIMIT_MASK}, {DK_REG_MSE_TARGET, DK_MSE_MASK}, {DK_REG_IRQ_ENABLE, DK_IRQ_MASK},
      {DK_REG_COEF_ADDR, DK_COEF_ADDR_WORD_MASK}, {DK_REG_COEF_ADDR, DK_COEF_ADDR_AUTOINC},
      {DK_REG_ADAPT_CTRL, DK_ADAPT_CTRL_REC_EN}, {DK_REG_CKPT_INJECT, DK_CKPT_INJECT_MASK},
      {DK_REG_REC_CEIL, DK_REC_CEIL_DIV_SHIFT_MASK}, {DK_REG_REC_DIV, DK_REC_DIV_COUNT_MASK | DK_REC_DIV_REF_SETTLE_MASK},
      {DK_REG_REC_SAT, DK_REC_SAT_WINDOW_MASK | DK_REC_SAT_LIMIT_MASK},
      {DK_REG_REC_SNAP, DK_REC_SNAP_INTERVAL_MASK | DK_REC_SNAP_PROBATION_MASK},
      {DK_REG_REC_VERIFY, DK_REC_VERIFY_VERIFY_MASK | DK_REC_VERIFY_SETTLE_MASK},
      {DK_REG_REC_RETRAIN, DK_REC_RETRAIN_ACK_TIMEOUT_MASK | DK_REC_RETRAIN_READAPT_MASK},
      {DK_REG_REC_LIMIT, DK_REC_LIMIT_MASK},
  };
  for (const auto& f : fields) {
    b.write(static_cast<uint16_t>(f.first), f.second);
    const uint32_t seen = b.read(static_cast<uint16_t>(f.first));
    b.check((seen & f.second) == f.second, "field 0x" + std::to_string(f.second) + " of register 0x" + std::to_string(f.first) + " not held");
  }
  for (const auto& r : {std::make_pair(DK_REG_ADAPT_CTRL, DK_RST_ADAPT_CTRL), std::make_pair(DK_REG_CKPT_INJECT, DK_RST_CKPT_INJECT),
                        std::make_pair(DK_REG_REC_CEIL, DK_RST_REC_CEIL), std::make_pair(DK_REG_REC_DIV, DK_RST_REC_DIV),
                        std::make_pair(DK_REG_REC_SAT, DK_RST_REC_SAT), std::make_pair(DK_REG_REC_SNAP, DK_RST_REC_SNAP),
                        std::make_pair(DK_REG_REC_VERIFY, DK_RST_REC_VERIFY), std::make_pair(DK_REG_REC_RETRAIN, DK_RST_REC_RETRAIN),
                        std::make_pair(DK_REG_REC_LIMIT, DK_RST_REC_LIMIT)})
    b.write(static_cast<uint16_t>(r.first), r.second);
  b.write(DK_REG_CTRL, 0);
  b.write(DK_REG_LOOP_STEP, DK_LOOP_STEP_MASK);
  b.write(DK_REG_TIM_STEP, DK_TIM_STEP_MASK);
  b.write(DK_REG_COMMIT, DK_COMMIT_GO);
  b.run(8);
  b.check((b.read(DK_REG_LOOP_STEP_LIVE) & DK_LOOP_STEP_MASK) == DK_LOOP_STEP_MASK, "LOOP_STEP_LIVE fields after commit");
  b.check((b.read(DK_REG_TIM_STEP_LIVE) & DK_TIM_STEP_MASK) == DK_TIM_STEP_MASK, "TIM_STEP_LIVE fields after commit");
  b.write(DK_REG_LOOP_STEP, DK_RST_LOOP_STEP);
  b.write(DK_REG_TIM_STEP, DK_RST_TIM_STEP);
  b.write(DK_REG_COMMIT, DK_COMMIT_GO);
  b.write(DK_REG_COEF_ADDR, 0);

  // STATUS fields
  const int other = kApBuild ? DK_RATE_2G5 : DK_RATE_5G;
  bring_up(b, other);
  b.set_mode(DK_MODE_TRAIN);
  b.run(16);
  uint32_t status = b.read(DK_REG_STATUS);
  b.check(((status & DK_STATUS_RATE_MASK) >> DK_STATUS_RATE_SHIFT) == static_cast<uint32_t>(other), "STATUS rate field");
  b.check(((status & DK_STATUS_MODE_MASK) >> DK_STATUS_MODE_SHIFT) == DK_MODE_TRAIN, "STATUS mode field");
  std::array<std::array<int, kThpTaps + 1>, kPairs> taps{};
  for (int k = 1; k <= kThpTaps; ++k) taps[2][k] = k;
  b.load_taps(taps);
  b.load_wait();
  b.run(72);
  status = b.read(DK_REG_STATUS);
  b.check(((status & DK_STATUS_THP_READY_MASK) >> DK_STATUS_THP_READY_SHIFT) == 0xF, "STATUS set-ready field");

  // interrupt bits, one event each
  auto expect_irq = [&](uint32_t bit, const char* name) {
    b.run(40);
    const uint32_t st = b.read(DK_REG_IRQ_STATUS);
    b.check((st & bit) != 0, std::string(name) + " not set by its event");
    b.write(DK_REG_IRQ_STATUS, st);
    const uint32_t left = b.read(DK_REG_IRQ_STATUS);
    b.check(left == 0, std::string("IRQ_STATUS not cleared after ") + name + ", bits left 0x" + hex_of(left));
  };
  b.write(DK_REG_IRQ_STATUS, DK_IRQ_MASK);

  b.underrun_at = [&](int64_t v) { return v == static_cast<int64_t>(b.tx_vectors); };
  b.run(2);
  b.underrun_at = nullptr;
  expect_irq(DK_IRQ_UNDERRUN, "DK_IRQ_UNDERRUN");

  const int64_t miss = b.adc_vectors + 2;
  b.adc_drop = [&](int64_t v) -> uint8_t { return v == miss ? 0x4 : 0; };
  expect_irq(DK_IRQ_ADC_MISSING, "DK_IRQ_ADC_MISSING");
  b.adc_drop = nullptr;

  if (strobe_period(b.rate()) > 1) {
    const uint64_t off_at = b.cycle + 5 + (b.rng() % 2);
    b.adc_offstrobe = [&](uint64_t c) -> uint8_t { return c == off_at || c == off_at + 1 ? 0x1 : 0; };
    expect_irq(DK_IRQ_ADC_OFFSTROBE, "DK_IRQ_ADC_OFFSTROBE");
    b.adc_offstrobe = nullptr;
  }

  b.load_push({0, 0, 1, true});
  b.load_wait();
  expect_irq(DK_IRQ_LOAD_ERROR, "DK_IRQ_LOAD_ERROR");

  b.set_rate(DK_RATE_NONE);
  expect_irq(DK_IRQ_RATE_REFUSED, "DK_IRQ_RATE_REFUSED");
  b.set_rate(other);

  b.set_mode(DK_MODE_DATA);
  b.run(40);
  status = b.read(DK_REG_STATUS);
  b.check((status & DK_STATUS_FULL_RETRAIN_MASK) != 0, "STATUS full-retrain field");
  expect_irq(DK_IRQ_THP_INCOMPLETE, "DK_IRQ_THP_INCOMPLETE");

  timing_loss_setup(b);
  b.write(DK_REG_IRQ_STATUS, DK_IRQ_MASK);
  timing_loss_ramp(b);
  for (int i = 0; i < 100 && !(b.read(DK_REG_IRQ_STATUS) & DK_IRQ_TIMING_LOSS); ++i) b.run(400);
  expect_irq(DK_IRQ_TIMING_LOSS, "DK_IRQ_TIMING_LOSS");
  b.write(DK_REG_CTRL, 0);
  b.afe->config().freq_error = 0.0;

  // FFE clamp of the unfolded copy; the tap is restored before the status is
  // cleared, because the adjoint error of every later vector would clamp too
  const uint32_t ffe_tap = b.coef_read(dk_cbus_ffe(1, 0));
  b.coef_write(dk_cbus_ffe(1, 0), 0x7FFFFu << 8);
  b.adc_override = [](int pair, int64_t, int& sample) {
    sample = pair == 1 ? 400 : 0;
    return true;
  };
  b.run(8);
  b.adc_override = nullptr;
  b.coef_write(dk_cbus_ffe(1, 0), ffe_tap);
  expect_irq(DK_IRQ_SATURATION, "DK_IRQ_SATURATION");

  // coefficient map of the header against the block
  int mapped = 0;
  for (uint32_t addr = 0; addr <= DK_CBUS_ADDR_MASK; ++addr) {
    const bool header = dk_cbus_mapped(addr, kApBuild);
    if (header != spec_cbus_mapped(addr)) b.fail("dk_cbus_mapped differs from the specification at word " + std::to_string(addr));
    mapped += header;
  }
  for (uint32_t addr = 0; addr <= DK_CBUS_ADDR_MASK; addr += (addr & 0x3FF) < 0x1C0 ? 7 : 1) {
    if (addr > 0x1003 && addr < 0x1FF0) continue;
    b.write(DK_REG_COEF_ADDR, addr);
    const ApbResult r = b.apb(true, DK_REG_COEF_WDATA, 0, 0xF);
    if (r.error == dk_cbus_mapped(addr, kApBuild)) b.fail("COEF_WDATA at word " + std::to_string(addr) + " disagrees with dk_cbus_mapped");
  }
  b.figure("mapped_words", mapped, "");
}

}  // namespace tb
