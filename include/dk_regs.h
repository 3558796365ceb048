/* ============================================================================
 * dk_regs.h : Disko-DSP register and coefficient map for software
 * ============================================================================ */

#ifndef DK_REGS_H
#define DK_REGS_H

#include <stdbool.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Register byte offsets
 * ============================================================================ */

#define DK_REG_ID                 0x000u
#define DK_REG_BUILD              0x004u
#define DK_REG_STATUS             0x008u
#define DK_REG_CTRL               0x00Cu
#define DK_REG_COMMIT             0x010u
#define DK_REG_LOOP_STEP          0x014u
#define DK_REG_TIM_STEP           0x018u
#define DK_REG_LOOP_STEP_LIVE     0x01Cu
#define DK_REG_TIM_STEP_LIVE      0x020u
#define DK_REG_AGC_TARGET         0x024u
#define DK_REG_IMP_CFG            0x028u
#define DK_REG_TIM_LIMIT          0x02Cu
#define DK_REG_MSE_TARGET         0x030u
#define DK_REG_ADAPT_CTRL         0x034u
#define DK_REG_CANC_STEP          0x038u
#define DK_REG_FFE_STEP           0x03Cu
#define DK_REG_COEF_ADDR          0x040u
#define DK_REG_COEF_WDATA         0x044u
#define DK_REG_COEF_RDATA         0x048u
#define DK_REG_COEF_CMD           0x04Cu
#define DK_REG_IRQ_STATUS         0x050u
#define DK_REG_IRQ_ENABLE         0x054u
#define DK_REG_CANC_STEP_LIVE     0x058u
#define DK_REG_FFE_STEP_LIVE      0x05Cu
#define DK_REG_UNDERRUN_CNT       0x060u
#define DK_REG_LOAD_ERR_CNT       0x064u
#define DK_REG_TIM_SAT_CNT        0x068u
#define DK_REG_SCHED_HOLD         0x070u
#define DK_REG_SCHED_SETTLE       0x074u
#define DK_REG_FFE_INIT           0x078u
#define DK_REG_EXPORT_MSE         0x07Cu
#define DK_REG_EXPORT_DWELL       0x080u
#define DK_REG_SUPER_STATUS       0x084u
#define DK_REG_EXPORT_LIMIT_CNT   0x088u
#define DK_REG_CKPT_STATUS        0x08Cu
#define DK_REG_CKPT_INJECT        0x090u
#define DK_REG_REC_STATUS         0x094u
#define DK_REG_REC_CEIL           0x098u
#define DK_REG_REC_DIV            0x09Cu
#define DK_REG_REC_SAT            0x0A0u
#define DK_REG_REC_SNAP           0x0A4u
#define DK_REG_REC_VERIFY         0x0A8u
#define DK_REG_REC_RETRAIN        0x0ACu
#define DK_REG_REC_LIMIT          0x0B0u
#define DK_REG_ECC_CORR_CNT       0x0B4u
#define DK_REG_ECC_UNCORR_CNT     0x0B8u
#define DK_REG_SNAP_DONE_CNT      0x0BCu
#define DK_REG_SNAP_ABANDON_CNT   0x0C0u
#define DK_REG_SNAP_PROMOTE_CNT   0x0C4u
#define DK_REG_ROLLBACK_CNT       0x0C8u
#define DK_REG_FAST_RETRAIN_CNT   0x0CCu
#define DK_REG_FULL_RETRAIN_CNT   0x0D0u
#define DK_REG_ACK_IGNORED_CNT    0x0D4u
#define DK_REG_SCHED_TRAIN        0x0D8u
#define DK_REG_GUARD_GAIN         0x0DCu
#define DK_REG_GUARD_CTRL         0x0E0u
#define DK_REG_GUARD_FAIL_CNT     0x0E4u
#define DK_REG_RESTART_CNT        0x0E8u
#define DK_REG_DIAG_CTRL          0x0F0u
#define DK_REG_DIAG_STATUS        0x0F4u
#define DK_REG_DIAG_ERR_CNT       0x0F8u

/* pair register block */
#define DK_NUM_PAIRS              4u
#define DK_REG_PAIR_BASE          0x100u
#define DK_REG_PAIR_STRIDE        0x040u

#define DK_PAIR_SAT_COND          0x00u
#define DK_PAIR_SAT_ECHO          0x04u
#define DK_PAIR_SAT_NEXT          0x08u
#define DK_PAIR_SAT_FFE           0x0Cu
#define DK_PAIR_CLIP_CNT          0x10u
#define DK_PAIR_IMP_CNT           0x14u
#define DK_PAIR_ADC_MISS_CNT      0x18u
#define DK_PAIR_ADC_OFF_CNT       0x1Cu
#define DK_PAIR_TLOSS_CNT         0x20u
#define DK_PAIR_MSE               0x24u
#define DK_PAIR_SNR_MARGIN        0x28u
#define DK_PAIR_PHASE             0x2Cu
#define DK_PAIR_SAT_DFE           0x30u
#define DK_PAIR_MSE_REF           0x34u

#define DK_REG_PAIR(p, reg)       (DK_REG_PAIR_BASE + DK_REG_PAIR_STRIDE * (uint32_t)(p) + (uint32_t)(reg))

