// ============================================================================
// model_state.h : internal state of the dk_dsp reference model
// ============================================================================

#ifndef DK_MODEL_STATE_H
#define DK_MODEL_STATE_H

#include <cstdint>
#include <cstring>
#include <deque>

#include "../unit/ckpt/ckpt_unit_model.h"
#include "dk_model.h"
#include "thp_model.h"

namespace dk {

// ============================================================================
// Arithmetic helpers
// ============================================================================

inline int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (shift >= 63) return value < 0 ? -1 : 0;
  const int64_t div = int64_t(1) << shift;
  int64_t q = value / div;
  if ((value % div) != 0 && value < 0) q -= 1;
  return q;
}

inline int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return floor_shift(value + (int64_t(1) << (shift - 1)), shift);
}

inline int64_t wrap_s(int64_t value, int width) {
  const uint64_t mask = (uint64_t(1) << width) - 1;
  uint64_t bits = uint64_t(value) & mask;
  if (bits >> (width - 1)) bits |= ~mask;
  return int64_t(bits);
}

inline int64_t sat_s(int64_t value, int width, bool& hit) {
  const int64_t max_value = (int64_t(1) << (width - 1)) - 1;
  const int64_t min_value = -(int64_t(1) << (width - 1));
  if (value > max_value) { hit = true; return max_value; }
  if (value < min_value) { hit = true; return min_value; }
  return value;
}

inline int64_t sat_u(int64_t value, int width, bool& hit) {
  const int64_t max_value = (int64_t(1) << width) - 1;
  if (value > max_value) { hit = true; return max_value; }
  if (value < 0) { hit = true; return 0; }
  return value;
}

// ============================================================================
// Constants
// ============================================================================

enum Mode { kModeOff = 0, kModeQuiet = 1, kModeTrain = 2, kModeData = 3 };
enum Rate { kRate10G = 0, kRate5G = 1, kRate2G5 = 2, kRateNone = 3 };

// history position of tap 0 for the last lane of a vector
inline int history_offset(int rate) {
  switch (rate) {
    case kRate10G: return 10;
    case kRate5G:  return 2;
    default:       return 0;
  }
}

// aggressor j of victim pair p, in increasing pair order
inline int aggressor(int victim, int j) { return j < victim ? j : j + 1; }

constexpr int kFfeTaps      = 24;
constexpr int kAggressors   = 3;
constexpr int kHistSize     = 512;   // power of two, above the deepest read
constexpr int kFfeLineSize  = 32;    // power of two, above taps plus lanes
constexpr int kRxSlots      = 32;    // in-flight receive vectors
constexpr int kTxSlots      = 16;    // in-flight transmit vectors
constexpr int kOffSlots     = 32;    // in-flight off-strobe events

// receive stage ages in clocks after the ADC strobe
constexpr int kAgeGainRead   = 1;
constexpr int kAgeGainWrite  = 3;
constexpr int kAgeDc         = 4;
constexpr int kAgeBlwRead    = 5;
constexpr int kAgeFfeRead    = 9;
constexpr int kAgeOutput     = 19;   // output register loads at the end
constexpr int kAgeReport     = 20;
constexpr int kAgeDfeRead    = 15;
constexpr int kAgeSlicer     = 16;
constexpr int kAgeDfeWrite   = 18;
constexpr int kAgeAdjRead    = 21;
constexpr int kAgeTimRead    = 22;
constexpr int kAgeGainWord   = 18;   // gain_o loads at the end
constexpr int kAgeTimWrite   = 23;
constexpr int kAgePcRead     = 23;
constexpr int kAgeTimReport  = 24;
constexpr int kAgeAdjReport  = 25;
constexpr int kAgeFfeWrite   = 27;
constexpr int kAgeLast       = 27;

// adaptation windows and histories
constexpr int kFfeCursor     = 6;
constexpr int kDfeTaps       = 48;
constexpr int kGainBlock     = 16384; // symbols of one gain measure
constexpr int kGainShift     = 14;
constexpr int kMainTapDelay  = 2;     // main_tap_o shows the taps of two cycles before

// main_tap_o is 0 in the first cycle out of reset and then shows the zero taps
constexpr uint32_t kMainTapReset  = 0x3;
constexpr uint32_t kTrainTimerMax = (1u << 24) - 1;
constexpr int kRecSlots      = 64;   // power of two, above the deepest window
constexpr int kCancSlots     = 8;    // error vectors waiting for the cancellers

constexpr int kThpLatency    = 4;
constexpr int kReadyDelay    = 64;
constexpr int kEventDelayOff = 20;

