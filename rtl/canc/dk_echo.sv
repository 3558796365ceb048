// ============================================================================
// dk_echo.sv : transmit history, echo canceller and subtraction
// ============================================================================

`include "dk_assert.svh"

module dk_echo
  import dk_pkg::*;
#(
  parameter bit          ApBuild   = 1'b0,
  parameter int unsigned EchoTaps  = echo_taps_of(ApBuild),
  localparam int unsigned Lanes     = lanes_of(ApBuild),
  localparam int unsigned HistLen   = EchoTaps + canc_offset_max(ApBuild) + Lanes - 1,
  localparam int unsigned BlockTaps = EchoTaps / CancBlocks
) (
  input  logic                                             clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ctrl_t                                            ctrl_i,
  input  logic [1:0]                                       pair_i,

  // transmit history
  input  logic                                             hist_valid_i,
  input  logic [Lanes-1:0][DacWidth-1:0]                   hist_code_i,
  output logic [HistLen-1:0][DacWidth-1:0]                 hist_o,

  // conditioned samples and NEXT replicas
  input  logic                                             cond_valid_i,
  input  mode_e                                            cond_mode_i,
  input  flags_t                                           cond_flags_i,
  input  logic [Lanes-1:0][SampleWidth-1:0]                cond_data_i,
  input  logic                                             next_valid_i,
  input  logic [NumAggressor-1:0][Lanes-1:0][ReplicaWidth-1:0] next_i,

  // canceller output
  output logic                                             canc_valid_o,
  output mode_e                                            canc_mode_o,
  output flags_t                                           canc_flags_o,
  output logic [Lanes-1:0][CancWidth-1:0]                  canc_data_o,
  output logic                                             sat_evt_o,

  // adaptation
  input  adapt_t                                           adapt_i,
  input  adj_err_t                                         adj_i,

  // coefficient bus
  input  cbus_req_t                                        cbus_req_i,
  output cbus_rsp_t                                        cbus_rsp_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned ScaleShift    = CancFrac - SampleFrac;
  localparam int unsigned EchoDiffWidth = ReplicaWidth + 1;
  localparam int unsigned NextSumWidth  = ReplicaWidth + 2;
  localparam int unsigned DiffWidth     = ReplicaWidth + 3;
  localparam int unsigned EvtDepth      = RxLatency - CancLatency + 1;
  localparam int unsigned OffsetCount   = canc_offset_count(ApBuild);
  localparam int unsigned OffsetBits    = (OffsetCount > 1) ? $clog2(OffsetCount) : 1;

  localparam logic [CancWidth-1:0] CancMax = {1'b0, {(CancWidth-1){1'b1}}};
  localparam logic [CancWidth-1:0] CancMin = {1'b1, {(CancWidth-1){1'b0}}};

  // ==========================================================================
  // Transmit history
  // ==========================================================================

  logic [HistLen-1:0][DacWidth-1:0] hist_q;
  logic [Lanes-1:0][DacWidth-1:0]   hist_new;

  // newest lane lands at index 0
  for (genvar l = 0; l < Lanes; l++) begin : g_hist_new
    assign hist_new[l] = hist_code_i[Lanes-1-l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else if (ctrl_i.flush) begin
      hist_q <= '0;
    end else if (hist_valid_i) begin
      hist_q <= {hist_q[HistLen-Lanes-1:0], hist_new};
    end
  end

  assign hist_o = hist_q;

  // ==========================================================================
  // Coefficients and replica
  // ==========================================================================

  logic [0:0][EchoTaps-1:0][CancFiltWidth-1:0] filt;
  logic                                        upd_apply;
  logic [$clog2(CancBlocks)-1:0]               upd_block;
  logic [0:0][BlockTaps-1:0][CancGradWidth-1:0] upd_grad;
  logic                                        upd_sat;
  logic                                        rep_valid;
  logic [Lanes-1:0][ReplicaWidth-1:0]          rep;
  logic                                        rep_sat;

  dk_canc_coef #(
    .Sets      (1),
    .Taps      (EchoTaps),
    .SetStride (int'(CbusNextBase) - int'(CbusEchoBase)),
    .Base      (CbusEchoBase)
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

  dk_canc_fir #(
    .ApBuild (ApBuild),
    .Taps    (EchoTaps),
    .HistLen (HistLen)
  ) u_fir (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctrl_i       (ctrl_i),
    .hist_valid_i (hist_valid_i),
    .hist_i       (hist_q),
    .filt_i       (filt[0]),
    .rep_valid_o  (rep_valid),
    .rep_o        (rep),
    .rep_sat_o    (rep_sat)
  );

  // ==========================================================================
  // Subtraction, first stage
  // ==========================================================================

  // Replicas of vectors sent before the last reset or flush are zero. The
  // first receive vectors after either have no history write of their own,
  // so an absent replica counts as zero.
  logic [Lanes-1:0][EchoDiffWidth-1:0] echo_diff_d;
  logic [Lanes-1:0][NextSumWidth-1:0]  next_sum_d;

  for (genvar l = 0; l < Lanes; l++) begin : g_stage1
    logic [ReplicaWidth-1:0] echo_term;
    logic [ReplicaWidth-1:0] next_term [NumAggressor];

    assign echo_term = rep_valid ? rep[l] : '0;
    for (genvar j = 0; j < NumAggressor; j++) begin : g_next
      assign next_term[j] = next_valid_i ? next_i[j][l] : '0;
    end

    assign echo_diff_d[l] = (EchoDiffWidth'($signed(cond_data_i[l])) <<< ScaleShift)
                          - EchoDiffWidth'($signed(echo_term));
    assign next_sum_d[l]  = NextSumWidth'($signed(next_term[0]))
                          + NextSumWidth'($signed(next_term[1]))
                          + NextSumWidth'($signed(next_term[2]));
  end : g_stage1

  logic                                s1_valid_q;
  mode_e                               s1_mode_q;
  flags_t                              s1_flags_q;
  logic                                s1_sat_q;
  logic [Lanes-1:0][EchoDiffWidth-1:0] s1_echo_diff_q;
  logic [Lanes-1:0][NextSumWidth-1:0]  s1_next_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= cond_valid_i && !ctrl_i.flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cond_valid_i) begin
      s1_mode_q      <= cond_mode_i;
      s1_flags_q     <= cond_flags_i;
      s1_sat_q       <= rep_valid && rep_sat;
      s1_echo_diff_q <= echo_diff_d;
      s1_next_sum_q  <= next_sum_d;
    end
  end

  // ==========================================================================
  // Subtraction, second stage and saturation
  // ==========================================================================

  logic [Lanes-1:0][CancWidth-1:0]   canc_d;
  logic [Lanes-1:0]                  canc_sat;

  for (genvar l = 0; l < Lanes; l++) begin : g_stage2
    logic [DiffWidth-1:0] diff;
    logic                 over;

    assign diff = DiffWidth'($signed(s1_echo_diff_q[l]))
                - DiffWidth'($signed(s1_next_sum_q[l]));
    assign over = (diff[DiffWidth-1:CancWidth-1] != '0)
               && (diff[DiffWidth-1:CancWidth-1] != '1);

    assign canc_sat[l] = over;
    assign canc_d[l]   = !over              ? diff[CancWidth-1:0]
                       : diff[DiffWidth-1] ? CancMin
                       :                     CancMax;
  end : g_stage2

  logic                              canc_valid_q;
  mode_e                             canc_mode_q;
  flags_t                            canc_flags_q;
  logic [Lanes-1:0][CancWidth-1:0]   canc_data_q;
  logic [EvtDepth-2:0]               evt_q;
  logic                              sat_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      canc_valid_q <= 1'b0;
      canc_mode_q  <= ModeOff;
      canc_flags_q <= '0;
      canc_data_q  <= '0;
    end else begin
      canc_valid_q <= s1_valid_q && !ctrl_i.flush;
      if (s1_valid_q) begin
        canc_mode_q  <= s1_mode_q;
        canc_flags_q <= s1_flags_q;
        canc_data_q  <= canc_d;
      end
    end
  end

  assign canc_valid_o = canc_valid_q;
  assign canc_mode_o  = canc_mode_q;
  assign canc_flags_o = canc_flags_q;
  assign canc_data_o  = canc_data_q;

  // ==========================================================================
  // Adaptation
  // ==========================================================================

  logic [$clog2(CancBlocks)-1:0]         block;
  logic [$clog2(CancBlocks)-1:0]         rd_block;
  logic [OffsetBits-1:0]                 rd_offset;
  logic [Lanes-1:0][CancWidth-1:0]       mul_err;
  logic                                  upd_flagged;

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
    .enable_i      (adapt_i.echo_en),
    .block_i       (block),
    .quiet_valid_i (canc_valid_q),
    .quiet_mode_i  (canc_mode_q),
    .quiet_flags_i (canc_flags_q),
    .quiet_data_i  (canc_data_q),
    .adj_i         (adj_i),
    .rd_block_o    (rd_block),
    .rd_offset_o   (rd_offset),
    .mul_err_o     (mul_err),
    .wr_block_o    (upd_block),
    .wr_apply_o    (upd_apply),
    .wr_flagged_o  (upd_flagged)
  );

  dk_canc_lms #(
    .ApBuild (ApBuild),
    .Taps    (EchoTaps),
    .HistLen (HistLen)
  ) u_lms (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .hist_i      (hist_q),
    .rd_block_i  (rd_block),
    .rd_offset_i (rd_offset),
    .mul_err_i   (mul_err),
    .grad_o      (upd_grad[0])
  );

  // ==========================================================================
  // Saturation event
  // ==========================================================================

  // The event travels with its vector to the statistics cycle, and update
  // saturations join it in the cycle after their write. A flush clears the
  // line. The bit leaving in the flush cycle itself is masked by the
  // statistics and the supervisor, because the flush is not known a cycle
  // ahead and the event leaves from a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else if (ctrl_i.flush) begin
      evt_q <= '0;
    end else begin
      evt_q <= {evt_q[EvtDepth-3:0], s1_valid_q && (s1_sat_q || (|canc_sat))};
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
  // Checker state: whether a history write has happened since the last reset
  // or flush, seen from the receive vector's strobe, and the spacing of the
  // history writes.
  localparam int unsigned GapWidth = 3;

  logic                  hist_seen_q;
  logic [CondLatency-1:0] seen_line_q;
  logic [GapWidth-1:0]   hist_gap_q;
  logic [GapWidth-1:0]   strobe_period;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_seen_q <= 1'b0;
      seen_line_q <= '0;
      hist_gap_q  <= '0;
    end else begin
      hist_seen_q <= !ctrl_i.flush && (hist_seen_q || hist_valid_i);
      seen_line_q <= {seen_line_q[CondLatency-2:0], hist_seen_q};
      if (hist_valid_i) begin
        hist_gap_q <= GapWidth'(1);
      end else if (hist_gap_q != '1) begin
        hist_gap_q <= hist_gap_q + 1'b1;
      end
    end
  end

  assign strobe_period = GapWidth'(1) << strobe_shift(ctrl_i.rate, ApBuild);

  `DK_ASSERT(a_rep_with_cond, rep_valid |-> cond_valid_i, clk_i, rst_ni)
  `DK_ASSERT(a_next_with_rep, next_valid_i == rep_valid, clk_i, rst_ni)
  `DK_ASSERT(a_cond_with_rep, cond_valid_i && seen_line_q[CondLatency-1] |-> rep_valid,
             clk_i, rst_ni)
  `DK_ASSERT(a_hist_after_strobe, hist_valid_i |-> $past(ctrl_i.strobe, ThpLatency),
             clk_i, rst_ni)
  `DK_ASSERT(a_hist_spacing, hist_valid_i && hist_seen_q |-> hist_gap_q == strobe_period,
             clk_i, rst_ni)

  dk_canc_rr_check #(
    .ApBuild (ApBuild)
  ) u_rr_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (ctrl_i.flush),
    .rate_i        (ctrl_i.rate),
    .enable_i      (adapt_i.echo_en),
    .quiet_sel_i   (adapt_i.canc_quiet),
    .quiet_valid_i (canc_valid_o),
    .quiet_mode_i  (canc_mode_o),
    .quiet_flags_i (canc_flags_o),
    .adj_valid_i   (adj_i.valid),
    .adj_flag_i    (adj_i.flag),
    .upd_apply_i   (upd_apply),
    .upd_block_i   (upd_block)
  );

  `DK_ASSERT(a_flagged_no_update, upd_flagged |=> u_coef.coef_q == $past(u_coef.bus_only),
             clk_i, rst_ni)
`endif

  // the subtraction takes the sample and the replicas in the same cycle
  if (CondLatency != ReplicaLatency) begin : g_latency_check
    $error("dk_echo: conditioned sample and replica latencies differ");
  end

  `DK_ASSERT_KNOWN(a_hist_known, hist_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_canc_valid_known, canc_valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_canc_known, canc_valid_o |-> !$isunknown({canc_mode_o, canc_flags_o, canc_data_o}),
             clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, sat_evt_o, clk_i, rst_ni)

endmodule