static inline uint32_t dk_reg_pair(unsigned pair, uint32_t reg)
{
    return DK_REG_PAIR_BASE + DK_REG_PAIR_STRIDE * (uint32_t)pair + reg;
}

/* diagnostic result block per pair */
#define DK_REG_DIAG_PAIR_BASE     0x200u
#define DK_REG_DIAG_PAIR_STRIDE   0x020u

#define DK_DIAG_RESULT            0x00u
#define DK_DIAG_DIST              0x04u
#define DK_DIAG_PEAK              0x08u
#define DK_DIAG_HYB               0x0Cu
#define DK_DIAG_GA                0x10u

#define DK_REG_DIAG_PAIR(p, reg)  (DK_REG_DIAG_PAIR_BASE + DK_REG_DIAG_PAIR_STRIDE * (uint32_t)(p) + (uint32_t)(reg))

/* diagnostic settings per rate (DK_RATE_10G, DK_RATE_5G, DK_RATE_2G5) */
#define DK_REG_DIAG_RATE_BASE     0x300u
#define DK_REG_DIAG_RATE_STRIDE   0x040u
#define DK_DIAG_SEGMENTS          8u

#define DK_DIAG_WINDOW            0x00u
#define DK_DIAG_SCALE             0x08u
#define DK_DIAG_TH0               0x10u

#define DK_REG_DIAG_RATE(r, reg)  (DK_REG_DIAG_RATE_BASE + DK_REG_DIAG_RATE_STRIDE * (uint32_t)(r) + (uint32_t)(reg))
#define DK_REG_DIAG_TH(r, s)      DK_REG_DIAG_RATE(r, DK_DIAG_TH0 + 4u * (uint32_t)(s))

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define DK_ID_VALUE               0x444B0100u
#define DK_BUILD_FULL_VALUE       0x01004000u
#define DK_BUILD_AP_VALUE         0x00802001u

#define DK_RST_STATUS             0x00000000u   /* full build, rate 10G */
#define DK_RST_STATUS_AP          0x00000001u   /* ap build, rate 5G */
#define DK_RST_CTRL               0x00000000u
#define DK_RST_LOOP_STEP          0x000A1008u
#define DK_RST_TIM_STEP           0x000E140Cu
#define DK_RST_LOOP_STEP_LIVE     0x000A1008u
#define DK_RST_TIM_STEP_LIVE      0x000E140Cu
#define DK_RST_AGC_TARGET         0x00000640u
#define DK_RST_IMP_CFG            0x00400000u
#define DK_RST_TIM_LIMIT          0x00000002u
#define DK_RST_MSE_TARGET         0x00000D9Au
#define DK_RST_ADAPT_CTRL         0x00000000u
#define DK_RST_CANC_STEP          0x000D0C06u
#define DK_RST_FFE_STEP           0x00050B08u
#define DK_RST_CANC_STEP_LIVE     0x000D0C06u
#define DK_RST_FFE_STEP_LIVE      0x00050B08u
#define DK_RST_SCHED_HOLD         0x10000040u
#define DK_RST_SCHED_SETTLE       0x01000100u
#define DK_RST_FFE_INIT           0x00004000u
#define DK_RST_EXPORT_MSE         0x00000C00u
#define DK_RST_EXPORT_DWELL       0x00004000u
#define DK_RST_SCHED_TRAIN        0x01002000u
#define DK_RST_GUARD_GAIN         0x05A00360u
#define DK_RST_GUARD_CTRL         0x08000307u
#define DK_RST_SUPER_STATUS       0x00000000u
#define DK_RST_COEF_ADDR          0x00000000u
#define DK_RST_COEF_WDATA         0x00000000u
#define DK_RST_COEF_RDATA         0x00000000u
#define DK_RST_IRQ_STATUS         0x00000000u
#define DK_RST_IRQ_ENABLE         0x00000000u
#define DK_RST_COUNTER            0x00000000u
#define DK_RST_PAIR_MSE           0x00000000u
#define DK_RST_PAIR_SNR_MARGIN    0x00000D9Au
#define DK_RST_PAIR_PHASE         0x00000000u
#define DK_RST_PAIR_MSE_REF       0x00000000u
#define DK_RST_CKPT_STATUS        0x00000000u
#define DK_RST_CKPT_INJECT        0x00000000u
#define DK_RST_REC_STATUS         0x00000000u
#define DK_RST_REC_CEIL           0x000011ECu
#define DK_RST_REC_DIV            0x20000100u
#define DK_RST_REC_SAT            0x00400400u
#define DK_RST_REC_SNAP           0x10000400u
#define DK_RST_REC_VERIFY         0x40000800u
#define DK_RST_REC_RETRAIN        0x40001000u
#define DK_RST_REC_LIMIT          0x00802000u
#define DK_RST_DIAG_CTRL          0x00000000u
#define DK_RST_DIAG_STATUS        0x00000000u
#define DK_RST_DIAG_RESULT        0x00000000u

/* diagnostic window and scale per rate, full and ap build */
#define DK_RST_DIAG_WINDOW_10G        0x000F0E02u
#define DK_RST_DIAG_WINDOW_5G         0x00080D03u
#define DK_RST_DIAG_WINDOW_2G5        0x00050B05u
#define DK_RST_DIAG_SCALE_10G         0x00050CBEu
#define DK_RST_DIAG_SCALE_5G          0x0005197Bu
#define DK_RST_DIAG_SCALE_2G5         0x000532F7u
#define DK_RST_DIAG_SCALE_10G_AP      0x00050CBEu
#define DK_RST_DIAG_SCALE_5G_AP       0x0004197Bu
#define DK_RST_DIAG_SCALE_2G5_AP      0x000432F7u