// register offsets
constexpr uint32_t kRegId           = 0x000;
constexpr uint32_t kRegBuild        = 0x004;
constexpr uint32_t kRegStatus       = 0x008;
constexpr uint32_t kRegCtrl         = 0x00C;
constexpr uint32_t kRegCommit       = 0x010;
constexpr uint32_t kRegLoopStep     = 0x014;
constexpr uint32_t kRegTimStep      = 0x018;
constexpr uint32_t kRegLoopStepLive = 0x01C;
constexpr uint32_t kRegTimStepLive  = 0x020;
constexpr uint32_t kRegAgcTarget    = 0x024;
constexpr uint32_t kRegImpCfg       = 0x028;
constexpr uint32_t kRegTimLimit     = 0x02C;
constexpr uint32_t kRegMseTarget    = 0x030;
constexpr uint32_t kRegAdaptCtrl    = 0x034;
constexpr uint32_t kRegCancStep     = 0x038;
constexpr uint32_t kRegFfeStep      = 0x03C;
constexpr uint32_t kRegCoefAddr     = 0x040;
constexpr uint32_t kRegCoefWdata    = 0x044;
constexpr uint32_t kRegCoefRdata    = 0x048;
constexpr uint32_t kRegCoefCmd      = 0x04C;
constexpr uint32_t kRegIrqStatus    = 0x050;
constexpr uint32_t kRegIrqEnable    = 0x054;
constexpr uint32_t kRegCancStepLive = 0x058;
constexpr uint32_t kRegFfeStepLive  = 0x05C;
constexpr uint32_t kRegUnderrunCnt  = 0x060;
constexpr uint32_t kRegLoadErrCnt   = 0x064;
constexpr uint32_t kRegTimSatCnt    = 0x068;
constexpr uint32_t kRegSchedHold    = 0x070;
constexpr uint32_t kRegSchedSettle  = 0x074;
constexpr uint32_t kRegFfeInit      = 0x078;
constexpr uint32_t kRegExportMse    = 0x07C;
constexpr uint32_t kRegExportDwell  = 0x080;
constexpr uint32_t kRegSuperStatus  = 0x084;
constexpr uint32_t kRegExportLimCnt = 0x088;
constexpr uint32_t kRegCkptStatus   = 0x08C;
constexpr uint32_t kRegCkptInject   = 0x090;
constexpr uint32_t kRegRecStatus    = 0x094;
constexpr uint32_t kRegRecCeil      = 0x098;
constexpr uint32_t kRegRecDiv       = 0x09C;
constexpr uint32_t kRegRecSat       = 0x0A0;
constexpr uint32_t kRegRecSnap      = 0x0A4;
constexpr uint32_t kRegRecVerify    = 0x0A8;
constexpr uint32_t kRegRecRetrain   = 0x0AC;
constexpr uint32_t kRegRecLimit     = 0x0B0;
constexpr uint32_t kRegRecCntFirst  = 0x0B4;   // ECC_CORR_CNT
constexpr uint32_t kRegRecCntLast   = 0x0D4;   // ACK_IGNORED_CNT
constexpr uint32_t kRegSchedTrain   = 0x0D8;
constexpr uint32_t kRegGuardGain    = 0x0DC;
constexpr uint32_t kRegGuardCtrl    = 0x0E0;
constexpr uint32_t kRegGuardFailCnt = 0x0E4;
constexpr uint32_t kRegRestartCnt   = 0x0E8;
constexpr uint32_t kRegLast         = kRegRestartCnt;
constexpr uint32_t kRegDiagCtrl     = 0x0F0;
constexpr uint32_t kRegDiagStatus   = 0x0F4;
constexpr uint32_t kRegDiagErrCnt   = 0x0F8;
constexpr uint32_t kRegDiagResult   = 0x200;   // pair p at 0x200 + 0x20 * p
constexpr uint32_t kRegDiagResStride = 0x020;
constexpr uint32_t kRegDiagSet      = 0x300;   // rate r at 0x300 + 0x40 * r
constexpr uint32_t kRegDiagSetStride = 0x040;
constexpr uint32_t kRegPairBase     = 0x100;
constexpr uint32_t kRegPairStride   = 0x040;
constexpr uint32_t kRegPairMseRef   = 0x034;

constexpr uint32_t kIdValue         = 0x444B0100u;
constexpr uint32_t kLoopStepReset   = 0x000A1008u;
constexpr uint32_t kTimStepReset    = 0x000E140Cu;
constexpr uint32_t kAgcTargetReset  = 0x00000640u;
constexpr uint32_t kImpCfgReset     = 0x00400000u;
constexpr uint32_t kTimLimitReset   = 0x00000002u;
constexpr uint32_t kMseTargetReset  = 0x00000D9Au;
constexpr uint32_t kCancStepReset   = 0x000D0C06u;
constexpr uint32_t kFfeStepReset    = 0x00050B08u;
constexpr uint32_t kSchedHoldReset  = 0x10000040u;
constexpr uint32_t kSchedSetReset   = 0x01000100u;
constexpr uint32_t kFfeInitReset    = 0x00004000u;
constexpr uint32_t kExportMseReset  = 0x00000C00u;
constexpr uint32_t kExportDwlReset  = 0x00004000u;
constexpr uint32_t kRecCeilReset    = 0x000011ECu;
constexpr uint32_t kRecDivReset     = 0x20000100u;
constexpr uint32_t kRecSatReset     = 0x00400400u;
constexpr uint32_t kRecSnapReset    = 0x10000400u;
constexpr uint32_t kRecVerifyReset  = 0x40000800u;
constexpr uint32_t kRecRetrainReset = 0x40001000u;
constexpr uint32_t kRecLimitReset   = 0x00802000u;
constexpr uint32_t kSchedTrainReset = 0x01002000u;
constexpr uint32_t kGuardGainReset  = 0x05A00360u;
constexpr uint32_t kGuardCtrlReset  = 0x08000307u;
constexpr uint32_t kMseCeilMax      = 4588;

