// ============================================================================
// dk_next.sv : near-end crosstalk cancellers of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_next
  import dk_pkg::*;
#(
  parameter bit          ApBuild    = 1'b0,
  parameter int unsigned NextTaps   = next_taps_of(ApBuild),
  // the echo window sets the length of the aggressor histories
  parameter int unsigned EchoTaps   = echo_taps_of(ApBuild),
  // one canceller per aggressor, fewer only in a reduced layout
  parameter int unsigned Cancellers = NumAggressor,
  localparam int unsigned Lanes     = lanes_of(ApBuild),
  localparam int unsigned HistLen   = EchoTaps + canc_offset_max(ApBuild) + Lanes - 1,
  localparam int unsigned BlockTaps = NextTaps / CancBlocks
) (
  input  logic                                                 clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ctrl_t                                                ctrl_i,
  input  logic [1:0]                                           pair_i,

  // aggressor histories
  input  logic                                                 hist_valid_i,
  input  logic [Cancellers-1:0][HistLen-1:0][DacWidth-1:0]     hist_i,

  // replicas
  output logic                                                 rep_valid_o,
  output logic [Cancellers-1:0][Lanes-1:0][ReplicaWidth-1:0]   rep_o,
  output logic                                                 sat_evt_o,

  // adaptation: the pair's canceller output and adjoint error
  input  adapt_t                                               adapt_i,
  input  adj_err_t                                             adj_i,
  input  logic                                                 canc_valid_i,
  input  mode_e                                                canc_mode_i,
  input  flags_t                                               canc_flags_i,
  input  logic [Lanes-1:0][CancWidth-1:0]                      canc_data_i,

  // coefficient bus
  input  cbus_req_t                                            cbus_req_i,
  output cbus_rsp_t                                            cbus_rsp_o
);

  localparam int unsigned EvtDepth    = RxLatency - ReplicaLatency;
  localparam int unsigned BlockWidth  = $clog2(CancBlocks);
  localparam int unsigned OffsetCount = canc_offset_count(ApBuild);
  localparam int unsigned OffsetBits  = (OffsetCount > 1) ? $clog2(OffsetCount) : 1;

  // ==========================================================================
  // Coefficients
  // ==========================================================================

  logic [Cancellers-1:0][NextTaps-1:0][CancFiltWidth-1:0]         filt;
  logic                                                           upd_apply;
  logic [BlockWidth-1:0]                                          upd_block;
  logic [Cancellers-1:0][BlockTaps-1:0][CancGradWidth-1:0]        upd_grad;
  logic                                                           upd_sat;

  dk_canc_coef #(
    .Sets      (Cancellers),
    .Taps      (NextTaps),
    .SetStride (int'(CbusNextStride)),
    .Base      (CbusNextBase)
  ) u_coef (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pair_i      (pair_i),
    .cbus_req_i  (cbus_req_i),
    .cbus_rsp_o  (cbus_rsp_o),
    .filt_o      (filt),
    .upd_valid_i (upd_apply),
    .upd_block_i (upd_block),
    .upd_shift_i (adapt_i.canc_shift),
    .upd_grad_i  (upd_grad),
    .upd_sat_o   (upd_sat)
  );

  // ==========================================================================
  // Cancellers
  // ==========================================================================

  logic [Cancellers-1:0] rep_valid;
  logic [Cancellers-1:0] rep_sat;

  for (genvar j = 0; j < Cancellers; j++) begin : g_canc
    dk_canc_fir #(
      .ApBuild (ApBuild),
      .Taps    (NextTaps),
      .HistLen (HistLen)
    ) u_fir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i),
      .hist_valid_i (hist_valid_i),
      .hist_i       (hist_i[j]),
      .filt_i       (filt[j]),
      .rep_valid_o  (rep_valid[j]),
      .rep_o        (rep_o[j]),
      .rep_sat_o    (rep_sat[j])
    );
  end : g_canc

  // the three replicas move in step, so one valid bit stands for all
  assign rep_valid_o = rep_valid[0];

  // ==========================================================================
  // Adaptation
  // ==========================================================================

  logic [BlockWidth-1:0]           block;
  logic [BlockWidth-1:0]           rd_block;
  logic [OffsetBits-1:0]           rd_offset;
  logic [Lanes-1:0][CancWidth-1:0] mul_err;
  logic                            upd_flagged;

  dk_canc_rr u_rr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .block_o (block)
  );

  dk_canc_err #(
    .ApBuild (ApBuild)
  ) u_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl_i),
    .adapt_i       (adapt_i),
    .enable_i      (adapt_i.next_en),
    .block_i       (block),
    .quiet_valid_i (canc_valid_i),
    .quiet_mode_i  (canc_mode_i),
    .quiet_flags_i (canc_flags_i),
    .quiet_data_i  (canc_data_i),
    .adj_i         (adj_i),
    .rd_block_o    (rd_block),
    .rd_offset_o   (rd_offset),
    .mul_err_o     (mul_err),
    .wr_block_o    (upd_block),
    .wr_apply_o    (upd_apply),
    .wr_flagged_o  (upd_flagged)
  );

  for (genvar j = 0; j < Cancellers; j++) begin : g_lms
    dk_canc_lms #(
      .ApBuild (ApBuild),
      .Taps    (NextTaps),
      .HistLen (HistLen)
    ) u_lms (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hist_i      (hist_i[j]),
      .rd_block_i  (rd_block),
      .rd_offset_i (rd_offset),
      .mul_err_i   (mul_err),
      .grad_o      (upd_grad[j])
    );
  end : g_lms

  // ==========================================================================
  // Saturation event
  // ==========================================================================

  // Update saturations join the event in the cycle after their write. A
  // flush clears the line. The bit leaving in the flush cycle itself is
  // masked by the statistics and the supervisor, because the flush is not
  // known a cycle ahead and the event leaves from a register.
  logic [EvtDepth-2:0] evt_q;
  logic                sat_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else if (ctrl_i.flush) begin
      evt_q <= '0;
    end else begin
      evt_q <= {evt_q[EvtDepth-3:0], rep_valid_o && (|rep_sat)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_evt_q <= 1'b0;
    end else begin
      sat_evt_q <= (evt_q[EvtDepth-2] && !ctrl_i.flush) || upd_sat;
    end
  end

  assign sat_evt_o = sat_evt_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  dk_canc_rr_check #(
    .ApBuild (ApBuild)
  ) u_rr_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (ctrl_i.flush),
    .rate_i        (ctrl_i.rate),
    .enable_i      (adapt_i.next_en),
    .quiet_sel_i   (adapt_i.canc_quiet),
    .quiet_valid_i (canc_valid_i),
    .quiet_mode_i  (canc_mode_i),
    .quiet_flags_i (canc_flags_i),
    .adj_valid_i   (adj_i.valid),
    .adj_flag_i    (adj_i.flag),
    .upd_apply_i   (upd_apply),
    .upd_block_i   (upd_block)
  );

  `DK_ASSERT(a_flagged_no_update, upd_flagged |=> u_coef.coef_q == $past(u_coef.bus_only),
             clk_i, rst_ni)
`endif

  // the bus map holds one coefficient set per aggressor
  if (Cancellers < 1 || Cancellers > NumAggressor) begin : g_cancellers_check
    $error("dk_next: the canceller count must lie between one and the aggressor count");
  end

  `DK_ASSERT(a_cancellers_aligned, rep_valid == {Cancellers{rep_valid[0]}}, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_rep_valid_known, rep_valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_rep_known, rep_valid_o |-> !$isunknown(rep_o), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, sat_evt_o, clk_i, rst_ni)

endmodule