/* diagnostic thresholds per rate and segment, FAULT << 16 | MISMATCH */
#define DK_DIAG_TH_WORD(fault, mismatch) (((uint32_t)(fault) << 16) | (uint32_t)(mismatch))

static const uint32_t dk_rst_diag_th_full[3][8] = {
    {DK_DIAG_TH_WORD(15000, 2299), DK_DIAG_TH_WORD(13815, 2341), DK_DIAG_TH_WORD(11778, 1859), DK_DIAG_TH_WORD(9522, 1498),
     DK_DIAG_TH_WORD(7384, 867), DK_DIAG_TH_WORD(5533, 1003), DK_DIAG_TH_WORD(4439, 873), DK_DIAG_TH_WORD(4010, 803)},
    {DK_DIAG_TH_WORD(12934, 2282), DK_DIAG_TH_WORD(11070, 1886), DK_DIAG_TH_WORD(8436, 1073), DK_DIAG_TH_WORD(5947, 672),
     DK_DIAG_TH_WORD(4193, 490), DK_DIAG_TH_WORD(3327, 643), DK_DIAG_TH_WORD(2744, 512), DK_DIAG_TH_WORD(2229, 416)},
    {DK_DIAG_TH_WORD(11163, 1929), DK_DIAG_TH_WORD(8126, 1026), DK_DIAG_TH_WORD(5158, 569), DK_DIAG_TH_WORD(3328, 351),
     DK_DIAG_TH_WORD(2365, 181), DK_DIAG_TH_WORD(1716, 298), DK_DIAG_TH_WORD(1249, 230), DK_DIAG_TH_WORD(905, 183)},
};

static const uint32_t dk_rst_diag_th_ap[3][8] = {
    {DK_DIAG_TH_WORD(15000, 2299), DK_DIAG_TH_WORD(13815, 2341), DK_DIAG_TH_WORD(11778, 1859), DK_DIAG_TH_WORD(9522, 1498),
     DK_DIAG_TH_WORD(7384, 867), DK_DIAG_TH_WORD(5533, 1003), DK_DIAG_TH_WORD(4439, 873), DK_DIAG_TH_WORD(4010, 803)},
    {DK_DIAG_TH_WORD(13365, 2173), DK_DIAG_TH_WORD(12816, 2282), DK_DIAG_TH_WORD(11789, 2009), DK_DIAG_TH_WORD(10525, 1546),
     DK_DIAG_TH_WORD(9170, 1163), DK_DIAG_TH_WORD(7829, 1073), DK_DIAG_TH_WORD(6567, 819), DK_DIAG_TH_WORD(5775, 762)},
    {DK_DIAG_TH_WORD(11852, 2048), DK_DIAG_TH_WORD(10511, 1893), DK_DIAG_TH_WORD(9039, 1096), DK_DIAG_TH_WORD(7444, 946),
     DK_DIAG_TH_WORD(5912, 748), DK_DIAG_TH_WORD(4558, 569), DK_DIAG_TH_WORD(3478, 423), DK_DIAG_TH_WORD(2955, 391)},
};

/* ============================================================================
 * Fields
 * ============================================================================ */

/* ID */
#define DK_ID_MINOR_SHIFT         0u
#define DK_ID_MINOR_MASK          0x000000FFu
#define DK_ID_MAJOR_SHIFT         8u
#define DK_ID_MAJOR_MASK          0x0000FF00u
#define DK_ID_CODE_SHIFT          16u
#define DK_ID_CODE_MASK           0xFFFF0000u
#define DK_ID_CODE                0x444Bu

/* BUILD */
#define DK_BUILD_AP_SHIFT         0u
#define DK_BUILD_AP_MASK          0x00000001u
#define DK_BUILD_NEXT_TAPS_SHIFT  8u
#define DK_BUILD_NEXT_TAPS_MASK   0x0000FF00u
#define DK_BUILD_ECHO_TAPS_SHIFT  16u
#define DK_BUILD_ECHO_TAPS_MASK   0xFFFF0000u

/* STATUS */
#define DK_STATUS_RATE_SHIFT      0u
#define DK_STATUS_RATE_MASK       0x00000003u
#define DK_STATUS_MODE_SHIFT      2u
#define DK_STATUS_MODE_MASK       0x0000000Cu
#define DK_STATUS_THP_READY_SHIFT 4u
#define DK_STATUS_THP_READY_MASK  0x000000F0u
#define DK_STATUS_FULL_RETRAIN_SHIFT 8u
#define DK_STATUS_FULL_RETRAIN_MASK  0x00000100u

/* rate and mode codes, as in STATUS and on the link control ports */
#define DK_RATE_10G               0u
#define DK_RATE_5G                1u
#define DK_RATE_2G5               2u
#define DK_RATE_NONE              3u

#define DK_MODE_OFF               0u
#define DK_MODE_QUIET             1u
#define DK_MODE_TRAIN             2u
#define DK_MODE_DATA              3u