// implemented bits of the writable registers
constexpr uint32_t kMaskCtrl        = 0x0000000Fu;
constexpr uint32_t kMaskLoopStep    = 0x000F1F0Fu;
constexpr uint32_t kMaskTimStep     = 0x001F1F1Fu;
constexpr uint32_t kMaskAgcTarget   = 0x0000FFFFu;
constexpr uint32_t kMaskImpCfg      = 0xFFFF03FFu;
constexpr uint32_t kMaskTimLimit    = 0x00000007u;
constexpr uint32_t kMaskMseTarget   = 0x00FFFFFFu;
constexpr uint32_t kMaskCoefAddr    = 0x80001FFFu;
constexpr uint32_t kMaskIrq         = 0x000FFFFFu;
constexpr uint32_t kMaskAdaptCtrl   = 0x0000033Fu;
constexpr uint32_t kMaskGuardGain   = 0x0FFF0FFFu;
constexpr uint32_t kMaskGuardCtrl   = 0x3FFF0F07u;
constexpr uint32_t kMaskStepFields  = 0x001F1F1Fu;
constexpr uint32_t kMaskFfeInit     = 0x000FFFFFu;
constexpr uint32_t kMaskCkptInject  = 0x07FF3FFFu;
constexpr uint32_t kMaskRecCeil     = 0x00071FFFu;
constexpr uint32_t kMaskRecLimit    = 0x00FFFFFFu;
constexpr uint32_t kMaskDiagCtrl    = 0x000001F0u;
constexpr uint32_t kMaskDiagWindow  = 0xFFFF3F3Fu;
constexpr uint32_t kMaskDiagScale   = 0x0007FFFFu;

// interrupt status bits
constexpr uint32_t kIrqAdcMissing   = 1u << 0;
constexpr uint32_t kIrqAdcOffstrobe = 1u << 1;
constexpr uint32_t kIrqUnderrun     = 1u << 2;
constexpr uint32_t kIrqLoadError    = 1u << 3;
constexpr uint32_t kIrqIncomplete   = 1u << 4;
constexpr uint32_t kIrqRateRefused  = 1u << 5;
constexpr uint32_t kIrqTimingLoss   = 1u << 6;
constexpr uint32_t kIrqSaturation   = 1u << 7;
constexpr uint32_t kIrqExportDone   = 1u << 8;
constexpr uint32_t kIrqExportAbort  = 1u << 9;
constexpr uint32_t kIrqEccCorrected = 1u << 10;
constexpr uint32_t kIrqEccUncorr    = 1u << 11;
constexpr uint32_t kIrqPromoted     = 1u << 12;
constexpr uint32_t kIrqSnapAbandon  = 1u << 13;
constexpr uint32_t kIrqRollback     = 1u << 14;
constexpr uint32_t kIrqFastRetrain  = 1u << 15;
constexpr uint32_t kIrqFullRetrain  = 1u << 16;
constexpr uint32_t kIrqAckIgnored   = 1u << 17;
constexpr uint32_t kIrqRestart      = 1u << 18;
constexpr uint32_t kIrqDiagDone     = 1u << 19;

// per-pair counters, in register order
enum PairCounter {
  kCntSatCond = 0, kCntSatEcho, kCntSatNext, kCntSatFfe, kCntClip,
  kCntImpulse, kCntAdcMiss, kCntAdcOff, kCntTimingLoss, kCntSatDfe, kPairCounters
};

// recovery counters, in register order from ECC_CORR_CNT
enum RecCounter {
  kCntEccCorr = 0, kCntEccUncorr, kCntSnapDone, kCntSnapAbandon, kCntSnapPromote,
  kCntRollback, kCntFastRetrain, kCntFullRetrain, kCntAckIgnored, kRecCounters
};

// ============================================================================
// Records
// ============================================================================

// events reported to the registers in one cycle
struct Events {
  uint8_t pair[kPairCounters];   // bit per pair
  bool    underrun;
  bool    load_error;
  bool    incomplete;
  bool    rate_refused;
  bool    tim_sat;
  bool    export_done;
  bool    export_abort;
  bool    export_limit;
  bool    guard_fail;
  bool    restart;
  bool    diag_done;
  bool    diag_error;
};

struct TxEvents {
  bool underrun;
  bool load_error;
  bool incomplete;
  bool rate_refused;
};

struct RxVector {
  int64_t cycle;
  int     mode;

  int32_t adc[kPairs][kMaxLanes];
  int32_t y[kPairs][kMaxLanes];
  int32_t z[kPairs][kMaxLanes];
  int32_t canc[kPairs][kMaxLanes];
  int64_t replica[kPairs][kMaxLanes];   // echo plus the three NEXT replicas
  int32_t q[kPairs][kMaxLanes];
  int32_t yu[kPairs][kMaxLanes];
  int32_t du[kPairs][kMaxLanes];
  int32_t tim_y[kPairs][kMaxLanes];
  int32_t err[kPairs][kMaxLanes];
  uint8_t idx[kPairs][kMaxLanes];

