// ============================================================================
// dk_recov.sv : recovery supervisor, snapshots, rollback and retrain
// ============================================================================

`include "dk_assert.svh"

module dk_recov
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic                              clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ctrl_t                             ctrl_i,
  input  mode_e                             mode_i,
  input  phase_e                            phase_i,
  input  rec_cfg_t                          rec_cfg_i,
  input  logic [NumPairs-1:0][MseWidth-1:0] mse_i,
  input  logic [NumPairs-1:0]               slc_valid_i,
  input  flags_t [NumPairs-1:0]             slc_flags_i,
  input  logic [NumPairs-1:0]               sat_i,
  input  logic                              tim_sat_i,
  input  logic [NumPairs-1:0]               tloss_i,
  input  logic                              fr_ack_i,
  input  logic                              train_stop_i,
  input  ckpt_evt_t                         ckpt_evt_i,
  input  ckpt_status_t                      ckpt_status_i,
  output ckpt_cmd_t                         ckpt_cmd_o,
  output logic                              fr_req_o,
  output logic                              full_retrain_set_o,
  output logic                              freeze_next_o,
  output logic                              readapt_next_o,
  output rec_evt_t                          evt_o,
  output rec_status_t                       status_o
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned LongWidth  = CountWidth + 1;
  localparam int unsigned DiffWidth  = MseWidth + 2;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LongWidth-1:0]  long_t;
  typedef logic [MseWidth-1:0]   mse_t;

  function automatic count_t at_least_one(input count_t value);
    return (value == '0) ? count_t'(1) : value;
  endfunction

  function automatic count_t count_inc(input count_t value);
    return (&value) ? value : value + count_t'(1);
  endfunction

  function automatic long_t long_inc(input long_t value);
    return (&value) ? value : value + long_t'(1);
  endfunction

  // count + 1 >= limit, without the wrap of a saturated count
  function automatic logic count_done(input count_t value, input long_t limit);
    return (long_t'(value) + long_t'(1)) >= limit;
  endfunction

  // ==========================================================================
  // Configuration, a count of 0 acting as 1
  // ==========================================================================

  count_t     div_count;
  count_t     ref_settle;
  count_t     sat_window;
  count_t     sat_limit;
  count_t     snap_interval;
  count_t     probation;
  count_t     verify;
  count_t     verify_settle;
  count_t     ack_timeout;
  count_t     readapt;
  count_t     flag_limit;
  logic [7:0] episode_limit;
  long_t      probation_len;
  long_t      verify_len;
  long_t      episode_len;
  long_t      div_plus;
  long_t      settle_plus;

  assign div_count     = at_least_one(rec_cfg_i.div_count);
  assign ref_settle    = at_least_one(rec_cfg_i.ref_settle);
  assign sat_window    = at_least_one(rec_cfg_i.sat_window);
  assign sat_limit     = at_least_one(rec_cfg_i.sat_limit);
  assign snap_interval = at_least_one(rec_cfg_i.snap_interval);
  assign probation     = at_least_one(rec_cfg_i.probation);
  assign verify        = at_least_one(rec_cfg_i.verify);
  assign verify_settle = at_least_one(rec_cfg_i.verify_settle);
  assign ack_timeout   = at_least_one(rec_cfg_i.ack_timeout);
  assign readapt       = at_least_one(rec_cfg_i.readapt);
  assign flag_limit    = at_least_one(rec_cfg_i.flag_limit);
  assign episode_limit = (rec_cfg_i.episode_limit == '0) ? 8'd1 : rec_cfg_i.episode_limit;

  assign div_plus      = long_t'(div_count) + long_t'(4096);
  assign settle_plus   = long_t'(verify_settle) + long_t'(div_count);
  assign probation_len = (long_t'(probation) > div_plus) ? long_t'(probation) : div_plus;
  assign verify_len    = (long_t'(verify) > settle_plus) ? long_t'(verify) : settle_plus;
  assign episode_len   = long_t'({episode_limit, 8'h00});

  // ==========================================================================
  // Strobe inputs
  // ==========================================================================

  logic strobe;
  logic flush;

  assign strobe = ctrl_i.strobe;
  assign flush  = ctrl_i.flush;

  rec_state_e                        state_q;
  logic                              ref_valid_q;
  mse_t       [NumPairs-1:0]         ref_q;
  logic                              fr_req_q;
  ckpt_cmd_t                         cmd_q;

  // receive flags of the slicer output of this cycle
  logic [NumPairs-1:0] flagged;
  logic                flag_any;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      flagged[p] = slc_valid_i[p] && (slc_flags_i[p].clip || slc_flags_i[p].impulse);
    end
  end

  assign flag_any = |flagged;

  // Margin against the ceiling and the reference. The reference sum and the
  // compare share one carry chain: R + (R >> K) + ~MSE + 1 is negative
  // exactly when MSE > R + (R >> K), and the carry-in rides in the free LSB
  // of the shifted carry word.
  logic [NumPairs-1:0] over_ceil;
  logic [NumPairs-1:0] over_ref;
  logic [NumPairs-1:0] out_margin;
  logic                out_any;

  always_comb begin
    logic [DiffWidth-1:0] term_a;
    logic [DiffWidth-1:0] term_b;
    logic [DiffWidth-1:0] term_c;
    logic [DiffWidth-1:0] sum;
    logic [DiffWidth-1:0] carry;
    logic [DiffWidth-1:0] diff;
    for (int p = 0; p < NumPairs; p++) begin
      over_ceil[p] = mse_i[p] > mse_t'(rec_cfg_i.mse_ceil);

      term_a = DiffWidth'(ref_q[p]);
      term_b = DiffWidth'(ref_q[p] >> rec_cfg_i.div_shift);
      term_c = ~DiffWidth'(mse_i[p]);
      sum    = term_a ^ term_b ^ term_c;
      carry  = (((term_a & term_b) | (term_a & term_c) | (term_b & term_c)) << 1)
             | DiffWidth'(1);
      diff   = sum + carry;
      over_ref[p] = ref_valid_q && diff[DiffWidth-1];
    end
  end

  assign out_margin = over_ceil | over_ref;
  assign out_any    = |out_margin;

  // saturation cycles, flagged vectors excluded
  logic sat_cycle;

  assign sat_cycle = tim_sat_i || |(sat_i & ~flagged);

  // ==========================================================================
  // Collection between strobes
  // ==========================================================================

  logic      tloss_q;
  logic      ack_q;
  ckpt_evt_t ckpt_evt_q;
  logic      tloss_seen;
  logic      ack_taken;
  logic      ack_seen;
  ckpt_evt_t ckpt_seen;

  assign tloss_seen = tloss_q || |tloss_i;
  assign ack_taken  = fr_ack_i && fr_req_q;
  assign ack_seen   = ack_q || ack_taken;
  assign ckpt_seen  = ckpt_evt_q | ckpt_evt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tloss_q    <= 1'b0;
      ack_q      <= 1'b0;
      ckpt_evt_q <= '0;
    end else if (strobe || flush) begin
      tloss_q    <= 1'b0;
      ack_q      <= 1'b0;
      ckpt_evt_q <= '0;
    end else begin
      tloss_q    <= tloss_seen;
      ack_q      <= ack_seen;
      ckpt_evt_q <= ckpt_seen;
    end
  end

  // ==========================================================================
  // Health counts
  // ==========================================================================

  count_t [NumPairs-1:0] margin_count_q;
  count_t [NumPairs-1:0] flag_count_q;
  long_t                 sat_count_q;
  count_t                window_q;
  long_t                 sat_total;
  logic                  diverged;
  logic                  failed;

  always_comb begin
    diverged = 1'b0;
    failed   = tloss_seen;
    for (int p = 0; p < NumPairs; p++) begin
      diverged |= out_margin[p] && count_done(margin_count_q[p], long_t'(div_count));
      failed   |= flagged[p] && (flag_count_q[p] >= flag_limit);
    end
    sat_total = long_inc(sat_count_q);
    if (!sat_cycle) begin
      sat_total = sat_count_q;
    end
    diverged |= sat_total > long_t'(sat_limit);
  end

  // ==========================================================================
  // Recovery state
  // ==========================================================================

  logic   x_q;
  count_t episode_q;
  logic   recent_q;
  count_t rollback_age_q;
  long_t  timer_q;
  count_t ref_timer_q;
  count_t interval_q;
  logic   probation_q;
  long_t  probation_timer_q;

  logic snap_running;
  logic bank_pending;
  logic bank_valid;
  logic episode_due;
  logic recent;
  logic leave;

  assign snap_running = ckpt_status_i.snap_busy || cmd_q.snap_start;
  assign bank_pending = (ckpt_status_i.bank[0] == BankPending)
                     || (ckpt_status_i.bank[1] == BankPending) || ckpt_seen.snap_done;
  assign bank_valid   = (ckpt_status_i.bank[0] == BankValid) || (ckpt_status_i.bank[1] == BankValid);

  assign episode_due = x_q && ((state_q == RecWatch) || (state_q == RecRollback)
                               || (state_q == RecVerify))
                    && count_done(episode_q, episode_len);

  // a rollback stays recent for EPISODE_LIMIT * 256 strobes, even past a promotion
  assign recent = recent_q && !count_done(rollback_age_q, episode_len);

  assign leave = flush || (strobe && ((mode_i != ModeData) || !rec_cfg_i.rec_en
                                      || (phase_i != PhaseDtrk)));

  rec_state_e state_d;
  ckpt_cmd_t  cmd_d;
  logic       enter_rollback;
  logic       enter_fr_req;
  logic       enter_full;
  logic       first_divergence;
  logic       promote;
  logic       discard;
  logic       probation_start;

  always_comb begin
    state_d          = state_q;
    cmd_d            = '0;
    first_divergence = 1'b0;
    probation_start  = 1'b0;

    if (leave) begin
      state_d = RecIdle;
      if (state_q != RecIdle) begin
        cmd_d.rb_stop    = 1'b1;
        cmd_d.abandon    = 1'b1;
        cmd_d.invalidate = 1'b1;
      end
    end else if (strobe) begin
      case (state_q)
        RecIdle: state_d = RecWatch;

        RecWatch: begin
          if (failed || episode_due || diverged) begin
            first_divergence = !failed && !episode_due && !x_q;
            state_d        = (first_divergence && bank_valid && !recent) ? RecRollback : RecFrReq;
            cmd_d.rb_start = (state_d == RecRollback);
            cmd_d.abandon  = 1'b1;
            cmd_d.discard  = 1'b1;
          end else begin
            cmd_d.abandon = snap_running && (flag_any || out_any);
            // the strobe that collects snap_abandon restarts the interval
            cmd_d.snap_start = ref_valid_q && !snap_running && !bank_pending && !flag_any
                            && !out_any && !ckpt_seen.snap_abandon
                            && count_done(interval_q, long_t'(snap_interval));
            if (probation_q) begin
              cmd_d.discard = flag_any || out_any;
              cmd_d.promote = !cmd_d.discard
                           && ((long_t'(probation_timer_q) + long_t'(1)) >= probation_len);
            end else begin
              probation_start = ckpt_seen.snap_done;
            end
          end
        end

        RecRollback: begin
          if (episode_due) begin
            state_d       = RecFrReq;
            cmd_d.rb_stop = 1'b1;
          end else if (ckpt_seen.rb_done) begin
            state_d = RecVerify;
          end else if (ckpt_seen.rb_uncorrectable || ckpt_seen.rb_empty) begin
            state_d = RecFrReq;
          end
        end

        RecVerify: begin
          if (failed || episode_due || (diverged && (timer_q >= long_t'(verify_settle)))) begin
            state_d = RecFrReq;
          end else if ((timer_q + long_t'(1)) >= verify_len) begin
            state_d = RecWatch;
          end
        end

        RecFrReq: begin
          if (ack_seen) begin
            state_d = RecReadapt;
          end else if ((timer_q + long_t'(1)) >= long_t'(ack_timeout)) begin
            state_d = RecFull;
          end
        end

        RecReadapt: begin
          if ((timer_q + long_t'(1)) >= long_t'(readapt)) begin
            state_d = out_any ? RecFull : RecWatch;
          end
        end

        default: ;
      endcase
    end
  end

  assign enter_rollback = (state_d == RecRollback) && (state_q != RecRollback);
  assign enter_fr_req   = (state_d == RecFrReq) && (state_q != RecFrReq);
  assign enter_full     = (state_d == RecFull) && (state_q != RecFull);
  assign promote        = cmd_d.promote;
  assign discard        = cmd_d.discard;

  // ==========================================================================
  // State registers
  // ==========================================================================

  logic decide;
  logic counting;

  assign decide   = strobe || flush;
  assign counting = !leave && (state_q != RecIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= RecIdle;
      cmd_q             <= '0;
      x_q               <= 1'b0;
      episode_q         <= '0;
      recent_q          <= 1'b0;
      rollback_age_q    <= '0;
      timer_q           <= '0;
      ref_timer_q       <= '0;
      ref_valid_q       <= 1'b0;
      ref_q             <= '0;
      interval_q        <= '0;
      probation_q       <= 1'b0;
      probation_timer_q <= '0;
      margin_count_q    <= '0;
      flag_count_q      <= '0;
      sat_count_q       <= '0;
      window_q          <= '0;
    end else begin
      state_q <= state_d;
      cmd_q   <= cmd_d;

      if (decide) begin
        // state timer
        if (state_d != state_q) begin
          timer_q <= '0;
        end else if (strobe) begin
          timer_q <= long_inc(timer_q);
        end

        // episode flag and timer
        if (state_d == RecIdle || promote) begin
          x_q <= 1'b0;
        end else if (enter_rollback) begin
          x_q <= 1'b1;
        end
        if (state_d == RecIdle || promote || enter_rollback || enter_fr_req) begin
          episode_q <= '0;
        end else if (strobe && x_q && ((state_q == RecWatch) || (state_q == RecRollback)
                                       || (state_q == RecVerify))) begin
          episode_q <= count_inc(episode_q);
        end

        // age of the last rollback
        if (!counting) begin
          recent_q       <= 1'b0;
          rollback_age_q <= '0;
        end else if (enter_rollback) begin
          recent_q       <= 1'b1;
          rollback_age_q <= '0;
        end else if (recent_q) begin
          rollback_age_q <= count_inc(rollback_age_q);
        end

        // reference
        if (!counting) begin
          ref_timer_q <= '0;
          ref_valid_q <= 1'b0;
          ref_q       <= '0;
        end else if (!ref_valid_q) begin
          if (count_done(ref_timer_q, long_t'(ref_settle))) begin
            ref_valid_q <= 1'b1;
            ref_q       <= mse_i;
          end else begin
            ref_timer_q <= count_inc(ref_timer_q);
          end
        end else begin
          for (int p = 0; p < NumPairs; p++) begin
            if (mse_i[p] < ref_q[p]) begin
              ref_q[p] <= mse_i[p];
            end
          end
        end

        // snapshot interval
        if (((state_d == RecWatch) && (state_q != RecWatch)) || ckpt_seen.snap_done
            || ckpt_seen.snap_abandon || promote || discard) begin
          interval_q <= '0;
        end else if (strobe) begin
          interval_q <= count_inc(interval_q);
        end

        // probation of the pending bank
        if ((state_d != RecWatch) || promote || discard) begin
          probation_q <= 1'b0;
        end else if (probation_start) begin
          probation_q       <= 1'b1;
          probation_timer_q <= '0;
        end else if (probation_q) begin
          probation_timer_q <= long_inc(probation_timer_q);
        end

        // out-of-margin and flagged counts
        for (int p = 0; p < NumPairs; p++) begin
          if (!counting || !out_margin[p] || ((state_d == RecVerify) && (state_q != RecVerify))) begin
            margin_count_q[p] <= '0;
          end else begin
            margin_count_q[p] <= count_inc(margin_count_q[p]);
          end
          if (!counting || !flagged[p]) begin
            flag_count_q[p] <= '0;
          end else begin
            flag_count_q[p] <= count_inc(flag_count_q[p]);
          end
        end

        // saturation windows, including the cycles of their last strobe
        if (!counting || count_done(window_q, long_t'(sat_window))) begin
          window_q    <= '0;
          sat_count_q <= '0;
        end else begin
          window_q    <= count_inc(window_q);
          sat_count_q <= sat_total;
        end
      end else if (state_q != RecIdle) begin
        sat_count_q <= sat_total;
      end
    end
  end

  // ==========================================================================
  // Fast retrain request
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_req_q <= 1'b0;
    end else if (leave || ack_taken || enter_full) begin
      fr_req_q <= 1'b0;
    end else if (enter_fr_req) begin
      fr_req_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Outputs and events
  // ==========================================================================

  rec_evt_t evt_q;
  logic     full_retrain_set;
  logic     full_retrain_set_q;

  // The flush cycle of a rate change and a stopped training schedule raise
  // the request whatever REC_EN is.
  assign full_retrain_set = (flush && (ctrl_i.mode != ModeOff)) || enter_full || train_stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q              <= '0;
      full_retrain_set_q <= 1'b0;
    end else begin
      evt_q.promoted     <= promote;
      evt_q.rollback     <= enter_rollback;
      evt_q.fast_retrain <= enter_fr_req;
      evt_q.full_retrain <= full_retrain_set;
      evt_q.ack_ignored  <= fr_ack_i && !fr_req_q;
      full_retrain_set_q <= full_retrain_set;
    end
  end

  // The set leaves from a register, so the request rises one cycle after
  // its cause.
  assign full_retrain_set_o = full_retrain_set_q;

  assign ckpt_cmd_o = cmd_q;
  assign fr_req_o   = fr_req_q;
  // the schedule registers its controls from the state of the next cycle
  assign freeze_next_o  = (state_d == RecRollback);
  assign readapt_next_o = (state_d == RecReadapt);
  assign evt_o      = evt_q;

  assign status_o.state     = state_q;
  assign status_o.episode   = x_q;
  assign status_o.ref_valid = ref_valid_q;
  assign status_o.mse_ref   = ref_q;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.rate, ckpt_status_i.rb_busy, ckpt_seen.rb_corrected, ApBuild};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // episode bound from the first divergence
  localparam int unsigned BoundWidth = 20;

  logic                  bound_armed_q;
  logic [BoundWidth-1:0] bound_clocks_q;
  logic [7:0]            bound_limit_q;
  logic [BoundWidth-1:0] bound_clocks;
  logic                  bound_met;

  assign bound_met = ((state_q == RecWatch) && !x_q) || fr_req_q || full_retrain_set
                  || (ctrl_i.mode != ModeData) || (state_q == RecIdle);
  assign bound_clocks = BoundWidth'(4) * (BoundWidth'(bound_limit_q) * BoundWidth'(256)
                                          + BoundWidth'(1)) + BoundWidth'(8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_armed_q  <= 1'b0;
      bound_clocks_q <= '0;
      bound_limit_q  <= '0;
    end else if (first_divergence) begin
      bound_armed_q  <= 1'b1;
      bound_clocks_q <= BoundWidth'(1);
      bound_limit_q  <= episode_limit;
    end else if (bound_armed_q) begin
      if (bound_met) begin
        bound_armed_q <= 1'b0;
      end
      bound_clocks_q <= bound_clocks_q + BoundWidth'(1);
      if (episode_limit > bound_limit_q) begin
        bound_limit_q <= episode_limit;
      end
    end
  end

  `DK_ASSERT(a_episode_bound, bound_armed_q && !bound_met |-> bound_clocks_q < bound_clocks,
             clk_i, rst_ni)