/* CTRL */
#define DK_CTRL_AGC_EN            0x00000001u
#define DK_CTRL_DC_EN             0x00000002u
#define DK_CTRL_BLW_EN            0x00000004u
#define DK_CTRL_TIM_EN            0x00000008u
#define DK_CTRL_MASK              0x0000000Fu

/* COMMIT */
#define DK_COMMIT_GO              0x00000001u

/* LOOP_STEP and LOOP_STEP_LIVE */
#define DK_LOOP_STEP_AGC_SHIFT_SHIFT  0u
#define DK_LOOP_STEP_AGC_SHIFT_MASK   0x0000000Fu
#define DK_LOOP_STEP_DC_SHIFT_SHIFT   8u
#define DK_LOOP_STEP_DC_SHIFT_MASK    0x00001F00u
#define DK_LOOP_STEP_BLW_SHIFT_SHIFT  16u
#define DK_LOOP_STEP_BLW_SHIFT_MASK   0x000F0000u
#define DK_LOOP_STEP_MASK             0x000F1F0Fu

/* TIM_STEP and TIM_STEP_LIVE */
#define DK_TIM_STEP_KP_SHIFT_SHIFT    0u
#define DK_TIM_STEP_KP_SHIFT_MASK     0x0000001Fu
#define DK_TIM_STEP_KI_SHIFT_SHIFT    8u
#define DK_TIM_STEP_KI_SHIFT_MASK     0x00001F00u
#define DK_TIM_STEP_KO_SHIFT_SHIFT    16u
#define DK_TIM_STEP_KO_SHIFT_MASK     0x001F0000u
#define DK_TIM_STEP_MASK              0x001F1F1Fu

/* AGC_TARGET */
#define DK_AGC_TARGET_SHIFT       0u
#define DK_AGC_TARGET_MASK        0x0000FFFFu

/* IMP_CFG */
#define DK_IMP_CFG_THRESH_SHIFT   0u
#define DK_IMP_CFG_THRESH_MASK    0x000003FFu
#define DK_IMP_CFG_HOLD_SHIFT     16u
#define DK_IMP_CFG_HOLD_MASK      0xFFFF0000u

/* TIM_LIMIT, in symbols, values above 4 act as 4 */
#define DK_TIM_LIMIT_SHIFT        0u
#define DK_TIM_LIMIT_MASK         0x00000007u
#define DK_TIM_LIMIT_MAX          4u

/* MSE_TARGET, pair MSE and SNR_MARGIN (two's complement in 24 bits) */
#define DK_MSE_SHIFT              0u
#define DK_MSE_MASK               0x00FFFFFFu
#define DK_MSE_FRAC_BITS          14u

/* ADAPT_CTRL */
#define DK_ADAPT_CTRL_ECHO_EN     0x00000001u
#define DK_ADAPT_CTRL_NEXT_EN     0x00000002u
#define DK_ADAPT_CTRL_FFE_EN      0x00000004u
#define DK_ADAPT_CTRL_DFE_EN      0x00000008u
#define DK_ADAPT_CTRL_PRESET_EN   0x00000010u
#define DK_ADAPT_CTRL_FFE_PC      0x00000020u
#define DK_ADAPT_CTRL_SCHED_EN    0x00000100u
#define DK_ADAPT_CTRL_REC_EN      0x00000200u
#define DK_ADAPT_CTRL_MASK        0x0000033Fu

/* CANC_STEP and CANC_STEP_LIVE */
#define DK_CANC_STEP_Q_SHIFT      0u
#define DK_CANC_STEP_Q_MASK       0x0000001Fu
#define DK_CANC_STEP_T_SHIFT      8u
#define DK_CANC_STEP_T_MASK       0x00001F00u
#define DK_CANC_STEP_D_SHIFT      16u
#define DK_CANC_STEP_D_MASK       0x001F0000u
#define DK_CANC_STEP_MASK         0x001F1F1Fu

/* FFE_STEP and FFE_STEP_LIVE */
#define DK_FFE_STEP_START_SHIFT   0u
#define DK_FFE_STEP_START_MASK    0x0000001Fu
#define DK_FFE_STEP_FLOOR_SHIFT   8u
#define DK_FFE_STEP_FLOOR_MASK    0x00001F00u
#define DK_FFE_STEP_DFE_SHIFT     16u
#define DK_FFE_STEP_DFE_MASK      0x001F0000u
#define DK_FFE_STEP_MASK          0x001F1F1Fu

/* SCHED_HOLD and SCHED_SETTLE, in strobes */
#define DK_SCHED_HOLD_HOLDOFF_SHIFT   0u
#define DK_SCHED_HOLD_HOLDOFF_MASK    0x0000FFFFu
#define DK_SCHED_HOLD_ANNEAL_SHIFT    16u
#define DK_SCHED_HOLD_ANNEAL_MASK     0xFFFF0000u
#define DK_SCHED_SETTLE_Q_SHIFT       0u
#define DK_SCHED_SETTLE_Q_MASK        0x0000FFFFu
#define DK_SCHED_SETTLE_T_SHIFT       16u
#define DK_SCHED_SETTLE_T_MASK        0xFFFF0000u

/* FFE_INIT, cursor start value in filter units, two's complement in 20 bits */
#define DK_FFE_INIT_SHIFT         0u
#define DK_FFE_INIT_MASK          0x000FFFFFu