  bool missing[kPairs];
  bool clip[kPairs];
  bool impulse_event[kPairs];
  bool flagged[kPairs];
  bool sat_cond[kPairs];
  bool sat_echo[kPairs];
  bool sat_next[kPairs];
  bool sat_ffe[kPairs];
  bool sat_dfe[kPairs];

  int64_t zp[kPairs];
  bool    frozen[kPairs];
  int     tim_kp;                       // loop settings read one cycle before the update
  int     tim_ki;
  int     tim_ko;
  int     tim_limit;
  bool    tim_master;
  bool    tim_loss[kPairs];
  bool    tim_sat;

  bool    blw_update[kPairs];
  int64_t blw_step[kPairs];

  // adaptation
  int64_t seq;                          // vectors since the last reset or flush
  int     hist_ref;                     // history position at the replica read
  int32_t yr[kPairs][kMaxLanes];
  bool    ffe_pc;                       // training control read for the FFE update
  int32_t dfe_filt[kPairs][kDfeTaps];
  bool    ef_valid;
  bool    ef_flagged[kPairs];
  int     ef_hist_ref;
  int32_t ef[kPairs][kMaxLanes];
  uint8_t ef_clamp;                     // bit per pair
};

struct TxVector {
  int64_t cycle;
  int     dac_delay;
  int16_t code[kPairs][kMaxLanes];
};

struct OffEvent {
  int64_t cycle;
  uint8_t mask;
};

// ============================================================================
// Adaptive data path
// ============================================================================

// per-vector values kept for the adaptation windows, by sequence number
struct VecRecord {
  int     mode;
  int     hist_ref;
  bool    flagged[kPairs];
  int32_t canc[kPairs][kMaxLanes];
  int32_t err[kPairs][kMaxLanes];
  int8_t  sign[kPairs][kMaxLanes];      // DFE decision history s[m]
};

// error vector on its way to the cancellers
struct CancError {
  int64_t arrival;
  bool    quiet;
  int     hist_ref;
  bool    flagged[kPairs];
  int32_t ec[kPairs][kMaxLanes];
};

struct DataAdapt {
  VecRecord rec[kRecSlots];
  int64_t   next_seq;
  CancError canc[kCancSlots];
  int       canc_count;

  // canceller source selection one and two cycles back
  bool      quiet_sel_1;
  bool      quiet_sel_2;

  // update saturations reported in the next cycle, bit per pair
  uint8_t   sat_echo;
  uint8_t   sat_next;
  uint8_t   sat_ffe;
  uint8_t   sat_dfe;
};

// ============================================================================
// Supervisor and export
// ============================================================================

enum Phase {
  kPhaseOff = 0, kPhaseHold, kPhaseQset, kPhaseQcan, kPhaseTset, kPhaseTadp, kPhaseDtrk, kPhaseTdfe
};

constexpr int kExportWords = kPairs * 48;

// controls to the data path, valid for the whole cycle
struct Adapt {
  bool agc_hold;
  bool dc_hold;
  bool blw_hold;
  bool tim_hold;
  bool echo_en;
  bool next_en;
  bool canc_quiet;
  int  canc_shift;
  bool ffe_en;
  int  ffe_shift;
  bool ffe_init;
  bool dfe_en;
  bool dfe_upd;
  int  dfe_shift;
  bool dfe_init;

  // training controls: the initialization loads the presets, preconditioned FFE update
  bool preset;
  bool ffe_pc;
};

// register fields behind the controls, as they stood in the previous cycle
struct CtlRegs {
  uint32_t adapt_ctrl;
  uint32_t canc_step_live;
  uint32_t ffe_step_live;
  int      rate;
};

struct Super {
  Adapt   adapt;
  CtlRegs ctl_prev;
  int   ffe_shift_prev;     // FFE step shift of the previous cycle

  // schedule registers
  int      phase;
  uint32_t timer;
  int      anneal;          // FFE shift A
  uint32_t dwell;
  bool     exported;        // an export started in this TADP phase
  bool     dfe_drop;        // from the export start until a strobe leaves TRAIN
  bool     ffe_init_q;
  bool     dfe_init_q;
  bool     trigger;         // trigger holds in this strobe cycle
  bool     starting;        // export starts in this cycle
  bool     guard_fail;      // the trigger holds in this strobe, but the guard rejects the set
  bool     guard_ok;        // guard rules registered in the previous cycle
  bool     guard_next;
  uint32_t train_timer;     // U
  uint32_t restarts;        // Rc
  bool     stop;            // no trigger, guard or limit until the next OFF or HOLD
  bool     b1_armed;        // a DFE preset start in this attempt

  // export engine
  bool     ex_valid;
  int      ex_index;
  int16_t  ex_coef;
  bool     ex_limited;      // current word was limited
  bool     ex_fresh;        // current word appeared in this cycle
  int16_t  next_coef;       // word sampled in this cycle for the next cycle
  bool     next_limited;
  bool     status_done;
  bool     status_aborted;
  bool     status_limited;

  // events reported in the next cycle
  bool     done_event;
  bool     abort_event;
  bool     limit_event;
  bool     guard_event;
  bool     restart_event;
};

// export guard measures of one pair, as the supervisor sees them
struct Guard {
  int64_t  gain_acc;
  int      gain_count;      // symbols in the current block
  int32_t  gain;            // gain_o
  int32_t  b1_preset;       // b1_preset_o, latched at a DFE preset start
  uint32_t main_line;       // main-tap bits of the last cycles, newest in bit 0
};

