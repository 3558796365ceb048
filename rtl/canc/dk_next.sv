// ============================================================================
// dk_next.sv : near-end crosstalk cancellers of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_next
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes    = lanes_of(ApBuild),
  localparam int unsigned HistLen  = hist_len_of(ApBuild),
  localparam int unsigned NextTaps = next_taps_of(ApBuild)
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
  input  logic [NumAggressor-1:0][HistLen-1:0][DacWidth-1:0]   hist_i,

  // replicas
  output logic                                                 rep_valid_o,
  output logic [NumAggressor-1:0][Lanes-1:0][ReplicaWidth-1:0] rep_o,
  output logic                                                 sat_evt_o,

  // coefficient bus
  input  cbus_req_t                                            cbus_req_i,
  output cbus_rsp_t                                            cbus_rsp_o
);

  localparam int unsigned EvtDepth = RxLatency - ReplicaLatency;

  // ==========================================================================
  // Coefficients
  // ==========================================================================

  logic [NumAggressor-1:0][NextTaps-1:0][CancFiltWidth-1:0] filt;

  dk_canc_coef #(
    .Sets      (NumAggressor),
    .Taps      (NextTaps),
    .SetStride (int'(CbusNextStride)),
    .Base      (CbusNextBase)
  ) u_coef (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pair_i     (pair_i),
    .cbus_req_i (cbus_req_i),
    .cbus_rsp_o (cbus_rsp_o),
    .filt_o     (filt)
  );

  // ==========================================================================
  // Cancellers
  // ==========================================================================

  logic [NumAggressor-1:0] rep_valid;
  logic [NumAggressor-1:0] rep_sat;

  for (genvar j = 0; j < NumAggressor; j++) begin : g_canc
    dk_canc_fir #(
      .ApBuild (ApBuild),
      .Taps    (NextTaps)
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

  assign rep_valid_o = &rep_valid;

  // ==========================================================================
  // Saturation event
  // ==========================================================================

  // A flush clears the line, and the bit leaving in the flush cycle itself is
  // masked because the flush is not known a cycle ahead.
  logic [EvtDepth-1:0] evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else if (ctrl_i.flush) begin
      evt_q <= '0;
    end else begin
      evt_q <= {evt_q[EvtDepth-2:0], rep_valid_o && (|rep_sat)};
    end
  end

  assign sat_evt_o = evt_q[EvtDepth-1] && !ctrl_i.flush;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_cancellers_aligned, rep_valid == {NumAggressor{rep_valid[0]}}, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_rep_valid_known, rep_valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_rep_known, rep_valid_o |-> !$isunknown(rep_o), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, sat_evt_o, clk_i, rst_ni)

endmodule