/* EXPORT_MSE (units as MSE) and EXPORT_DWELL (strobes) */
#define DK_EXPORT_MSE_SHIFT       0u
#define DK_EXPORT_MSE_MASK        0x00FFFFFFu
#define DK_EXPORT_DWELL_SHIFT     0u
#define DK_EXPORT_DWELL_MASK      0x0000FFFFu

/* SCHED_TRAIN, TDFE length in strobes and the training limit in units of
 * DK_TRAIN_LIMIT_UNIT strobes, 0 for none */
#define DK_SCHED_TRAIN_FFE_HOLD_SHIFT     0u
#define DK_SCHED_TRAIN_FFE_HOLD_MASK      0x0000FFFFu
#define DK_SCHED_TRAIN_LIMIT_SHIFT        16u
#define DK_SCHED_TRAIN_LIMIT_MASK         0xFFFF0000u
#define DK_TRAIN_LIMIT_UNIT               256u

/* GUARD_GAIN, cursor gain limits in 1/128 level (1152 for a gain of 1) */
#define DK_GUARD_GAIN_MIN_SHIFT           0u
#define DK_GUARD_GAIN_MIN_MASK            0x00000FFFu
#define DK_GUARD_GAIN_MAX_SHIFT           16u
#define DK_GUARD_GAIN_MAX_MASK            0x0FFF0000u
#define DK_GUARD_GAIN_MASK                0x0FFF0FFFu
#define DK_GUARD_GAIN_UNITY               1152u

/* GUARD_CTRL, the B1 window in precoder LSB (Q3.13) */
#define DK_GUARD_CTRL_GAIN_EN             0x00000001u
#define DK_GUARD_CTRL_MAIN_EN             0x00000002u
#define DK_GUARD_CTRL_B1_EN               0x00000004u
#define DK_GUARD_CTRL_RESTART_LIMIT_SHIFT 8u
#define DK_GUARD_CTRL_RESTART_LIMIT_MASK  0x00000F00u
#define DK_GUARD_CTRL_B1_WINDOW_SHIFT     16u
#define DK_GUARD_CTRL_B1_WINDOW_MASK      0x3FFF0000u
#define DK_GUARD_CTRL_MASK                0x3FFF0F07u

/* SUPER_STATUS */
#define DK_SUPER_STATUS_PHASE_SHIFT   0u
#define DK_SUPER_STATUS_PHASE_MASK    0x00000007u
#define DK_SUPER_STATUS_SHIFT_SHIFT   8u
#define DK_SUPER_STATUS_SHIFT_MASK    0x00001F00u
#define DK_SUPER_STATUS_ACTIVE        0x00010000u
#define DK_SUPER_STATUS_DONE          0x00020000u
#define DK_SUPER_STATUS_ABORTED       0x00040000u
#define DK_SUPER_STATUS_LIMITED       0x00080000u

/* schedule phase codes, as in SUPER_STATUS */
#define DK_PHASE_OFF              0u
#define DK_PHASE_HOLD             1u
#define DK_PHASE_QSET             2u
#define DK_PHASE_QCAN             3u
#define DK_PHASE_TSET             4u
#define DK_PHASE_TADP             5u
#define DK_PHASE_DTRK             6u
#define DK_PHASE_TDFE             7u

/* COEF_ADDR */
#define DK_COEF_ADDR_WORD_SHIFT   0u
#define DK_COEF_ADDR_WORD_MASK    0x00001FFFu
#define DK_COEF_ADDR_AUTOINC      0x80000000u

/* COEF_CMD */
#define DK_COEF_CMD_READ          0x00000001u

/* counters */
#define DK_COUNTER_MASK           0x0000FFFFu
#define DK_COUNTER_MAX            0xFFFFu

/* PHASE */
#define DK_PHASE_SHIFT            0u
#define DK_PHASE_MASK             0x000003FFu

/* CKPT_STATUS */
#define DK_CKPT_STATUS_BANK0_SHIFT    0u
#define DK_CKPT_STATUS_BANK0_MASK     0x00000003u
#define DK_CKPT_STATUS_BANK1_SHIFT    2u
#define DK_CKPT_STATUS_BANK1_MASK     0x0000000Cu
#define DK_CKPT_STATUS_SNAP_BUSY      0x00000010u
#define DK_CKPT_STATUS_RB_BUSY        0x00000020u

/* bank state codes, as in CKPT_STATUS */
#define DK_BANK_EMPTY             0u
#define DK_BANK_PENDING           1u
#define DK_BANK_VALID             2u

/* CKPT_INJECT */
#define DK_CKPT_INJECT_EN             0x00000001u
#define DK_CKPT_INJECT_DOUBLE         0x00000002u
#define DK_CKPT_INJECT_BIT_A_SHIFT    2u
#define DK_CKPT_INJECT_BIT_A_MASK     0x000000FCu
#define DK_CKPT_INJECT_BIT_B_SHIFT    8u
#define DK_CKPT_INJECT_BIT_B_MASK     0x00003F00u
#define DK_CKPT_INJECT_INDEX_SHIFT    16u
#define DK_CKPT_INJECT_INDEX_MASK     0x07FF0000u
#define DK_CKPT_INJECT_MASK           0x07FF3FFFu

/* snapshot words per build and codeword bits */
#define DK_CKPT_WORDS_FULL        1905u
#define DK_CKPT_WORDS_AP          1009u
#define DK_CKPT_CODE_BITS         39u