// ============================================================================
// Recovery supervisor and coefficient bus
// ============================================================================

enum RecState {
  kRecIdle = 0, kRecWatch, kRecRollback, kRecVerify, kRecFrReq, kRecReadapt, kRecFull
};

// rec_evt_t bits
constexpr uint8_t kRecEvtPromoted    = 1 << 4;
constexpr uint8_t kRecEvtRollback    = 1 << 3;
constexpr uint8_t kRecEvtFastRetrain = 1 << 2;
constexpr uint8_t kRecEvtFullRetrain = 1 << 1;
constexpr uint8_t kRecEvtAckIgnored  = 1 << 0;

struct Recov {
  int      state;
  bool     episode;             // X
  bool     ref_valid;
  uint32_t ref[kPairs];
  uint32_t ref_timer;
  uint32_t out_count[kPairs];
  uint32_t flag_count[kPairs];
  uint32_t sat_cycles;          // saturation cycles of the current window
  uint32_t sat_timer;
  uint32_t episode_timer;
  bool     rollback_seen;       // a rollback entered since the last IDLE
  uint32_t rollback_age;        // strobes since that ROLLBACK entry
  uint32_t state_timer;         // VERIFY, FR_REQ and READAPT
  uint32_t snap_timer;          // strobes since the last snapshot reference point
  bool     probation;
  uint32_t probation_timer;
  bool     fr_req;

  // collected until the next judgement
  bool     tloss;
  uint8_t  ckpt_evt;
  bool     ack;

  // registered commands and events
  uint8_t  cmd;                 // to dk_ckpt in this cycle
  uint8_t  cmd_next;
  uint8_t  evt;                 // reported in this cycle
  uint8_t  evt_next;

  // inputs of the current cycle
  uint32_t mse[kPairs];
  int      phase;
  uint8_t  rx_flag;             // slicer output of this cycle flagged, bit per pair
  uint8_t  ckpt_now;            // dk_ckpt events to the supervisor
  uint32_t ckpt_seen;           // CKPT_STATUS of this cycle, before dk_ckpt acts on it
};

struct BusOp {
  bool     valid;
  bool     write;
  bool     apb;
  bool     diag;
  uint32_t addr;
  uint32_t data;
};

// ============================================================================
// Cable diagnostics
// ============================================================================

constexpr int kDiagSets        = 3;
constexpr int kDiagSegments    = 8;
constexpr int kDiagUnanswered  = 8;    // reads accepted and not answered
constexpr int kDiagBuffer      = 2;    // request buffer of dk_ckpt, ready low out of reset
constexpr int kDiagGaWait      = 17;   // GA answer to the first scanned read
constexpr int kDiagWindowWait  = 3;    // last window answer to the first scanned read
constexpr int kDiagResultWait  = 4;    // last scanned answer to the result cycle

enum DiagClass {
  kDiagNone = 0, kDiagClear, kDiagOpen, kDiagShort, kDiagHigh, kDiagLow, kDiagAborted
};

enum DiagRead { kReadGa = 0, kReadWindow, kReadScan };

// one rate set: DIAG_WINDOW, DIAG_SCALE, DIAG_TH0 to DIAG_TH7
struct DiagSet {
  uint32_t window;
  uint32_t scale;
  uint32_t th[kDiagSegments];

  int hyb_first() const { return int(window & 0x3F); }
  int hyb_last() const { return int((window >> 8) & 0x3F); }
  int skip() const { return int((window >> 16) & 0xFF); }
  int cal() const { return int(int8_t(window >> 24)); }
  uint32_t dist_scale() const { return scale & 0xFFFF; }
  int seg_shift() const { return int((scale >> 16) & 7); }
  uint32_t mismatch(int s) const { return th[s] & 0xFFFF; }
  uint32_t fault(int s) const { return th[s] >> 16; }
};

struct DiagResult {
  uint32_t result;   // DIAG_RESULT
  uint32_t dist;
  uint32_t peak;
  uint32_t hyb;
  uint32_t ga;
};

// an accepted read, until its answer reaches dk_diag
struct DiagPending {
  int  kind;
  int  tap;
  bool dropped;
};

// a read in the request buffer of dk_ckpt
struct DiagBuffered {
  uint32_t addr;
};

// the scan of one pair, from its GA answer to its result cycle
struct DiagPair {
  uint32_t ga;
  uint32_t tm[kDiagSegments];
  uint32_t tf[kDiagSegments];
  int      hyb_tap;
  int32_t  hyb_value;
  int      origin;
  int      first;
  bool     in_run;
  bool     run_over;
  bool     found;
  int      run_start;
  int      peak_tap;
  int32_t  peak_value;
  bool     cut;
};

struct Diag {
  // registers
  uint32_t   ctrl;                 // PAIRS and POLARITY
  DiagSet    set[kDiagSets];
  uint16_t   err_cnt;
  bool       aborted;
  DiagResult result[kPairs];

  // start pulse of this cycle, from a DIAG_CTRL write in the cycle before
  bool start;
  bool start_next;

