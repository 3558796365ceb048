// ============================================================================
// dk_regs_pkg.sv : register map, counters and interrupt bits
// ============================================================================

package dk_regs_pkg;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrCtrl = 12'h00C;
  localparam logic [11:0] AddrCommit = 12'h010;
  localparam logic [11:0] AddrLoopStep = 12'h014;
  localparam logic [11:0] AddrTimStep = 12'h018;
  localparam logic [11:0] AddrLoopStepLive = 12'h01C;
  localparam logic [11:0] AddrTimStepLive = 12'h020;
  localparam logic [11:0] AddrAgcTarget = 12'h024;
  localparam logic [11:0] AddrImpCfg = 12'h028;
  localparam logic [11:0] AddrTimLimit = 12'h02C;
  localparam logic [11:0] AddrMseTarget = 12'h030;
  localparam logic [11:0] AddrAdaptCtrl = 12'h034;
  localparam logic [11:0] AddrCancStep = 12'h038;
  localparam logic [11:0] AddrFfeStep = 12'h03C;
  localparam logic [11:0] AddrCoefAddr = 12'h040;
  localparam logic [11:0] AddrCoefWdata = 12'h044;
  localparam logic [11:0] AddrCoefRdata = 12'h048;
  localparam logic [11:0] AddrCoefCmd = 12'h04C;
  localparam logic [11:0] AddrIrqStatus = 12'h050;
  localparam logic [11:0] AddrIrqEnable = 12'h054;
  localparam logic [11:0] AddrCancStepLive = 12'h058;
  localparam logic [11:0] AddrFfeStepLive = 12'h05C;
  localparam logic [11:0] AddrUnderrunCnt = 12'h060;
  localparam logic [11:0] AddrLoadErrCnt = 12'h064;
  localparam logic [11:0] AddrTimSatCnt = 12'h068;
  localparam logic [11:0] AddrSchedHold = 12'h070;
  localparam logic [11:0] AddrSchedSettle = 12'h074;
  localparam logic [11:0] AddrFfeInit = 12'h078;
  localparam logic [11:0] AddrExportMse = 12'h07C;
  localparam logic [11:0] AddrExportDwell = 12'h080;
  localparam logic [11:0] AddrSuperStatus = 12'h084;
  localparam logic [11:0] AddrExpLimitCnt = 12'h088;
  localparam logic [11:0] AddrCkptStatus = 12'h08C;
  localparam logic [11:0] AddrCkptInject = 12'h090;
  localparam logic [11:0] AddrRecStatus = 12'h094;
  localparam logic [11:0] AddrRecCeil = 12'h098;
  localparam logic [11:0] AddrRecDiv = 12'h09C;
  localparam logic [11:0] AddrRecSat = 12'h0A0;
  localparam logic [11:0] AddrRecSnap = 12'h0A4;
  localparam logic [11:0] AddrRecVerify = 12'h0A8;
  localparam logic [11:0] AddrRecRetrain = 12'h0AC;
  localparam logic [11:0] AddrRecLimit = 12'h0B0;
  localparam logic [11:0] AddrEccCorrCnt = 12'h0B4;
  localparam logic [11:0] AddrEccUncorrCnt = 12'h0B8;
  localparam logic [11:0] AddrSnapDoneCnt = 12'h0BC;
  localparam logic [11:0] AddrSnapAbandonCnt = 12'h0C0;
  localparam logic [11:0] AddrSnapPromoteCnt = 12'h0C4;
  localparam logic [11:0] AddrRollbackCnt = 12'h0C8;
  localparam logic [11:0] AddrFastRetrainCnt = 12'h0CC;
  localparam logic [11:0] AddrFullRetrainCnt = 12'h0D0;
  localparam logic [11:0] AddrAckIgnoredCnt = 12'h0D4;
  localparam logic [11:0] AddrSchedTrain = 12'h0D8;
  localparam logic [11:0] AddrGuardGain = 12'h0DC;
  localparam logic [11:0] AddrGuardCtrl = 12'h0E0;
  localparam logic [11:0] AddrGuardFailCnt = 12'h0E4;
  localparam logic [11:0] AddrRestartCnt = 12'h0E8;
  localparam logic [11:0] AddrDiagCtrl = 12'h0F0;
  localparam logic [11:0] AddrDiagStatus = 12'h0F4;
  localparam logic [11:0] AddrDiagErrCnt = 12'h0F8;

  localparam logic [11:0] AddrPairBase = 12'h100;
  localparam logic [11:0] AddrPairEnd = 12'h200;

  // diagnostic results per pair and settings per rate
  localparam logic [11:0] AddrDiagResultBase = 12'h200;
  localparam logic [11:0] AddrDiagResultEnd = 12'h280;
  localparam logic [11:0] AddrDiagRateBase = 12'h300;
  localparam logic [11:0] AddrDiagRateEnd = 12'h3C0;

  // pair registers, word index inside the pair block
  typedef enum logic [3:0] {
    PairSatCond    = 4'd0,
    PairSatEcho    = 4'd1,
    PairSatNext    = 4'd2,
    PairSatFfe     = 4'd3,
    PairClipCnt    = 4'd4,
    PairImpCnt     = 4'd5,
    PairAdcMissCnt = 4'd6,
    PairAdcOffCnt  = 4'd7,
    PairTlossCnt   = 4'd8,
    PairMse        = 4'd9,
    PairSnrMargin  = 4'd10,
    PairPhase      = 4'd11,
    PairSatDfe     = 4'd12,
    PairMseRef     = 4'd13
  } pair_reg_e;

  localparam int unsigned PairRegs = 14;
  localparam int unsigned CountWidth = 16;

  function automatic logic pair_counter(input logic [3:0] index);
    return (index < PairMse) || (index == PairSatDfe);
  endfunction

  // ==========================================================================
  // Interrupts and recovery counters
  // ==========================================================================

  // interrupt status bits
  localparam int unsigned IrqAdcMissing = 0;
  localparam int unsigned IrqAdcOffstrobe = 1;
  localparam int unsigned IrqUnderrun = 2;
  localparam int unsigned IrqLoadError = 3;
  localparam int unsigned IrqThpIncomplete = 4;
  localparam int unsigned IrqRateRefused = 5;
  localparam int unsigned IrqTimingLoss = 6;
  localparam int unsigned IrqSaturation = 7;
  localparam int unsigned IrqExportDone = 8;
  localparam int unsigned IrqExportAbort = 9;
  localparam int unsigned IrqEccCorrected = 10;
  localparam int unsigned IrqEccUncorrected = 11;
  localparam int unsigned IrqSnapPromoted = 12;
  localparam int unsigned IrqSnapAbandoned = 13;
  localparam int unsigned IrqRollback = 14;
  localparam int unsigned IrqFastRetrain = 15;
  localparam int unsigned IrqFullRetrain = 16;
  localparam int unsigned IrqAckIgnored = 17;
  localparam int unsigned IrqRestart = 18;
  localparam int unsigned IrqDiagDone = 19;
  localparam int unsigned IrqBits = 20;

  // recovery and checkpoint counters in address order from ECC_CORR_CNT
  typedef enum logic [3:0] {
    CountEccCorrected     = 4'd0,
    CountEccUncorrectable = 4'd1,
    CountSnapDone         = 4'd2,
    CountSnapAbandon      = 4'd3,
    CountSnapPromote      = 4'd4,
    CountRollback         = 4'd5,
    CountFastRetrain      = 4'd6,
    CountFullRetrain      = 4'd7,
    CountAckIgnored       = 4'd8
  } rec_count_e;

  localparam int unsigned RecCounts = 9;

endpackage
