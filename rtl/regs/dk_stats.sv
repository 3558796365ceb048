// ============================================================================
// dk_stats.sv : statistics counters and interrupts
// ============================================================================

`include "dk_assert.svh"

module dk_stats
  import dk_pkg::*;
  import dk_regs_pkg::*;
  import dk_diag_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     flush_i,

  // completing register write and the access address
  input  logic                     write_i,
  input  logic      [        11:0] addr_i,
  input  logic      [ IrqBits-1:0] wdata_i,
  input  logic      [         3:0] strb_i,

  // events
  input  cond_evt_t [NumPairs-1:0] cond_evt_i,
  input  logic      [NumPairs-1:0] echo_sat_i,
  input  logic      [NumPairs-1:0] next_sat_i,
  input  logic      [NumPairs-1:0] ffe_sat_i,
  input  logic      [NumPairs-1:0] dfe_sat_i,
  input  tx_evt_t                  tx_evt_i,
  input  logic                     rate_refused_i,
  input  logic      [NumPairs-1:0] tloss_evt_i,
  input  logic                     tim_sat_i,
  input  exp_evt_t                 exp_evt_i,
  input  ckpt_evt_t                ckpt_evt_i,
  input  rec_evt_t                 rec_evt_i,
  input  diag_evt_t                diag_evt_i,

  // read data of the counters and interrupt registers, 0 for other addresses
  output logic      [        31:0] rdata_o,
  output logic                     irq_o
);

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic       in_pair;
  logic [1:0] pair_index;
  logic [3:0] pair_word;
  logic       rec_in_range;
  logic [3:0] rec_index;
  logic       clear;

  assign in_pair      = (addr_i >= AddrPairBase) && (addr_i < AddrPairEnd);
  assign pair_index   = addr_i[7:6];
  assign pair_word    = addr_i[5:2];
  assign rec_in_range = (addr_i >= AddrEccCorrCnt) && (addr_i <= AddrAckIgnoredCnt);
  assign rec_index    = 4'((addr_i - AddrEccCorrCnt) >> 2);
  assign clear        = write_i && strb_i[0];

  // ==========================================================================
  // Flush mask
  // ==========================================================================

  // Receive, update, timing and transmit events leave their units from
  // registers without the flush mask, which is applied here because no such
  // event is reported in the flush cycle.
  cond_evt_t [NumPairs-1:0] cond_evt;
  logic      [NumPairs-1:0] echo_sat;
  logic      [NumPairs-1:0] next_sat;
  logic      [NumPairs-1:0] ffe_sat;
  logic      [NumPairs-1:0] dfe_sat;
  logic      [NumPairs-1:0] tloss_evt;
  logic                     tim_sat;
  tx_evt_t                  tx_evt;
  logic      [NumPairs-1:0] pair_sat;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      cond_evt[p] = flush_i ? '0 : cond_evt_i[p];
      pair_sat[p] = cond_evt[p].sat || echo_sat[p] || next_sat[p] || ffe_sat[p] || dfe_sat[p];
    end
  end

  assign echo_sat  = flush_i ? '0 : echo_sat_i;
  assign next_sat  = flush_i ? '0 : next_sat_i;
  assign ffe_sat   = flush_i ? '0 : ffe_sat_i;
  assign dfe_sat   = flush_i ? '0 : dfe_sat_i;
  assign tloss_evt = flush_i ? '0 : tloss_evt_i;
  assign tim_sat   = tim_sat_i && !flush_i;
  assign tx_evt    = flush_i ? '0 : tx_evt_i;

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [ IrqBits-1:0] irq_event;
  logic [ IrqBits-1:0] irq_clear;
  logic [ IrqBits-1:0] irq_status_q;
  logic [ IrqBits-1:0] irq_enable_q;
  logic [ IrqBits-1:0] irq_byte_mask;
  logic                irq_q;

  always_comb begin
    irq_event = '0;
    for (int p = 0; p < NumPairs; p++) begin
      irq_event[IrqAdcMissing] |= cond_evt[p].adc_missing;
      irq_event[IrqAdcOffstrobe] |= cond_evt[p].adc_offstrobe;
    end
    irq_event[IrqUnderrun]       = tx_evt.underrun;
    irq_event[IrqLoadError]      = tx_evt.load_error;
    irq_event[IrqThpIncomplete]  = tx_evt.incomplete;
    irq_event[IrqRateRefused]    = rate_refused_i;
    irq_event[IrqTimingLoss]     = |tloss_evt;
    irq_event[IrqSaturation]     = |pair_sat || tim_sat;
    irq_event[IrqExportDone]     = exp_evt_i.done;
    irq_event[IrqExportAbort]    = exp_evt_i.aborted;
    irq_event[IrqEccCorrected]   = ckpt_evt_i.rb_corrected;
    irq_event[IrqEccUncorrected] = ckpt_evt_i.rb_uncorrectable;
    irq_event[IrqSnapPromoted]   = rec_evt_i.promoted;
    irq_event[IrqSnapAbandoned]  = ckpt_evt_i.snap_abandon;
    irq_event[IrqRollback]       = rec_evt_i.rollback;
    irq_event[IrqFastRetrain]    = rec_evt_i.fast_retrain;
    irq_event[IrqFullRetrain]    = rec_evt_i.full_retrain;
    irq_event[IrqAckIgnored]     = rec_evt_i.ack_ignored;
    irq_event[IrqRestart]        = exp_evt_i.restart;
    irq_event[IrqDiagDone]       = diag_evt_i.done;
  end

  always_comb begin
    for (int b = 0; b < IrqBits; b++) begin
      irq_byte_mask[b] = strb_i[b/8];
    end
  end

  assign irq_clear = (write_i && (addr_i == AddrIrqStatus)) ? (wdata_i & irq_byte_mask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      if (write_i && (addr_i == AddrIrqEnable)) begin
        irq_enable_q <= (irq_enable_q & ~irq_byte_mask) | (wdata_i & irq_byte_mask);
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Block counters
  // ==========================================================================

  logic [CountWidth-1:0] underrun_count;
  logic [CountWidth-1:0] load_error_count;
  logic [CountWidth-1:0] tim_sat_count;
  logic [CountWidth-1:0] limit_count;
  logic [CountWidth-1:0] guard_fail_count;
  logic [CountWidth-1:0] restart_count;
  logic [CountWidth-1:0] diag_error_count;

  dk_counter #(
    .Width(CountWidth)
  ) u_underrun_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrUnderrunCnt)),
    .event_i(tx_evt.underrun),
    .count_o(underrun_count)
  );

  dk_counter #(
    .Width(CountWidth)
  ) u_load_error_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrLoadErrCnt)),
    .event_i(tx_evt.load_error),
    .count_o(load_error_count)
  );

  dk_counter #(
    .Width(CountWidth)
  ) u_tim_sat_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrTimSatCnt)),
    .event_i(tim_sat),
    .count_o(tim_sat_count)
  );

  dk_counter #(
    .Width(CountWidth)
  ) u_limit_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrExpLimitCnt)),
    .event_i(exp_evt_i.limit),
    .count_o(limit_count)
  );

  dk_counter #(
    .Width(CountWidth)
  ) u_guard_fail_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrGuardFailCnt)),
    .event_i(exp_evt_i.guard_fail),
    .count_o(guard_fail_count)
  );

  dk_counter #(
    .Width(CountWidth)
  ) u_restart_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrRestartCnt)),
    .event_i(exp_evt_i.restart),
    .count_o(restart_count)
  );

  // diagnostic events leave dk_diag in their counting cycle, flush or not
  dk_counter #(
    .Width(CountWidth)
  ) u_diag_error_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear && (addr_i == AddrDiagErrCnt)),
    .event_i(diag_evt_i.error),
    .count_o(diag_error_count)
  );

  // ==========================================================================
  // Recovery and checkpoint counters
  // ==========================================================================

  // These events arrive in their counting cycle and are counted in a flush
  // cycle too. rb_empty and rb_done have no counter.
  logic [RecCounts-1:0]                 rec_event;
  logic [RecCounts-1:0][CountWidth-1:0] rec_count;

  always_comb begin
    rec_event                        = '0;
    rec_event[CountEccCorrected]     = ckpt_evt_i.rb_corrected;
    rec_event[CountEccUncorrectable] = ckpt_evt_i.rb_uncorrectable;
    rec_event[CountSnapDone]         = ckpt_evt_i.snap_done;
    rec_event[CountSnapAbandon]      = ckpt_evt_i.snap_abandon;
    rec_event[CountSnapPromote]      = rec_evt_i.promoted;
    rec_event[CountRollback]         = rec_evt_i.rollback;
    rec_event[CountFastRetrain]      = rec_evt_i.fast_retrain;
    rec_event[CountFullRetrain]      = rec_evt_i.full_retrain;
    rec_event[CountAckIgnored]       = rec_evt_i.ack_ignored;
  end

  for (genvar c = 0; c < RecCounts; c++) begin : g_rec_count
    dk_counter #(
      .Width(CountWidth)
    ) u_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear && rec_in_range && (rec_index == 4'(c))),
      .event_i(rec_event[c]),
      .count_o(rec_count[c])
    );
  end : g_rec_count

  logic unused_ckpt_evt;
  assign unused_ckpt_evt = ckpt_evt_i.rb_empty ^ ckpt_evt_i.rb_done;

  // ==========================================================================
  // Pair counters
  // ==========================================================================

  logic [NumPairs-1:0][PairRegs-1:0][CountWidth-1:0] pair_count;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic [PairRegs-1:0] pair_event;

    always_comb begin
      pair_event                 = '0;
      pair_event[PairSatCond]    = cond_evt[p].sat;
      pair_event[PairSatEcho]    = echo_sat[p];
      pair_event[PairSatNext]    = next_sat[p];
      pair_event[PairSatFfe]     = ffe_sat[p];
      pair_event[PairClipCnt]    = cond_evt[p].clip;
      pair_event[PairImpCnt]     = cond_evt[p].impulse;
      pair_event[PairAdcMissCnt] = cond_evt[p].adc_missing;
      pair_event[PairAdcOffCnt]  = cond_evt[p].adc_offstrobe;
      pair_event[PairTlossCnt]   = tloss_evt[p];
      pair_event[PairSatDfe]     = dfe_sat[p];
    end

    logic unused_status_slots;
    assign unused_status_slots = ^{pair_event[PairPhase:PairMse], pair_event[PairGuardGain:PairMseRef]};

    for (genvar c = 0; c < PairRegs; c++) begin : g_count
      if (pair_counter(4'(c))) begin : g_counter
        dk_counter #(
          .Width(CountWidth)
        ) u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(clear && in_pair && (pair_index == 2'(p)) && (pair_word == 4'(c))),
          .event_i(pair_event[c]),
          .count_o(pair_count[p][c])
        );
      end else begin : g_status
        assign pair_count[p][c] = '0;
      end
    end : g_count
  end : g_pair

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    rdata_o = '0;
    if (in_pair) begin
      if (pair_word < 4'(PairRegs)) begin
        rdata_o = 32'(pair_count[pair_index][pair_word]);
      end
    end else if (rec_in_range) begin
      rdata_o = 32'(rec_count[rec_index]);
    end else begin
      case (addr_i)
        AddrIrqStatus:    rdata_o = 32'(irq_status_q);
        AddrIrqEnable:    rdata_o = 32'(irq_enable_q);
        AddrUnderrunCnt:  rdata_o = 32'(underrun_count);
        AddrLoadErrCnt:   rdata_o = 32'(load_error_count);
        AddrTimSatCnt:    rdata_o = 32'(tim_sat_count);
        AddrExpLimitCnt:  rdata_o = 32'(limit_count);
        AddrGuardFailCnt: rdata_o = 32'(guard_fail_count);
        AddrRestartCnt:   rdata_o = 32'(restart_count);
        AddrDiagErrCnt:   rdata_o = 32'(diag_error_count);
        default:          ;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_irq_status_sticky, ($past(irq_event) != '0) |-> ((irq_status_q & $past(irq_event)
                                  ) == $past(irq_event)), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