  // engine
  bool     busy;                   // BUSY in this cycle
  uint8_t  pairs;                  // selected at the start
  bool     polarity;
  DiagSet  cfg;                    // rate set taken at the start
  int      pair;                   // pair in scan
  int      kind;                   // next read to present
  int      next_tap;
  bool     issue_done;             // every read of the pair accepted
  bool     present;                // read presented in this cycle
  uint32_t present_addr;
  int      present_kind;
  int      present_tap;
  bool     accepted;               // the read presented in this cycle was accepted
  int64_t  ga_at;                  // cycle g
  int64_t  scan_at;                // cycle b, -1 while unknown
  int64_t  result_at;              // cycle e, -1 while unknown
  DiagPair now;
  std::deque<DiagPending> pending;
  int      prev_mode;
  bool     flush;                  // raised in the cycle after an abort cycle

  // dk_ckpt side: request buffer, ready and answer registers
  std::deque<DiagBuffered> buffer;
  bool     ready;
  bool     granted;                // the grant of the previous cycle was the diagnostic's
  uint32_t granted_addr;
  bool     rsp_valid;              // answer reaching dk_diag in this cycle
  uint32_t rsp_data;
  bool     rsp_next_valid;
  uint32_t rsp_next_data;

  // events reported in the next cycle
  bool done_next;
  bool error_next;
};

// ============================================================================
// Model state
// ============================================================================

struct Model::State {
  explicit State(bool ap);

  // build
  bool ap_build;
  int  lanes;
  int  echo_taps;
  int  next_taps;

  // reset synchronizer
  bool sync1;
  bool sync2;

  // control
  int64_t cycle;            // cycles since the first cycle out of reset
  int     rate;
  int     new_rate;
  int     mode;
  int     strobe_count;
  bool    flush_now;
  int     last_rate_sample;

  // transmit
  int16_t     shadow[kPairs][48];
  uint64_t    shadow_valid[kPairs];
  int64_t     last_change[kPairs];
  bool        new_set;
  uint8_t     status_ready;     // sets ready in the previous cycle, as STATUS shows them
  ThpSet      live[kPairs];
  ThpPrecoder precoder[kPairs];
  bool        full_retrain;
  bool        full_retrain_set;     // FULL entry or flush in this cycle
  bool        full_retrain_rise;    // the port rises at the end of this cycle
  TxEvents    tx_events;        // reported in the next cycle
  TxVector    tx[kTxSlots];
  int         tx_head;
  int         tx_count;

  // transmit history, newest at hist_pos
  int32_t hist[kPairs][kHistSize];
  int     hist_pos;

  // conditioning loops
  uint16_t hold_count[kPairs];
  int64_t  gain_state[kPairs];
  int64_t  dc_state[kPairs];
  int64_t  blw_state[kPairs];

  // cancellers: stored words and filter bits
  int32_t echo_word[kPairs][256];
  int32_t echo_filt[kPairs][256];
  int32_t next_word[kPairs][kAggressors][64];
  int32_t next_filt[kPairs][kAggressors][64];

  // equalizer
  int32_t ffe_word[kPairs][kFfeTaps];
  int32_t ffe_filt[kPairs][kFfeTaps];
  int32_t ffe_line[kPairs][kFfeLineSize];
  int     ffe_pos;

  // decision-feedback taps Bd[k] at index k - 1
  int32_t dfe_word[kPairs][48];

  // preset registers, stored formats, DFE tap k at index k - 1
  int32_t ffe_preset[kPairs][kFfeTaps];
  int32_t dfe_preset[kPairs][48];
  Guard   guard[kPairs];

  // adaptation histories
  DataAdapt adapt_path;

  // slicer statistics
  uint32_t mse_acc[kPairs];

  // timing
  int64_t phase_common;
  int64_t integrator;
  int64_t offset[kPairs];
  int32_t prev_y[kPairs];
  int32_t prev_d[kPairs];
  bool    prev_flagged[kPairs];

  // receive pipeline
  RxVector rx[kRxSlots];
  int      rx_head;
  int      rx_count;
  OffEvent off[kOffSlots];
  int      off_head;
  int      off_count;

  // registers
  uint32_t ctrl;
  uint32_t loop_step;
  uint32_t loop_step_live;
  uint32_t tim_step;
  uint32_t tim_step_live;
  uint32_t agc_target;
  uint32_t imp_cfg;
  uint32_t tim_limit;
  uint32_t mse_target;
  uint32_t adapt_ctrl;
  uint32_t canc_step;
  uint32_t canc_step_live;
  uint32_t ffe_step;
  uint32_t ffe_step_live;
  uint32_t sched_hold;
  uint32_t sched_settle;
  uint32_t ffe_init;
  uint32_t export_mse;
  uint32_t export_dwell;
  uint16_t export_limit_cnt;
  uint32_t sched_train;
  uint32_t guard_gain;
  uint32_t guard_ctrl;
  uint16_t guard_fail_cnt;
  uint16_t restart_cnt;
  uint32_t coef_addr;
  uint32_t coef_wdata;
  uint32_t coef_rdata;
  bool     coef_armed;
  bool     commit_pending;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint16_t underrun_cnt;
  uint16_t load_err_cnt;
  uint16_t tim_sat_cnt;
  uint16_t pair_cnt[kPairs][kPairCounters];