/* REC_STATUS */
#define DK_REC_STATUS_STATE_SHIFT     0u
#define DK_REC_STATUS_STATE_MASK      0x00000007u
#define DK_REC_STATUS_EPISODE         0x00000008u
#define DK_REC_STATUS_REF_VALID       0x00000010u

/* recovery state codes, as in REC_STATUS */
#define DK_REC_IDLE               0u
#define DK_REC_WATCH              1u
#define DK_REC_ROLLBACK           2u
#define DK_REC_VERIFY             3u
#define DK_REC_FR_REQ             4u
#define DK_REC_READAPT            5u
#define DK_REC_FULL               6u

/* REC_CEIL, a ceiling written above DK_MSE_CEIL_MAX is stored as it */
#define DK_REC_CEIL_MSE_CEIL_SHIFT    0u
#define DK_REC_CEIL_MSE_CEIL_MASK     0x00001FFFu
#define DK_REC_CEIL_DIV_SHIFT_SHIFT   16u
#define DK_REC_CEIL_DIV_SHIFT_MASK    0x00070000u
#define DK_REC_CEIL_MASK              0x00071FFFu
#define DK_MSE_CEIL_MAX               4588u

/* REC_DIV, REC_SAT, REC_SNAP, REC_VERIFY and REC_RETRAIN, in strobes */
#define DK_REC_DIV_COUNT_SHIFT            0u
#define DK_REC_DIV_COUNT_MASK             0x0000FFFFu
#define DK_REC_DIV_REF_SETTLE_SHIFT       16u
#define DK_REC_DIV_REF_SETTLE_MASK        0xFFFF0000u
#define DK_REC_SAT_WINDOW_SHIFT           0u
#define DK_REC_SAT_WINDOW_MASK            0x0000FFFFu
#define DK_REC_SAT_LIMIT_SHIFT            16u
#define DK_REC_SAT_LIMIT_MASK             0xFFFF0000u
#define DK_REC_SNAP_INTERVAL_SHIFT        0u
#define DK_REC_SNAP_INTERVAL_MASK         0x0000FFFFu
#define DK_REC_SNAP_PROBATION_SHIFT       16u
#define DK_REC_SNAP_PROBATION_MASK        0xFFFF0000u
#define DK_REC_VERIFY_VERIFY_SHIFT        0u
#define DK_REC_VERIFY_VERIFY_MASK         0x0000FFFFu
#define DK_REC_VERIFY_SETTLE_SHIFT        16u
#define DK_REC_VERIFY_SETTLE_MASK         0xFFFF0000u
#define DK_REC_RETRAIN_ACK_TIMEOUT_SHIFT  0u
#define DK_REC_RETRAIN_ACK_TIMEOUT_MASK   0x0000FFFFu
#define DK_REC_RETRAIN_READAPT_SHIFT      16u
#define DK_REC_RETRAIN_READAPT_MASK       0xFFFF0000u

/* REC_LIMIT, the episode limit in units of DK_REC_EPISODE_UNIT strobes */
#define DK_REC_LIMIT_FLAG_SHIFT       0u
#define DK_REC_LIMIT_FLAG_MASK        0x0000FFFFu
#define DK_REC_LIMIT_EPISODE_SHIFT    16u
#define DK_REC_LIMIT_EPISODE_MASK     0x00FF0000u
#define DK_REC_LIMIT_MASK             0x00FFFFFFu
#define DK_REC_EPISODE_UNIT           256u

/* ============================================================================
 * Interrupt status and enable bits
 * ============================================================================ */

#define DK_IRQ_ADC_MISSING        0x00000001u
#define DK_IRQ_ADC_OFFSTROBE      0x00000002u
#define DK_IRQ_UNDERRUN           0x00000004u
#define DK_IRQ_LOAD_ERROR         0x00000008u
#define DK_IRQ_THP_INCOMPLETE     0x00000010u
#define DK_IRQ_RATE_REFUSED       0x00000020u
#define DK_IRQ_TIMING_LOSS        0x00000040u
#define DK_IRQ_SATURATION         0x00000080u
#define DK_IRQ_EXPORT_DONE        0x00000100u
#define DK_IRQ_EXPORT_ABORT       0x00000200u
#define DK_IRQ_ECC_CORRECTED      0x00000400u
#define DK_IRQ_ECC_UNCORRECTED    0x00000800u
#define DK_IRQ_SNAP_PROMOTED      0x00001000u
#define DK_IRQ_SNAP_ABANDONED     0x00002000u
#define DK_IRQ_ROLLBACK           0x00004000u
#define DK_IRQ_FAST_RETRAIN       0x00008000u
#define DK_IRQ_FULL_RETRAIN       0x00010000u
#define DK_IRQ_ACK_IGNORED        0x00020000u
#define DK_IRQ_RESTART            0x00040000u
#define DK_IRQ_DIAG_DONE          0x00080000u
#define DK_IRQ_MASK               0x000FFFFFu

/* DIAG_CTRL, DIAG_STATUS */
#define DK_DIAG_CTRL_START                0x00000001u
#define DK_DIAG_CTRL_PAIRS_SHIFT          4u
#define DK_DIAG_CTRL_PAIRS_MASK           0x000000F0u
#define DK_DIAG_CTRL_POLARITY             0x00000100u
#define DK_DIAG_CTRL_MASK                 0x000001F1u
#define DK_DIAG_STATUS_BUSY               0x00000001u
#define DK_DIAG_STATUS_PAIR_SHIFT         4u
#define DK_DIAG_STATUS_PAIR_MASK          0x00000030u
#define DK_DIAG_STATUS_ABORTED            0x00000100u

