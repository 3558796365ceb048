// ============================================================================
// dk_regs.sv : APB4 register file and coefficient window
// ============================================================================

`include "dk_assert.svh"

module dk_regs
  import dk_pkg::*;
  import dk_regs_pkg::*;
  import dk_diag_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  ctrl_t                               ctrl_i,

  // APB4
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic [11:0]                         paddr_i,
  input  logic [31:0]                         pwdata_i,
  input  logic [3:0]                          pstrb_i,
  input  logic [2:0]                          pprot_i,
  output logic [31:0]                         prdata_o,
  output logic                                pready_o,
  output logic                                pslverr_o,

  // configuration and coefficient window
  output cfg_t                                cfg_o,
  output train_cfg_t                          train_cfg_o,
  output rec_cfg_t                            rec_cfg_o,
  output ckpt_inject_t                        ckpt_inject_o,
  output cbus_req_t                           cbus_req_o,
  input  cbus_rsp_t                           cbus_rsp_i,

  // events
  input  cond_evt_t [NumPairs-1:0]            cond_evt_i,
  input  logic [NumPairs-1:0]                 echo_sat_i,
  input  logic [NumPairs-1:0]                 next_sat_i,
  input  logic [NumPairs-1:0]                 ffe_sat_i,
  input  tx_evt_t                             tx_evt_i,
  input  logic                                rate_refused_i,
  input  logic [NumPairs-1:0]                 tloss_evt_i,
  input  logic                                tim_sat_i,
  input  logic [NumPairs-1:0]                 dfe_sat_i,
  input  exp_evt_t                            exp_evt_i,
  input  super_status_t                       super_status_i,
  input  ckpt_evt_t                           ckpt_evt_i,
  input  rec_evt_t                            rec_evt_i,
  input  diag_evt_t                           diag_evt_i,

  // status
  input  logic [NumPairs-1:0]                 thp_ready_i,
  input  logic                                full_retrain_i,
  input  logic [NumPairs-1:0][MseWidth-1:0]   mse_i,
  input  logic [NumPairs-1:0][PhaseWidth-1:0] phase_i,
  input  ckpt_status_t                        ckpt_status_i,
  input  rec_status_t                         rec_status_i,
  output logic                                irq_o,

  // cable diagnostics
  output diag_cfg_t                           diag_cfg_o,
  input  diag_result_t [NumPairs-1:0]         diag_result_i,
  input  diag_status_t                        diag_status_i
);

  // block code, major and minor version
  localparam logic [15:0] IdCode          = 16'h444B;
  localparam logic [7:0]  IdMajor         = 8'd1;
  localparam logic [7:0]  IdMinor         = 8'd0;
  localparam logic [31:0] IdValue         = {IdCode, IdMajor, IdMinor};
  localparam logic [31:0] BuildValue      = {16'(echo_taps_of(ApBuild)),
                                             8'(next_taps_of(ApBuild)),
                                             7'd0,
                                             ApBuild};
  localparam logic [31:0] LoopStepReset   = 32'h000A_1008;
  localparam logic [31:0] TimStepReset    = 32'h000E_140C;
  localparam logic [31:0] AgcTargetReset  = 32'h0000_0640;
  localparam logic [31:0] ImpCfgReset     = 32'h0040_0000;
  localparam logic [31:0] TimLimitReset   = 32'h0000_0002;
  localparam logic [31:0] MseTargetReset  = 32'h0000_0D9A;
  localparam logic [31:0] CancStepReset   = 32'h000D_0C06;
  localparam logic [31:0] FfeStepReset    = 32'h0005_0B08;
  localparam logic [31:0] SchedHoldReset  = 32'h1000_0040;
  localparam logic [31:0] SchedSetReset   = 32'h0100_0100;
  localparam logic [31:0] FfeInitReset    = 32'h0000_4000;
  localparam logic [31:0] ExpMseReset     = 32'h0000_0C00;
  localparam logic [31:0] ExpDwellReset   = 32'h0000_4000;
  localparam logic [31:0] SchedTrainReset = 32'h0100_2000;
  localparam logic [31:0] GuardGainReset  = 32'h05A0_0360;
  localparam logic [31:0] GuardCtrlReset  = 32'h0800_0307;
  localparam logic [31:0] RecCeilReset    = 32'h0000_11EC;
  localparam logic [31:0] RecDivReset     = 32'h2000_0100;
  localparam logic [31:0] RecSatReset     = 32'h0040_0400;
  localparam logic [31:0] RecSnapReset    = 32'h1000_0400;
  localparam logic [31:0] RecVerifyReset  = 32'h4000_0800;
  localparam logic [31:0] RecRetrainReset = 32'h4000_1000;
  localparam logic [31:0] RecLimitReset   = 32'h0080_2000;

  localparam logic [31:0] CtrlMask        = 32'h0000_000F;
  localparam logic [31:0] LoopStepMask    = 32'h000F_1F0F;
  localparam logic [31:0] TimStepMask     = 32'h001F_1F1F;
  localparam logic [31:0] AgcTargetMask   = 32'h0000_FFFF;
  localparam logic [31:0] ImpCfgMask      = 32'hFFFF_03FF;
  localparam logic [31:0] TimLimitMask    = 32'h0000_0007;
  localparam logic [31:0] MseTargetMask   = 32'h00FF_FFFF;
  localparam logic [31:0] AdaptCtrlMask   = 32'h0000_033F;
  localparam logic [31:0] StepMask        = 32'h001F_1F1F;
  localparam logic [31:0] SchedMask       = 32'hFFFF_FFFF;
  localparam logic [31:0] FfeInitMask     = 32'h000F_FFFF;
  localparam logic [31:0] ExpMseMask      = 32'h00FF_FFFF;
  localparam logic [31:0] ExpDwellMask    = 32'h0000_FFFF;
  localparam logic [31:0] CkptInjectMask  = 32'h07FF_3FFF;
  localparam logic [31:0] RecCeilMask     = 32'h0007_1FFF;
  localparam logic [31:0] RecWordMask     = 32'hFFFF_FFFF;
  localparam logic [31:0] RecLimitMask    = 32'h00FF_FFFF;
  localparam logic [31:0] SchedTrainMask  = 32'hFFFF_FFFF;
  localparam logic [31:0] GuardGainMask   = 32'h0FFF_0FFF;
  localparam logic [31:0] GuardCtrlMask   = 32'h3FFF_0F07;


  // ==========================================================================
  // Decode
  // ==========================================================================

  logic [11:0]  addr;
  logic         in_pair;
  logic [1:0]   pair_index;
  pair_reg_e    pair_reg;
  logic         mapped;
  logic         read_only;
  logic         in_diag;
  logic         diag_mapped;
  logic         diag_read_only;
  logic [31:0]  diag_rdata;

  assign addr       = {paddr_i[11:2], 2'b00};
  assign in_pair    = (addr >= AddrPairBase) && (addr < AddrPairEnd);
  assign pair_index = addr[7:6];
  assign pair_reg   = pair_reg_e'(addr[5:2]);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    if (in_diag) begin
      mapped    = diag_mapped;
      read_only = diag_read_only;
    end else if (in_pair) begin
      mapped    = addr[5:2] <= PairMseRef;
      read_only = !pair_counter(addr[5:2]);
    end else begin
      case (addr)
        AddrId, AddrBuild, AddrStatus, AddrLoopStepLive, AddrTimStepLive, AddrCoefRdata,
        AddrCancStepLive, AddrFfeStepLive, AddrSuperStatus, AddrCkptStatus,
        AddrRecStatus: begin
          read_only = 1'b1;
        end
        AddrCtrl, AddrCommit, AddrLoopStep, AddrTimStep, AddrAgcTarget, AddrImpCfg,
        AddrTimLimit, AddrMseTarget, AddrAdaptCtrl, AddrCancStep, AddrFfeStep,
        AddrCoefAddr, AddrCoefWdata, AddrCoefCmd, AddrIrqStatus, AddrIrqEnable,
        AddrUnderrunCnt, AddrLoadErrCnt, AddrTimSatCnt, AddrSchedHold, AddrSchedSettle,
        AddrFfeInit, AddrExportMse, AddrExportDwell, AddrExpLimitCnt, AddrCkptInject,
        AddrRecCeil, AddrRecDiv, AddrRecSat, AddrRecSnap, AddrRecVerify, AddrRecRetrain,
        AddrRecLimit, AddrEccCorrCnt, AddrEccUncorrCnt, AddrSnapDoneCnt, AddrSnapAbandonCnt,
        AddrSnapPromoteCnt, AddrRollbackCnt, AddrFastRetrainCnt, AddrFullRetrainCnt,
        AddrAckIgnoredCnt, AddrSchedTrain, AddrGuardGain, AddrGuardCtrl, AddrGuardFailCnt,
        AddrRestartCnt, AddrDiagErrCnt: begin
          read_only = 1'b0;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // APB handshake
  // ==========================================================================

  // A transfer cycle is a setup cycle or an access cycle still waiting. The
  // outcome for the next cycle is decided in it and registered. An access
  // phase with no setup cycle seen out of reset, such as a transfer begun in
  // reset, is an orphan and is answered with an error so that it cannot wait
  // forever.
  logic        xfer;
  logic        setup;
  logic        orphan;
  logic        busy_q;
  logic        done;
  logic        write;
  logic        wait_access;
  logic        error;
  logic        coef_wait;
  logic        coef_error;
  logic [31:0] read_value;

  logic        pready_q;
  logic        pslverr_q;
  logic [31:0] prdata_q;

  assign setup = psel_i && !penable_i;
  assign xfer   = setup || (psel_i && penable_i && busy_q && !pready_q);
  assign orphan = psel_i && penable_i && !busy_q && !pready_q;
  assign done  = psel_i && penable_i && pready_q;
  assign write = done && pwrite_i && !pslverr_q;

  assign wait_access = mapped && coef_wait;
  assign error       = !mapped || (pwrite_i && read_only) || coef_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      busy_q    <= setup || (busy_q && psel_i && !done);
      pready_q  <= (xfer && !wait_access) || orphan;
      pslverr_q <= (xfer && !wait_access && error) || orphan;
      prdata_q  <= (xfer && !wait_access && !error && !pwrite_i) ? read_value : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  function automatic logic [31:0] merge(input logic [31:0] value, input logic [31:0] mask);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b +: 8] = {8{pstrb_i[b]}};
    end
    return ((value & ~byte_mask) | (pwdata_i & byte_mask)) & mask;
  endfunction

  // ==========================================================================
  // Coefficient window
  // ==========================================================================

  logic [31:0] coef_addr;
  logic [31:0] coef_wdata;
  logic [31:0] coef_rdata;
  logic        commit;

  dk_coef_window #(
    .ApBuild (ApBuild)
  ) u_coef (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .strobe_i     (ctrl_i.strobe),
    .xfer_i       (xfer && mapped),
    .done_i       (done),
    .error_i      (pslverr_q),
    .write_i      (pwrite_i),
    .sel_addr_i   (addr == AddrCoefAddr),
    .sel_wdata_i  (addr == AddrCoefWdata),
    .sel_cmd_i    (addr == AddrCoefCmd),
    .sel_commit_i (addr == AddrCommit),
    .wdata_i      (pwdata_i),
    .strb_i       (pstrb_i),
    .wait_o       (coef_wait),
    .error_o      (coef_error),
    .coef_addr_o  (coef_addr),
    .coef_wdata_o (coef_wdata),
    .coef_rdata_o (coef_rdata),
    .commit_o     (commit),
    .cbus_req_o   (cbus_req_o),
    .cbus_rsp_i   (cbus_rsp_i)
  );

  // ==========================================================================
  // Control registers
  // ==========================================================================

  logic [31:0] ctrl_q;
  logic [31:0] loop_step_q;
  logic [31:0] tim_step_q;
  logic [31:0] loop_live_q;
  logic [31:0] tim_live_q;
  logic [31:0] agc_target_q;
  logic [31:0] imp_cfg_q;
  logic [31:0] tim_limit_q;
  logic [31:0] mse_target_q;
  logic [31:0] adapt_ctrl_q;
  logic [31:0] canc_step_q;
  logic [31:0] ffe_step_q;
  logic [31:0] canc_live_q;
  logic [31:0] ffe_live_q;
  logic [31:0] sched_hold_q;
  logic [31:0] sched_settle_q;
  logic [31:0] ffe_init_q;
  logic [31:0] export_mse_q;
  logic [31:0] export_dwell_q;
  logic [31:0] ckpt_inject_q;
  logic [31:0] rec_ceil_q;
  logic [31:0] rec_div_q;
  logic [31:0] rec_sat_q;
  logic [31:0] rec_snap_q;
  logic [31:0] rec_verify_q;
  logic [31:0] rec_retrain_q;
  logic [31:0] rec_limit_q;
  logic [31:0] sched_train_q;
  logic [31:0] guard_gain_q;
  logic [31:0] guard_ctrl_q;

  // a ceiling written above the limit is stored as the limit
  function automatic logic [31:0] limit_ceil(input logic [31:0] value);
    logic [31:0] result;
    result = value;
    if (value[MseCeilWidth-1:0] > MseCeilWidth'(MseCeilMax)) begin
      result[MseCeilWidth-1:0] = MseCeilWidth'(MseCeilMax);
    end
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      loop_step_q  <= LoopStepReset;
      tim_step_q   <= TimStepReset;
      loop_live_q  <= LoopStepReset;
      tim_live_q   <= TimStepReset;
      agc_target_q <= AgcTargetReset;
      imp_cfg_q    <= ImpCfgReset;
      tim_limit_q  <= TimLimitReset;
      mse_target_q   <= MseTargetReset;
      adapt_ctrl_q   <= '0;
      canc_step_q    <= CancStepReset;
      ffe_step_q     <= FfeStepReset;
      canc_live_q    <= CancStepReset;
      ffe_live_q     <= FfeStepReset;
      sched_hold_q   <= SchedHoldReset;
      sched_settle_q <= SchedSetReset;
      ffe_init_q     <= FfeInitReset;
      export_mse_q   <= ExpMseReset;
      export_dwell_q <= ExpDwellReset;
      ckpt_inject_q  <= '0;
      rec_ceil_q     <= RecCeilReset;
      rec_div_q      <= RecDivReset;
      rec_sat_q      <= RecSatReset;
      rec_snap_q     <= RecSnapReset;
      rec_verify_q   <= RecVerifyReset;
      rec_retrain_q  <= RecRetrainReset;
      rec_limit_q    <= RecLimitReset;
      sched_train_q  <= SchedTrainReset;
      guard_gain_q   <= GuardGainReset;
      guard_ctrl_q   <= GuardCtrlReset;
    end else begin
      if (commit) begin
        loop_live_q <= loop_step_q;
        tim_live_q  <= tim_step_q;
        canc_live_q <= canc_step_q;
        ffe_live_q  <= ffe_step_q;
      end
      if (write) begin
        case (addr)
          AddrCtrl:      ctrl_q       <= merge(ctrl_q, CtrlMask);
          AddrLoopStep:  loop_step_q  <= merge(loop_step_q, LoopStepMask);
          AddrTimStep:   tim_step_q   <= merge(tim_step_q, TimStepMask);
          AddrAgcTarget: agc_target_q <= merge(agc_target_q, AgcTargetMask);
          AddrImpCfg:    imp_cfg_q    <= merge(imp_cfg_q, ImpCfgMask);
          AddrTimLimit:  tim_limit_q  <= merge(tim_limit_q, TimLimitMask);
          AddrMseTarget:   mse_target_q   <= merge(mse_target_q, MseTargetMask);
          AddrAdaptCtrl:   adapt_ctrl_q   <= merge(adapt_ctrl_q, AdaptCtrlMask);
          AddrCancStep:    canc_step_q    <= merge(canc_step_q, StepMask);
          AddrFfeStep:     ffe_step_q     <= merge(ffe_step_q, StepMask);
          AddrSchedHold:   sched_hold_q   <= merge(sched_hold_q, SchedMask);
          AddrSchedSettle: sched_settle_q <= merge(sched_settle_q, SchedMask);
          AddrFfeInit:     ffe_init_q     <= merge(ffe_init_q, FfeInitMask);
          AddrExportMse:   export_mse_q   <= merge(export_mse_q, ExpMseMask);
          AddrExportDwell: export_dwell_q <= merge(export_dwell_q, ExpDwellMask);
          AddrCkptInject:  ckpt_inject_q  <= merge(ckpt_inject_q, CkptInjectMask);
          AddrRecCeil:     rec_ceil_q     <= limit_ceil(merge(rec_ceil_q, RecCeilMask));
          AddrRecDiv:      rec_div_q      <= merge(rec_div_q, RecWordMask);
          AddrRecSat:      rec_sat_q      <= merge(rec_sat_q, RecWordMask);
          AddrRecSnap:     rec_snap_q     <= merge(rec_snap_q, RecWordMask);
          AddrRecVerify:   rec_verify_q   <= merge(rec_verify_q, RecWordMask);
          AddrRecRetrain:  rec_retrain_q  <= merge(rec_retrain_q, RecWordMask);
          AddrRecLimit:    rec_limit_q    <= merge(rec_limit_q, RecLimitMask);
          AddrSchedTrain:  sched_train_q  <= merge(sched_train_q, SchedTrainMask);
          AddrGuardGain:   guard_gain_q   <= merge(guard_gain_q, GuardGainMask);
          AddrGuardCtrl:   guard_ctrl_q   <= merge(guard_ctrl_q, GuardCtrlMask);
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    cfg_o              = '0;
    cfg_o.agc_en       = ctrl_q[0];
    cfg_o.dc_en        = ctrl_q[1];
    cfg_o.blw_en       = ctrl_q[2];
    cfg_o.tim_en       = ctrl_q[3];
    cfg_o.agc_shift    = loop_live_q[3:0];
    cfg_o.dc_shift     = loop_live_q[12:8];
    cfg_o.blw_shift    = loop_live_q[19:16];
    cfg_o.agc_target   = agc_target_q[15:0];
    cfg_o.imp_thresh   = imp_cfg_q[9:0];
    cfg_o.imp_hold     = imp_cfg_q[31:16];
    cfg_o.tim_kp_shift = tim_live_q[4:0];
    cfg_o.tim_ki_shift = tim_live_q[12:8];
    cfg_o.tim_ko_shift = tim_live_q[20:16];
    cfg_o.tim_limit    = tim_limit_q[2:0];
    cfg_o.mse_target   = mse_target_q[23:0];
    cfg_o.echo_en      = adapt_ctrl_q[0];
    cfg_o.next_en      = adapt_ctrl_q[1];
    cfg_o.ffe_en       = adapt_ctrl_q[2];
    cfg_o.dfe_en       = adapt_ctrl_q[3];
    cfg_o.sched_en     = adapt_ctrl_q[8];
    cfg_o.canc_q_shift = canc_live_q[4:0];
    cfg_o.canc_t_shift = canc_live_q[12:8];
    cfg_o.canc_d_shift = canc_live_q[20:16];
    cfg_o.ffe_start    = ffe_live_q[4:0];
    cfg_o.ffe_floor    = ffe_live_q[12:8];
    cfg_o.dfe_shift    = ffe_live_q[20:16];
    cfg_o.holdoff      = sched_hold_q[15:0];
    cfg_o.anneal       = sched_hold_q[31:16];
    cfg_o.q_settle     = sched_settle_q[15:0];
    cfg_o.t_settle     = sched_settle_q[31:16];
    cfg_o.ffe_init     = ffe_init_q[19:0];
    cfg_o.export_mse   = export_mse_q[23:0];
    cfg_o.export_dwell = export_dwell_q[15:0];
  end

  always_comb begin
    rec_cfg_o               = '0;
    rec_cfg_o.rec_en        = adapt_ctrl_q[9];
    rec_cfg_o.mse_ceil      = rec_ceil_q[MseCeilWidth-1:0];
    rec_cfg_o.div_shift     = rec_ceil_q[18:16];
    rec_cfg_o.div_count     = rec_div_q[15:0];
    rec_cfg_o.ref_settle    = rec_div_q[31:16];
    rec_cfg_o.sat_window    = rec_sat_q[15:0];
    rec_cfg_o.sat_limit     = rec_sat_q[31:16];
    rec_cfg_o.snap_interval = rec_snap_q[15:0];
    rec_cfg_o.probation     = rec_snap_q[31:16];
    rec_cfg_o.verify        = rec_verify_q[15:0];
    rec_cfg_o.verify_settle = rec_verify_q[31:16];
    rec_cfg_o.ack_timeout   = rec_retrain_q[15:0];
    rec_cfg_o.readapt       = rec_retrain_q[31:16];
    rec_cfg_o.flag_limit    = rec_limit_q[15:0];
    rec_cfg_o.episode_limit = rec_limit_q[23:16];
  end

  always_comb begin
    train_cfg_o               = '0;
    train_cfg_o.preset_en     = adapt_ctrl_q[4];
    train_cfg_o.ffe_pc        = adapt_ctrl_q[5];
    train_cfg_o.ffe_hold      = sched_train_q[15:0];
    train_cfg_o.train_limit   = sched_train_q[31:16];
    train_cfg_o.gain_en       = guard_ctrl_q[0];
    train_cfg_o.main_en       = guard_ctrl_q[1];
    train_cfg_o.b1_en         = guard_ctrl_q[2];
    train_cfg_o.restart_limit = guard_ctrl_q[11:8];
    train_cfg_o.b1_window     = guard_ctrl_q[29:16];
    train_cfg_o.gain_min      = guard_gain_q[11:0];
    train_cfg_o.gain_max      = guard_gain_q[27:16];
  end

  always_comb begin
    ckpt_inject_o            = '0;
    ckpt_inject_o.en         = ckpt_inject_q[0];
    ckpt_inject_o.double_bit = ckpt_inject_q[1];
    ckpt_inject_o.bit_a      = ckpt_inject_q[7:2];
    ckpt_inject_o.bit_b      = ckpt_inject_q[13:8];
    ckpt_inject_o.index      = ckpt_inject_q[26:16];
  end

  // ==========================================================================
  // Cable diagnostics
  // ==========================================================================

  dk_diag_regs #(
    .ApBuild(ApBuild)
  ) u_diag_regs (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .addr_i     (addr),
    .write_i    (write),
    .wdata_i    (pwdata_i),
    .strb_i     (pstrb_i),
    .hit_o      (in_diag),
    .mapped_o   (diag_mapped),
    .read_only_o(diag_read_only),
    .rdata_o    (diag_rdata),
    .cfg_o      (diag_cfg_o),
    .result_i   (diag_result_i),
    .status_i   (diag_status_i)
  );

  // ==========================================================================
  // Statistics and interrupts
  // ==========================================================================

  logic [31:0] stats_rdata;

  dk_stats u_stats (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (ctrl_i.flush),
    .write_i       (write),
    .addr_i        (addr),
    .wdata_i       (pwdata_i[IrqBits-1:0]),
    .strb_i        (pstrb_i),
    .cond_evt_i    (cond_evt_i),
    .echo_sat_i    (echo_sat_i),
    .next_sat_i    (next_sat_i),
    .ffe_sat_i     (ffe_sat_i),
    .dfe_sat_i     (dfe_sat_i),
    .tx_evt_i      (tx_evt_i),
    .rate_refused_i(rate_refused_i),
    .tloss_evt_i   (tloss_evt_i),
    .tim_sat_i     (tim_sat_i),
    .exp_evt_i     (exp_evt_i),
    .ckpt_evt_i    (ckpt_evt_i),
    .rec_evt_i     (rec_evt_i),
    .diag_evt_i    (diag_evt_i),
    .rdata_o       (stats_rdata),
    .irq_o         (irq_o)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [31:0] status;
  logic [31:0] super_status;
  logic [31:0] ckpt_status;
  logic [31:0] rec_status;
  logic signed [NumPairs-1:0][MseWidth:0]   margin_diff;
  logic        [NumPairs-1:0][MseWidth-1:0] margin;

  // SNR margin of every pair, from the live MSE and target
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      margin_diff[p] = $signed({1'b0, mse_target_q[MseWidth-1:0]}) - $signed({1'b0, mse_i[p]});
      margin[p]      = MseWidth'(sat_s(wide_t'($signed(margin_diff[p])), MseWidth));
    end
  end

  assign status       = {23'd0, full_retrain_i, thp_ready_i, ctrl_i.mode, ctrl_i.rate};
  assign super_status = {12'd0, super_status_i.limited, super_status_i.aborted,
                         super_status_i.done, super_status_i.active, 3'd0,
                         super_status_i.ffe_shift, 5'd0, super_status_i.phase};
  assign ckpt_status  = {26'd0, ckpt_status_i.rb_busy, ckpt_status_i.snap_busy,
                         ckpt_status_i.bank[1], ckpt_status_i.bank[0]};
  assign rec_status   = {27'd0, rec_status_i.ref_valid, rec_status_i.episode,
                         rec_status_i.state};

  always_comb begin
    read_value = '0;
    if (in_diag) begin
      read_value = diag_rdata;
    end else if (in_pair) begin
      case (pair_reg)
        PairMse:       read_value = 32'(mse_i[pair_index]);
        PairSnrMargin: read_value = 32'(margin[pair_index]);
        PairPhase:     read_value = 32'(phase_i[pair_index]);
        PairMseRef:    read_value = 32'(rec_status_i.mse_ref[pair_index]);
        default:       read_value = stats_rdata;
      endcase
    end else begin
      case (addr)
        AddrId:           read_value = IdValue;
        AddrBuild:        read_value = BuildValue;
        AddrStatus:       read_value = status;
        AddrCtrl:         read_value = ctrl_q;
        AddrLoopStep:     read_value = loop_step_q;
        AddrTimStep:      read_value = tim_step_q;
        AddrLoopStepLive: read_value = loop_live_q;
        AddrTimStepLive:  read_value = tim_live_q;
        AddrAgcTarget:    read_value = agc_target_q;
        AddrImpCfg:       read_value = imp_cfg_q;
        AddrTimLimit:     read_value = tim_limit_q;
        AddrMseTarget:    read_value = mse_target_q;
        AddrAdaptCtrl:    read_value = adapt_ctrl_q;
        AddrCancStep:     read_value = canc_step_q;
        AddrFfeStep:      read_value = ffe_step_q;
        AddrCancStepLive: read_value = canc_live_q;
        AddrFfeStepLive:  read_value = ffe_live_q;
        AddrSchedHold:    read_value = sched_hold_q;
        AddrSchedSettle:  read_value = sched_settle_q;
        AddrFfeInit:      read_value = ffe_init_q;
        AddrExportMse:    read_value = export_mse_q;
        AddrExportDwell:  read_value = export_dwell_q;
        AddrSuperStatus:  read_value = super_status;
        AddrCoefAddr:     read_value = coef_addr;
        AddrCoefWdata:    read_value = coef_wdata;
        AddrCoefRdata:    read_value = coef_rdata;
        AddrCkptStatus:   read_value = ckpt_status;
        AddrCkptInject:   read_value = ckpt_inject_q;
        AddrRecStatus:    read_value = rec_status;
        AddrRecCeil:      read_value = rec_ceil_q;
        AddrRecDiv:       read_value = rec_div_q;
        AddrRecSat:       read_value = rec_sat_q;
        AddrRecSnap:      read_value = rec_snap_q;
        AddrRecVerify:    read_value = rec_verify_q;
        AddrRecRetrain:   read_value = rec_retrain_q;
        AddrRecLimit:     read_value = rec_limit_q;
        AddrSchedTrain:   read_value = sched_train_q;
        AddrGuardGain:    read_value = guard_gain_q;
        AddrGuardCtrl:    read_value = guard_ctrl_q;
        default:          read_value = stats_rdata;
      endcase
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */

`ifndef SYNTHESIS
  // APB4 master behaviour that the slave relies on
  m_setup_to_access : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_i && !penable_i) |=> (psel_i && penable_i));
  m_enable_with_select : assume property (@(posedge clk_i) disable iff (!rst_ni)
    penable_i |-> psel_i);
  m_stable_in_transfer : assume property (@(posedge clk_i) disable iff (!rst_ni)
    (psel_i && !(penable_i && pready_o)) |=> $stable({paddr_i, pwrite_i, pwdata_i, pstrb_i}));
`endif

  `DK_ASSERT(a_ready_in_access, pready_o |-> (psel_i && penable_i), clk_i, rst_ni)
  `DK_ASSERT(a_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `DK_ASSERT(a_rdata_with_ready, (prdata_o != '0) |-> pready_o, clk_i, rst_ni)
  `DK_ASSERT(a_orphan_answered, orphan |=> (pready_o && pslverr_o), clk_i, rst_ni)
  `DK_ASSERT(a_access_answered, (psel_i && penable_i && !pready_o) |-> (busy_q || orphan),
             clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