  // APB slave
  bool     apb_busy;
  bool     apb_write;
  uint32_t apb_offset;
  uint32_t apb_wdata;
  uint8_t  apb_strb;
  bool     apb_err;
  bool     apb_read_issued;
  int64_t  apb_read_return;

  // coefficient bus: request of this cycle, a write landing at the end of
  // this cycle, reads sampled in this cycle and answered in this cycle
  BusOp    apb_request;         // raised by dk_regs in this cycle
  BusOp    apb_raise_next;      // raised in the next cycle
  bool     apb_granted;         // the bus request of this cycle was the APB window's
  BusOp    bus_now;
  BusOp    bus_land;
  BusOp    bus_sampling;
  BusOp    bus_answer;

  // checkpoint store
  CkptUnit ckpt;
  uint32_t ckpt_inject;
  uint8_t  ckpt_stat;           // dk_ckpt events to the statistics in this cycle, as to the supervisor

  // recovery registers and counters
  uint32_t rec_ceil;
  uint32_t rec_div;
  uint32_t rec_sat;
  uint32_t rec_snap;
  uint32_t rec_verify;
  uint32_t rec_retrain;
  uint32_t rec_limit;
  uint16_t rec_cnt[kRecCounters];

  // output registers
  bool     dac_valid;
  int16_t  dac_data[kPairs][kMaxLanes];
  bool     rx_valid;
  int16_t  rx_soft[kPairs][kMaxLanes];
  uint8_t  rx_dec[kPairs][kMaxLanes];
  bool     irq;
  bool     pready;
  uint32_t prdata;
  bool     pslverr;

  // supervisor and export
  Super super;
  Recov recov;

  // cable diagnostics
  Diag diag;

  // scratch
  Events events;

  // top
  void reset();
  void step(const PortsIn& in);
  PortsOut outputs() const;

  // control and transmit
  int  strobe_period(int r) const;
  bool rate_supported(int r) const;
  bool strobe_now() const { return !flush_now && strobe_count == 0; }
  bool set_ready(int pair) const;
  uint8_t ready_at_end() const;
  void flush_clear();
  void transmit_strobe(const PortsIn& in);
  void transmit_stages();
  void load_word(const PortsIn& in);

  // receive and timing
  void receive_capture(const PortsIn& in);
  void receive_stages(const PortsIn& in);
  void stage_gain_read(RxVector& v);
  void stage_gain_write(RxVector& v);
  void stage_dc(RxVector& v);
  void stage_blw_read(RxVector& v);
  void stage_ffe(RxVector& v);
  void stage_output(const RxVector& v);
  void stage_blw_form(RxVector& v);
  void stage_report(RxVector& v);
  void stage_timing_read(RxVector& v, bool master);
  void stage_timing(RxVector& v);
  void stage_timing_report(const RxVector& v);
  int64_t replica_sum(const int32_t* filt, int taps, int source, int lane) const;

  // adaptation
  void adapt_reset();
  void adapt_flush();
  void adapt_report();
  void stage_dfe_read(RxVector& v);
  void stage_slicer(RxVector& v);
  void stage_dfe_update(const RxVector& v);
  void stage_adjoint(RxVector& v);
  void stage_adjoint_arrival(const RxVector& v);
  void stage_ffe_update(const RxVector& v);
  void canceller_updates();
  void equalizer_init();
  void guard_gain_update(const RxVector& v);
  void guard_measures_end();
  bool guard_pass() const;
  VecRecord&       record(int64_t seq) { return adapt_path.rec[seq & (kRecSlots - 1)]; }
  const VecRecord& record(int64_t seq) const { return adapt_path.rec[seq & (kRecSlots - 1)]; }
  bool window_flagged(int pair, int64_t last, int count) const;

  // registers and coefficient bus
  bool     bus_mapped(uint32_t addr) const;
  uint32_t bus_read(uint32_t addr) const;
  void     bus_write(uint32_t addr, uint32_t data);
  void     bus_sample();
  void     bus_apply();
  bool     reg_mapped(uint32_t offset) const;
  bool     reg_read_only(uint32_t offset) const;
  uint32_t reg_read(uint32_t offset) const;
  void     reg_write(uint32_t offset, uint32_t wdata, uint8_t strb);
  bool     apb_cycle(const PortsIn& in);
  void     commit_strobe();
  void     bus_request(bool strobe);
  void     count_events();
  uint32_t build_word() const;
  uint32_t snr_margin(int pair) const;
  uint16_t phase_word(int pair) const;