/* DIAG_RESULT and the other result words */
#define DK_DIAG_RESULT_CLASS_SHIFT        0u
#define DK_DIAG_RESULT_CLASS_MASK         0x00000007u
#define DK_DIAG_RESULT_CUT                0x00000010u
#define DK_DIAG_RESULT_TAIL               0x00000020u
#define DK_DIAG_RESULT_TAP_SHIFT          8u
#define DK_DIAG_RESULT_TAP_MASK           0x0000FF00u
#define DK_DIAG_RESULT_HYB_TAP_SHIFT      16u
#define DK_DIAG_RESULT_HYB_TAP_MASK       0x00FF0000u
#define DK_DIAG_DIST_MASK                 0x0000FFFFu
#define DK_DIAG_PEAK_BITS                 18u
#define DK_DIAG_GA_MASK                   0x00FFFFFFu

#define DK_DIAG_CLASS_NONE                0u
#define DK_DIAG_CLASS_NO_REFLECTION       1u
#define DK_DIAG_CLASS_OPEN                2u
#define DK_DIAG_CLASS_SHORT               3u
#define DK_DIAG_CLASS_HIGH_Z              4u
#define DK_DIAG_CLASS_LOW_Z               5u
#define DK_DIAG_CLASS_ABORTED             6u

/* DIAG_WINDOW, DIAG_SCALE and DIAG_TH0 to DIAG_TH7 */
#define DK_DIAG_WINDOW_HYB_FIRST_SHIFT    0u
#define DK_DIAG_WINDOW_HYB_FIRST_MASK     0x0000003Fu
#define DK_DIAG_WINDOW_HYB_LAST_SHIFT     8u
#define DK_DIAG_WINDOW_HYB_LAST_MASK      0x00003F00u
#define DK_DIAG_WINDOW_SKIP_SHIFT         16u
#define DK_DIAG_WINDOW_SKIP_MASK          0x00FF0000u
#define DK_DIAG_WINDOW_CAL_SHIFT          24u
#define DK_DIAG_WINDOW_CAL_MASK           0xFF000000u
#define DK_DIAG_WINDOW_MASK               0xFFFF3F3Fu
#define DK_DIAG_SCALE_SCALE_SHIFT         0u
#define DK_DIAG_SCALE_SCALE_MASK          0x0000FFFFu
#define DK_DIAG_SCALE_SEG_SHIFT_SHIFT     16u
#define DK_DIAG_SCALE_SEG_SHIFT_MASK      0x00070000u
#define DK_DIAG_SCALE_MASK                0x0007FFFFu
#define DK_DIAG_TH_MISMATCH_SHIFT         0u
#define DK_DIAG_TH_MISMATCH_MASK          0x0000FFFFu
#define DK_DIAG_TH_FAULT_SHIFT            16u
#define DK_DIAG_TH_FAULT_MASK             0xFFFF0000u

/* ============================================================================
 * Coefficient bus word addresses
 * ============================================================================ */

#define DK_CBUS_ADDR_MASK         0x1FFFu
#define DK_CBUS_PAIR_STRIDE       0x400u
#define DK_CBUS_ECHO_BASE         0x000u
#define DK_CBUS_NEXT_BASE         0x100u
#define DK_CBUS_NEXT_STRIDE       0x040u
#define DK_CBUS_FFE_BASE          0x1C0u
#define DK_CBUS_FFE_PRESET_BASE   0x1E0u
#define DK_CBUS_THP_BASE          0x200u
#define DK_CBUS_AGC_GAIN          0x240u
#define DK_CBUS_DC_ACC            0x241u
#define DK_CBUS_BLW_ACC           0x242u
#define DK_CBUS_TIM_OFFSET        0x250u
#define DK_CBUS_DFE_BASE          0x300u
#define DK_CBUS_DFE_PRESET_BASE   0x340u
#define DK_CBUS_TIM_PHASE         0x1000u
#define DK_CBUS_TIM_INTEG         0x1001u

/* tap counts per build */
#define DK_ECHO_TAPS_FULL         256u
#define DK_ECHO_TAPS_AP           128u
#define DK_NEXT_TAPS_FULL         64u
#define DK_NEXT_TAPS_AP           32u
#define DK_NEXT_CANCELLERS        3u
#define DK_FFE_TAPS               24u
#define DK_THP_TAPS               48u
#define DK_DFE_TAPS               48u

/* stored word widths, sign-extended on reads (AGC gain zero-extended) */
#define DK_CBUS_ECHO_BITS         26u
#define DK_CBUS_NEXT_BITS         26u
#define DK_CBUS_FFE_BITS          28u
#define DK_CBUS_THP_BITS          16u
#define DK_CBUS_AGC_GAIN_BITS     24u
#define DK_CBUS_DC_ACC_BITS       24u
#define DK_CBUS_BLW_ACC_BITS      24u
#define DK_CBUS_TIM_BITS          32u
#define DK_CBUS_DFE_BITS          24u