`endif

  `DK_ASSERT(a_state_legal, state_q <= RecFull, clk_i, rst_ni)
  `DK_ASSERT(a_state_on_decision, (state_q != $past(state_q)) |-> $past(strobe || flush),
             clk_i, rst_ni)
  `DK_ASSERT(a_cmd_after_decision, (|cmd_q) |-> $past(strobe || flush), clk_i, rst_ni)
  `DK_ASSERT(a_fr_req_in_state, fr_req_q |-> (state_q == RecFrReq), clk_i, rst_ni)
  `DK_ASSERT(a_snap_start_alone, cmd_q.snap_start |-> !(cmd_q.abandon || cmd_q.promote
             || cmd_q.discard || cmd_q.invalidate || cmd_q.rb_start || cmd_q.rb_stop),
             clk_i, rst_ni)
  `DK_ASSERT(a_promote_or_discard, !(cmd_q.promote && cmd_q.discard), clk_i, rst_ni)
  `DK_ASSERT(a_rb_start_with, cmd_q.rb_start |-> cmd_q.abandon && cmd_q.discard
             && !(cmd_q.rb_stop || cmd_q.invalidate || cmd_q.promote), clk_i, rst_ni)
  `DK_ASSERT(a_idle_clear, (state_q == RecIdle) |-> !(x_q || ref_valid_q || fr_req_q),
             clk_i, rst_ni)
  `DK_ASSERT(a_probation_in_watch, probation_q |-> (state_q == RecWatch), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_cmd_known, cmd_q, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, evt_q, clk_i, rst_ni)

endmodule