  // supervisor and export
  void     super_reset();
  void     super_begin(const PortsIn& in);
  void     super_end(const PortsIn& in, bool strobe);
  void     super_flush();
  Adapt    super_controls() const;
  CtlRegs  ctl_regs() const { return {adapt_ctrl, canc_step_live, ffe_step_live, rate}; }
  bool     export_condition() const;
  void     export_sample(int index);
  uint32_t super_status() const;
  int32_t  ffe_init_value() const { return int32_t(wrap_s(ffe_init, 20)); }
  bool     sched_en() const { return (adapt_ctrl >> 8) & 1u; }
  bool     rec_en() const { return (adapt_ctrl >> 9) & 1u; }
  bool     preset_en() const { return (adapt_ctrl >> 4) & 1u; }
  uint32_t ffe_hold() const { return sched_train & 0xFFFF; }
  uint32_t train_limit() const { return sched_train >> 16; }
  int      gain_min() const { return int(guard_gain & 0xFFF); }
  int      gain_max() const { return int((guard_gain >> 16) & 0xFFF); }
  bool     gain_rule() const { return guard_ctrl & 1u; }
  bool     main_rule() const { return (guard_ctrl >> 1) & 1u; }
  bool     b1_rule() const { return (guard_ctrl >> 2) & 1u; }
  uint32_t restart_limit() const { return (guard_ctrl >> 8) & 0xF; }
  int      b1_window() const { return int((guard_ctrl >> 16) & 0x3FFF); }
  bool     train_retry();
  void     tset_entry();
  void     tadp_entry();
  void     train_clear();
  bool     echo_adapt_en() const { return adapt_ctrl & 1u; }
  bool     next_adapt_en() const { return (adapt_ctrl >> 1) & 1u; }
  bool     ffe_adapt_en() const { return (adapt_ctrl >> 2) & 1u; }
  bool     dfe_adapt_en() const { return (adapt_ctrl >> 3) & 1u; }
  int      canc_q_shift() const { return canc_step_live & 0x1F; }
  int      canc_t_shift() const { return (canc_step_live >> 8) & 0x1F; }
  int      canc_d_shift() const { return (canc_step_live >> 16) & 0x1F; }
  int      ffe_start() const { return ffe_step_live & 0x1F; }
  int      ffe_floor() const { return (ffe_step_live >> 8) & 0x1F; }
  int      dfe_shift() const { return (ffe_step_live >> 16) & 0x1F; }

  // live configuration
  bool agc_en() const { return ctrl & 1u; }
  bool dc_en() const { return (ctrl >> 1) & 1u; }
  bool blw_en() const { return (ctrl >> 2) & 1u; }
  bool tim_en() const { return (ctrl >> 3) & 1u; }
  int  agc_shift() const { return loop_step_live & 0xF; }
  int  dc_shift() const { return (loop_step_live >> 8) & 0x1F; }
  int  blw_shift() const { return (loop_step_live >> 16) & 0xF; }
  int  kp_shift() const { return tim_step_live & 0x1F; }
  int  ki_shift() const { return (tim_step_live >> 8) & 0x1F; }
  int  ko_shift() const { return (tim_step_live >> 16) & 0x1F; }
  int  imp_thresh() const { return imp_cfg & 0x3FF; }
  int  imp_hold() const { return (imp_cfg >> 16) & 0xFFFF; }
  int  loss_limit() const { return tim_limit > 4 ? 4 : int(tim_limit); }

  // cable diagnostics
  void     diag_reset();
  void     diag_end();
  void     diag_arbitrate(bool bus_taken);
  void     diag_answer(uint32_t data);
  bool     diag_abort() const;
  void     diag_take(const DiagPending& read, uint32_t data);
  void     diag_finish_pair();
  void     diag_next_pair(int from);
  void     diag_write_aborted(int from);
  void     diag_present_next();
  int      diag_pair_status() const;
  bool     diag_reg_mapped(uint32_t offset) const;
  uint32_t diag_reg_read(uint32_t offset) const;
  void     diag_reg_write(uint32_t offset, uint32_t wdata, uint8_t strb);

  // recovery supervisor
  void     recov_reset();
  void     recov_begin();
  void     recov_end(const PortsIn& in, bool strobe);
  void     recov_judge(const PortsIn& in);
  void     recov_idle();
  void     recov_enter_watch();
  void     recov_enter_fr_req();
  void     recov_leave_watch();
  void     recov_snapshot_rules(const bool out[kPairs], bool ref_valid);
  bool     out_of_margin(int pair) const;
  uint32_t rec_status() const;
  uint32_t ckpt_status() const;
  uint32_t mse_ceil() const { return rec_ceil & 0x1FFF; }
  int      div_shift() const { return int((rec_ceil >> 16) & 7); }
  uint32_t div_count() const { return rec_field(rec_div, 0); }
  uint32_t ref_settle() const { return rec_field(rec_div, 16); }
  uint32_t sat_window() const { return rec_field(rec_sat, 0); }
  uint32_t sat_limit() const { return rec_field(rec_sat, 16); }
  uint32_t snap_interval() const { return rec_field(rec_snap, 0); }
  uint32_t probation() const { return rec_field(rec_snap, 16); }
  uint32_t verify_min() const { return rec_field(rec_verify, 0); }
  uint32_t verify_settle() const { return rec_field(rec_verify, 16); }
  uint32_t ack_timeout() const { return rec_field(rec_retrain, 0); }
  uint32_t readapt_len() const { return rec_field(rec_retrain, 16); }
  uint32_t flag_limit() const { return rec_field(rec_limit, 0); }
  uint32_t episode_limit() const {
    const uint32_t value = (rec_limit >> 16) & 0xFF;
    return value == 0 ? 1 : value;
  }
  static uint32_t rec_field(uint32_t reg, int shift) {
    const uint32_t value = (reg >> shift) & 0xFFFF;
    return value == 0 ? 1 : value;
  }
};

}  // namespace dk

#endif