#define DK_CBUS_PAIR(p)           (DK_CBUS_PAIR_STRIDE * (uint32_t)(p))
#define DK_CBUS_ECHO(p, k)        (DK_CBUS_PAIR(p) + DK_CBUS_ECHO_BASE + (uint32_t)(k))
#define DK_CBUS_NEXT(p, j, k)     (DK_CBUS_PAIR(p) + DK_CBUS_NEXT_BASE + DK_CBUS_NEXT_STRIDE * (uint32_t)(j) + (uint32_t)(k))
#define DK_CBUS_FFE(p, k)         (DK_CBUS_PAIR(p) + DK_CBUS_FFE_BASE + (uint32_t)(k))
#define DK_CBUS_THP(p, k)         (DK_CBUS_PAIR(p) + DK_CBUS_THP_BASE + (uint32_t)(k))
#define DK_CBUS_AGC(p)            (DK_CBUS_PAIR(p) + DK_CBUS_AGC_GAIN)
#define DK_CBUS_DC(p)             (DK_CBUS_PAIR(p) + DK_CBUS_DC_ACC)
#define DK_CBUS_BLW(p)            (DK_CBUS_PAIR(p) + DK_CBUS_BLW_ACC)
#define DK_CBUS_OFFSET(p)         (DK_CBUS_PAIR(p) + DK_CBUS_TIM_OFFSET)
#define DK_CBUS_DFE(p, k)         (DK_CBUS_PAIR(p) + DK_CBUS_DFE_BASE + (uint32_t)(k))
#define DK_CBUS_FFE_PRESET(p, k)  (DK_CBUS_PAIR(p) + DK_CBUS_FFE_PRESET_BASE + (uint32_t)(k))
#define DK_CBUS_DFE_PRESET(p, k)  (DK_CBUS_PAIR(p) + DK_CBUS_DFE_PRESET_BASE + (uint32_t)(k))

static inline uint32_t dk_cbus_echo(unsigned pair, unsigned tap)
{
    return DK_CBUS_ECHO(pair, tap);
}

static inline uint32_t dk_cbus_next(unsigned pair, unsigned canceller, unsigned tap)
{
    return DK_CBUS_NEXT(pair, canceller, tap);
}

static inline uint32_t dk_cbus_ffe(unsigned pair, unsigned tap)
{
    return DK_CBUS_FFE(pair, tap);
}

/* precoder taps are numbered 1 to 48 */
static inline uint32_t dk_cbus_thp(unsigned pair, unsigned tap)
{
    return DK_CBUS_THP(pair, tap);
}

/* DFE taps are numbered 1 to 48 */
static inline uint32_t dk_cbus_dfe(unsigned pair, unsigned tap)
{
    return DK_CBUS_DFE(pair, tap);
}

/* presets have the format of their taps, DFE presets are numbered 1 to 48 */
static inline uint32_t dk_cbus_ffe_preset(unsigned pair, unsigned tap)
{
    return DK_CBUS_FFE_PRESET(pair, tap);
}

static inline uint32_t dk_cbus_dfe_preset(unsigned pair, unsigned tap)
{
    return DK_CBUS_DFE_PRESET(pair, tap);
}

static inline uint32_t dk_cbus_tim_offset(unsigned pair)
{
    return DK_CBUS_OFFSET(pair);
}

/* true when a holder of the given build owns the word address */
static inline bool dk_cbus_mapped(uint32_t addr, bool ap_build)
{
    uint32_t offset = addr & 0x3FFu;
    uint32_t echo_taps = ap_build ? DK_ECHO_TAPS_AP : DK_ECHO_TAPS_FULL;
    uint32_t next_taps = ap_build ? DK_NEXT_TAPS_AP : DK_NEXT_TAPS_FULL;

    if (addr > DK_CBUS_ADDR_MASK) {
        return false;
    }
    if (addr >= DK_CBUS_TIM_PHASE) {
        return addr == DK_CBUS_TIM_PHASE || addr == DK_CBUS_TIM_INTEG;
    }
    if (offset < DK_CBUS_NEXT_BASE) {
        return offset < echo_taps;
    }
    if (offset < DK_CBUS_FFE_BASE) {
        return ((offset - DK_CBUS_NEXT_BASE) % DK_CBUS_NEXT_STRIDE) < next_taps;
    }
    if (offset < DK_CBUS_FFE_BASE + DK_FFE_TAPS) {
        return true;
    }
    if (offset >= DK_CBUS_FFE_PRESET_BASE && offset < DK_CBUS_FFE_PRESET_BASE + DK_FFE_TAPS) {
        return true;
    }
    if (offset > DK_CBUS_DFE_PRESET_BASE && offset <= DK_CBUS_DFE_PRESET_BASE + DK_DFE_TAPS) {
        return true;
    }
    if (offset > DK_CBUS_THP_BASE && offset <= DK_CBUS_THP_BASE + DK_THP_TAPS) {
        return true;
    }
    if (offset > DK_CBUS_DFE_BASE && offset <= DK_CBUS_DFE_BASE + DK_DFE_TAPS) {
        return true;
    }
    return offset == DK_CBUS_AGC_GAIN || offset == DK_CBUS_DC_ACC ||
           offset == DK_CBUS_BLW_ACC || offset == DK_CBUS_TIM_OFFSET;
}

#ifdef __cplusplus
}
#endif

#endif /* DK_REGS_H */
