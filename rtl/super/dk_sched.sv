// ============================================================================
// dk_sched.sv : training schedule, controls, export trigger and guard
// ============================================================================

`include "dk_assert.svh"

module dk_sched
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  ctrl_t                                     ctrl_i,
  input  mode_e                                     mode_i,
  input  cfg_t                                      cfg_i,
  input  train_cfg_t                                train_cfg_i,
  input  logic   [      NumPairs-1:0][MseWidth-1:0] mse_i,
  input  logic                                      export_busy_i,
  input  logic                                      freeze_next_i,
  input  logic                                      readapt_next_i,

  // export guard measures
  input  logic   [NumPairs-1:0]                     main_tap_i,
  input  logic   [NumPairs-1:0][GuardGainWidth-1:0] gain_i,
  input  logic   [NumPairs-1:0][  DfeFiltWidth-1:0] b1_i,
  input  logic   [NumPairs-1:0][  DfeFiltWidth-1:0] b1_preset_i,

  output adapt_t                                    adapt_o,
  output train_ctl_t                                train_o,
  output phase_e                                    phase_o,
  output logic   [AdaptStepWidth-1:0]               ffe_shift_o,
  output logic                                      export_start_o,
  output logic                                      guard_fail_o,
  output logic                                      restart_o,
  output logic                                      stop_o,
  output guard_status_t                             guard_status_o
);

  localparam int unsigned TimerWidth = 16;
  localparam int unsigned TrainWidth = 24;

  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [TimerWidth:0] timer_ext_t;
  typedef logic [TrainWidth-1:0] train_t;
  typedef logic [TrainWidth:0] train_ext_t;

  logic strobe;
  logic flush;
  logic mode_change;

  assign strobe      = ctrl_i.strobe;
  assign flush       = ctrl_i.flush;
  assign mode_change = strobe && (mode_i != ctrl_i.mode);

  // ==========================================================================
  // Phase, timer and anneal shift
  // ==========================================================================

  phase_e                      phase_q;
  phase_e                      phase_d;
  timer_t                      timer_q;
  timer_t                      timer_d;
  logic   [AdaptStepWidth-1:0] shift_q;
  logic   [AdaptStepWidth-1:0] shift_d;
  timer_t                      limit;
  logic                        timer_done;
  logic                        enter_tset;
  logic                        enter_tadp;
  logic                        end_tset;
  logic                        enter_tdfe;
  logic                        restart;
  logic                        init;

  always_comb begin
    case (phase_q)
      PhaseHold: limit = cfg_i.holdoff;
      PhaseQset: limit = cfg_i.q_settle;
      PhaseTset: limit = cfg_i.t_settle;
      PhaseTdfe: limit = train_cfg_i.ffe_hold;
      default:   limit = cfg_i.anneal;
    endcase
  end

  // only a preset start holds the FFE for the DFE
  assign enter_tdfe = (train_cfg_i.ffe_hold != '0) && train_cfg_i.preset_en;

  // a limit of 0 passes like a limit of 1
  assign timer_done = (timer_ext_t'(timer_q) + timer_ext_t'(1)) >= timer_ext_t'(limit);

  always_comb begin
    phase_d    = phase_q;
    timer_d    = timer_q;
    shift_d    = shift_q;
    enter_tset = 1'b0;
    enter_tadp = 1'b0;
    end_tset   = 1'b0;

    if (flush) begin
      phase_d = (ctrl_i.mode == ModeOff) ? PhaseOff : PhaseHold;
      timer_d = '0;
    end else if (mode_change) begin
      phase_d = (mode_i == ModeOff) ? PhaseOff : PhaseHold;
      timer_d = '0;
    end else if (restart) begin
      phase_d    = PhaseTset;
      timer_d    = '0;
      enter_tset = 1'b1;
    end else if (strobe) begin
      case (phase_q)
        PhaseHold, PhaseQset, PhaseTset, PhaseTdfe: begin
          if (timer_done) begin
            timer_d = '0;
            case (phase_q)
              PhaseQset: phase_d = PhaseQcan;
              PhaseTset: phase_d = enter_tdfe ? PhaseTdfe : PhaseTadp;
              PhaseTdfe: phase_d = PhaseTadp;
              default: begin
                case (ctrl_i.mode)
                  ModeQuiet: phase_d = PhaseQset;
                  ModeTrain: phase_d = PhaseTset;
                  ModeData:  phase_d = PhaseDtrk;
                  default:   phase_d = PhaseOff;
                endcase
              end
            endcase
            enter_tset = (phase_d == PhaseTset);
            enter_tadp = (phase_d == PhaseTadp);
            end_tset   = (phase_q == PhaseTset);
          end else begin
            timer_d = timer_q + timer_t'(1);
          end
        end

        // the anneal timer rests once A has reached the floor
        PhaseTadp: begin
          if (shift_q < cfg_i.ffe_floor) begin
            if (timer_done) begin
              timer_d = '0;
              shift_d = shift_q + AdaptStepWidth'(1);
            end else begin
              timer_d = timer_q + timer_t'(1);
            end
          end
        end

        default: ;
      endcase

      if (enter_tadp) begin
        shift_d = cfg_i.ffe_start;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseOff;
      timer_q <= '0;
      shift_q <= '0;
    end else begin
      phase_q <= phase_d;
      timer_q <= timer_d;
      shift_q <= shift_d;
    end
  end

  assign phase_o     = phase_q;
  assign ffe_shift_o = shift_q;

  // ==========================================================================
  // Export trigger
  // ==========================================================================

  timer_t dwell_q;
  logic   started_q;
  logic   stopped_q;
  logic   freeze_q;
  logic   freeze_d;
  logic   mse_below;
  logic   dwell_done;
  logic   trigger_armed;
  logic   trigger;
  logic   guard_fail;
  logic   export_start;
  logic   start_q;

  always_comb begin
    mse_below = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      mse_below &= (mse_i[p] < cfg_i.export_mse);
    end
  end

  assign trigger_armed = strobe && !mode_change && (phase_q == PhaseTadp)
                      && cfg_i.sched_en && cfg_i.dfe_en
                      && (shift_q == cfg_i.ffe_floor)
                      && !started_q && !export_busy_i && !stopped_q;

  assign dwell_done   = (timer_ext_t'(dwell_q) + timer_ext_t'(1)) >= timer_ext_t'(cfg_i.export_dwell);
  assign trigger      = trigger_armed && mse_below && dwell_done;
  assign export_start = trigger && !guard_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q   <= '0;
      started_q <= 1'b0;
      freeze_q  <= 1'b0;
      start_q   <= 1'b0;
    end else begin
      start_q <= export_start;

      if (flush) begin
        dwell_q <= '0;
      end else if (strobe) begin
        dwell_q <= (trigger_armed && mse_below && !dwell_done) ? dwell_q + timer_t'(1) : '0;
      end

      if (export_start) begin
        started_q <= 1'b1;
      end else if (enter_tadp) begin
        started_q <= 1'b0;
      end

      freeze_q <= freeze_d;
    end
  end

  always_comb begin
    freeze_d = freeze_q;
    if (export_start) begin
      freeze_d = 1'b1;
    end else if (flush || (strobe && (mode_i != ModeTrain))) begin
      freeze_d = 1'b0;
    end
  end

  // the export starts in the cycle after its trigger strobe, so every control
  // between the supervisor and the DFE comes from a register
  assign export_start_o = start_q;

  // ==========================================================================
  // Export guard
  // ==========================================================================

  // The rules of every pair are formed and registered in the cycle before
  // the strobe that judges them, so only an OR of the pair results joins the
  // trigger path.
  localparam int unsigned GainExtWidth = GuardGainWidth + 1;
  localparam int unsigned B1ExtWidth = DfeFiltWidth + 2;

  typedef logic signed [GainExtWidth-1:0] gain_ext_t;
  typedef logic signed [B1ExtWidth-1:0] b1_ext_t;

  logic [NumPairs-1:0] pair_fail_d;
  logic [NumPairs-1:0] pair_fail_q;
  logic [NumPairs-1:0] gain_fail_d;
  logic [NumPairs-1:0] gain_fail_q;
  logic [NumPairs-1:0] main_fail_d;
  logic [NumPairs-1:0] main_fail_q;
  logic [NumPairs-1:0] b1_fail_d;
  logic [NumPairs-1:0] b1_fail_q;
  logic                b1_armed_q;
  logic                dfe_preset_start;
  adapt_t              adapt_q;
  train_ctl_t          train_q;

  always_comb begin
    gain_ext_t gain;
    gain_ext_t gain_min;
    gain_ext_t gain_max;
    b1_ext_t   b1_over;
    b1_ext_t   b1_under;
    logic      gain_ok;
    logic      b1_ok;
    for (int p = 0; p < NumPairs; p++) begin
      gain     = gain_ext_t'($signed(gain_i[p]));
      gain_min = gain_ext_t'({1'b0, train_cfg_i.gain_min});
      gain_max = gain_ext_t'({1'b0, train_cfg_i.gain_max});
      gain_ok  = (gain >= gain_min) && (gain <= gain_max);

      // |b1 - preset| <= window as two three-term sums
      b1_over  = b1_ext_t'($signed(b1_i[p])) - b1_ext_t'($signed(b1_preset_i[p]))
               - b1_ext_t'({1'b0, train_cfg_i.b1_window});
      b1_under = b1_ext_t'($signed(b1_i[p])) - b1_ext_t'($signed(b1_preset_i[p]))
               + b1_ext_t'({1'b0, train_cfg_i.b1_window});
      b1_ok    = (b1_over <= 0) && (b1_under >= 0);

      gain_fail_d[p] = train_cfg_i.gain_en && !gain_ok;
      main_fail_d[p] = train_cfg_i.main_en && !main_tap_i[p];
      b1_fail_d[p]   = train_cfg_i.b1_en && b1_armed_q && !b1_ok;
      pair_fail_d[p] = gain_fail_d[p] || main_fail_d[p] || b1_fail_d[p];
    end
  end

  // The B1 rule compares with the preset the DFE latches from the preset
  // pulse, so it is armed from the cycle after that pulse until the attempt
  // ends.
  assign dfe_preset_start = adapt_q.dfe_init && train_q.preset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_fail_q <= '0;
      gain_fail_q <= '0;
      main_fail_q <= '0;
      b1_fail_q   <= '0;
      b1_armed_q  <= 1'b0;
    end else begin
      pair_fail_q <= pair_fail_d;
      gain_fail_q <= gain_fail_d;
      main_fail_q <= main_fail_d;
      b1_fail_q   <= b1_fail_d;
      if ((phase_d == PhaseOff) || (phase_d == PhaseHold) || enter_tset) begin
        b1_armed_q <= 1'b0;
      end else if (dfe_preset_start) begin
        b1_armed_q <= 1'b1;
      end
    end
  end

  assign guard_fail = trigger && (|pair_fail_q);

  // rules of the last failure, kept until the next one
  logic [NumPairs-1:0] gain_last_q;
  logic [NumPairs-1:0] main_last_q;
  logic [NumPairs-1:0] b1_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_last_q <= '0;
      main_last_q <= '0;
      b1_last_q   <= '0;
    end else if (guard_fail) begin
      gain_last_q <= gain_fail_q;
      main_last_q <= main_fail_q;
      b1_last_q   <= b1_fail_q;
    end
  end

  // ==========================================================================
  // Restart and training limit
  // ==========================================================================

  train_t                  train_timer_q;
  logic [RestartWidth-1:0] restarts_q;
  logic                    judge;
  logic                    limit_due;
  logic                    retry;
  logic                    stop;
  logic                    guard_fail_q;
  logic                    restart_q;

  assign judge = strobe && !mode_change && ((phase_q == PhaseTdfe) || (phase_q == PhaseTadp))
              && cfg_i.sched_en && !stopped_q;

  assign limit_due = judge && (train_cfg_i.train_limit != '0)
                  && ((train_ext_t'(train_timer_q) + train_ext_t'(1))
                      >= train_ext_t'({train_cfg_i.train_limit, 8'h00}))
                  && !export_busy_i && !export_start
                  && ((phase_q == PhaseTdfe) || !started_q);

  assign retry   = guard_fail || limit_due;
  assign restart = retry && (restarts_q < train_cfg_i.restart_limit);
  assign stop    = retry && !(restarts_q < train_cfg_i.restart_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_timer_q <= '0;
      restarts_q    <= '0;
      stopped_q     <= 1'b0;
      guard_fail_q  <= 1'b0;
      restart_q     <= 1'b0;
    end else begin
      guard_fail_q <= guard_fail;
      restart_q    <= restart;

      if ((phase_d == PhaseOff) || (phase_d == PhaseHold)) begin
        train_timer_q <= '0;
        restarts_q    <= '0;
        stopped_q     <= 1'b0;
      end else if (strobe) begin
        if (enter_tset) begin
          train_timer_q <= '0;
        end else if (((phase_q == PhaseTdfe) || (phase_q == PhaseTadp)) && !(&train_timer_q)) begin
          train_timer_q <= train_timer_q + train_t'(1);
        end
        if (restart) begin
          restarts_q <= restarts_q + RestartWidth'(1);
        end
        if (stop) begin
          stopped_q <= 1'b1;
        end
      end
    end
  end

  assign guard_fail_o = guard_fail_q;
  assign restart_o    = restart_q;

  assign guard_status_o.restarts  = restarts_q;
  assign guard_status_o.gain_fail = gain_last_q;
  assign guard_status_o.main_fail = main_last_q;
  assign guard_status_o.b1_fail   = b1_last_q;
  // dk_recov registers the stop into the full-retrain request
  assign stop_o       = stop;

  // ==========================================================================
  // Adaptation controls
  // ==========================================================================

  // The controls leave from a register. They are formed from the phase, the
  // anneal shift, the recovery state, the export freeze and the current mode
  // of the next cycle, so that every state still acts from the cycle after
  // the strobe that enters it, and from the configuration and rate of this
  // cycle.
  mode_e mode_next;

  assign mode_next = strobe ? mode_i : ctrl_i.mode;

  logic                      agc_run;
  logic                      dc_run;
  logic                      blw_run;
  logic                      tim_run;
  logic                      canc_run;
  logic                      ffe_run;
  logic                      dfe_run;
  logic [AdaptStepWidth-1:0] canc_step;
  logic [AdaptStepWidth-1:0] ffe_step;

  always_comb begin
    agc_run    = 1'b1;
    dc_run     = 1'b1;
    blw_run    = 1'b1;
    tim_run    = 1'b1;
    canc_run   = 1'b0;
    ffe_run    = 1'b0;
    dfe_run    = 1'b0;
    canc_step  = cfg_i.canc_t_shift;
    ffe_step   = cfg_i.ffe_floor;

    if (cfg_i.sched_en) begin
      agc_run = (phase_d == PhaseQset) || (phase_d == PhaseTset);
      dc_run  = (phase_d != PhaseOff) && (phase_d != PhaseHold);
      blw_run = (phase_d == PhaseTdfe) || (phase_d == PhaseTadp) || (phase_d == PhaseDtrk);
      // The detector of a held or annealing FFE locks away from the phase the
      // cancellers were trained at, so timing waits for the anneal after
      // either start.
      tim_run = blw_run && (phase_d != PhaseTdfe)
             && !((phase_d == PhaseTadp) && (shift_d < cfg_i.ffe_floor));
      // The FFE reads its shift a cycle ahead of its enable, so the first
      // update of TADP takes the shift driven in TSET or TDFE.
      case (phase_d)
        PhaseQcan: begin
          canc_run   = 1'b1;
          canc_step  = cfg_i.canc_q_shift;
        end
        PhaseTset: begin
          ffe_step = cfg_i.ffe_start;
        end
        PhaseTdfe: begin
          canc_run = 1'b1;
          dfe_run  = 1'b1;
          ffe_step = cfg_i.ffe_start;
        end
        PhaseTadp: begin
          canc_run = 1'b1;
          ffe_run  = 1'b1;
          dfe_run  = 1'b1;
          ffe_step = shift_d;
        end
        PhaseDtrk: begin
          canc_run  = 1'b1;
          ffe_run   = 1'b1;
          canc_step = cfg_i.canc_d_shift;
        end
        default: ;
      endcase
    end else begin
      case (mode_next)
        ModeQuiet: begin
          canc_run   = 1'b1;
          canc_step  = cfg_i.canc_q_shift;
        end
        ModeTrain: begin
          canc_run = 1'b1;
          ffe_run  = 1'b1;
          dfe_run  = 1'b1;
        end
        ModeData: begin
          canc_run  = 1'b1;
          ffe_run   = 1'b1;
          canc_step = cfg_i.canc_d_shift;
        end
        default: ;
      endcase
    end

    // recovery overrides
    if (freeze_next_i) begin
      agc_run  = 1'b0;
      dc_run   = 1'b0;
      blw_run  = 1'b0;
      tim_run  = 1'b0;
      canc_run = 1'b0;
      ffe_run  = 1'b0;
      dfe_run  = 1'b0;
    end
    if (readapt_next_i) begin
      canc_step = cfg_i.canc_t_shift;
      ffe_step  = cfg_i.ffe_start;
    end
  end

  // cursor-only start on entering TSET, preset start on leaving it
  assign init = cfg_i.sched_en && (train_cfg_i.preset_en ? end_tset : enter_tset);

  adapt_t     adapt_d;
  train_ctl_t train_d;

  always_comb begin
    adapt_d            = '0;
    adapt_d.agc_hold   = !agc_run;
    adapt_d.dc_hold    = !dc_run;
    adapt_d.blw_hold   = !blw_run;
    adapt_d.tim_hold   = !tim_run;
    adapt_d.echo_en    = canc_run && cfg_i.echo_en;
    adapt_d.next_en    = canc_run && cfg_i.next_en;
    adapt_d.canc_quiet = mode_next == ModeQuiet;
    adapt_d.canc_shift = CancShiftWidth'(canc_step)
                       + CancShiftWidth'(strobe_shift(ctrl_i.rate, ApBuild));
    adapt_d.ffe_en     = ffe_run && cfg_i.ffe_en;
    adapt_d.ffe_shift  = ffe_step;
    adapt_d.ffe_init   = init && cfg_i.ffe_en;
    adapt_d.dfe_en     = cfg_i.dfe_en;
    // Updates stop from the start cycle on, so every exported word sees
    // the taps of that cycle.
    adapt_d.dfe_upd    = dfe_run && cfg_i.dfe_en && !freeze_d;
    adapt_d.dfe_shift  = cfg_i.dfe_shift;
    adapt_d.dfe_init   = init && cfg_i.dfe_en;
  end

  always_comb begin
    train_d        = '0;
    train_d.preset = train_cfg_i.preset_en;
    train_d.ffe_pc = train_cfg_i.ffe_pc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adapt_q <= '0;
      train_q <= '0;
    end else begin
      adapt_q <= adapt_d;
      train_q <= train_d;
    end
  end

  assign adapt_o = adapt_q;
  assign train_o = train_q;

  // loop and conditioning fields belong to other units
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.agc_en, cfg_i.dc_en, cfg_i.blw_en, cfg_i.tim_en, cfg_i.agc_shift,
                        cfg_i.dc_shift, cfg_i.blw_shift, cfg_i.agc_target, cfg_i.imp_thresh,
                        cfg_i.imp_hold, cfg_i.tim_kp_shift, cfg_i.tim_ki_shift,
                        cfg_i.tim_ko_shift, cfg_i.tim_limit, cfg_i.mse_target, cfg_i.ffe_init};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Training progress bound: from a TSET entry out of HOLD with no export
  // running, the stop or an export start falls within (RESTART_LIMIT + 1)
  // attempts of T_SETTLE + 256 x TRAIN_LIMIT strobes. The watch is dropped
  // when a field it depends on changes.
  localparam int unsigned ProgressWidth = 32;

  typedef logic [ProgressWidth-1:0] progress_t;

  logic                    progress_armed_q;
  progress_t               progress_strobes_q;
  timer_t                  progress_settle_q;
  timer_t                  progress_limit_q;
  logic [RestartWidth-1:0] progress_restarts_q;
  logic                    progress_entry;
  logic                    progress_kept;
  progress_t               progress_attempt;
  progress_t               progress_bound;

  assign progress_entry = strobe && (phase_q == PhaseHold) && (phase_d == PhaseTset)
                       && cfg_i.sched_en && (train_cfg_i.train_limit != '0) && !export_busy_i;

  assign progress_kept = cfg_i.sched_en && (cfg_i.t_settle == progress_settle_q)
                      && (train_cfg_i.train_limit == progress_limit_q)
                      && (train_cfg_i.restart_limit == progress_restarts_q);

  assign progress_attempt = ((progress_settle_q == '0) ? progress_t'(1)
                                                        : progress_t'(progress_settle_q))
                          + (progress_t'(progress_limit_q) << 8);
  assign progress_bound = (progress_t'(progress_restarts_q) + progress_t'(1)) * progress_attempt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_armed_q    <= 1'b0;
      progress_strobes_q  <= '0;
      progress_settle_q   <= '0;
      progress_limit_q    <= '0;
      progress_restarts_q <= '0;
    end else if (progress_entry) begin
      progress_armed_q    <= 1'b1;
      progress_strobes_q  <= '0;
      progress_settle_q   <= cfg_i.t_settle;
      progress_limit_q    <= train_cfg_i.train_limit;
      progress_restarts_q <= train_cfg_i.restart_limit;
    end else if (progress_armed_q) begin
      if ((phase_d == PhaseOff) || (phase_d == PhaseHold) || export_start || stop
          || !progress_kept) begin
        progress_armed_q <= 1'b0;
      end
      if (strobe) begin
        progress_strobes_q <= progress_strobes_q + progress_t'(1);
      end
    end
  end

  `DK_ASSERT(a_train_progress, progress_armed_q && progress_kept && strobe && !flush && !mode_change
             && (progress_strobes_q + progress_t'(1) >= progress_bound) |-> stop || export_start,
             clk_i, rst_ni)
`endif

  `DK_ASSERT(a_phase_on_strobe_or_flush, (phase_q != $past(phase_q)) |-> $past
                                         (ctrl_i.strobe || ctrl_i.flush), clk_i, rst_ni)
  `DK_ASSERT(a_timer_on_strobe_or_flush, (timer_q != $past(timer_q)) |-> $past
                                         (ctrl_i.strobe || ctrl_i.flush), clk_i, rst_ni)
  `DK_ASSERT(a_training_in_train, ((phase_q == PhaseTset) || (phase_q == PhaseTdfe)
             || (phase_q == PhaseTadp)) |-> (ctrl_i.mode == ModeTrain), clk_i, rst_ni)
  `DK_ASSERT(a_off_only_in_off, (phase_q == PhaseOff) |-> (ctrl_i.mode == ModeOff), clk_i, rst_ni)
  `DK_ASSERT(a_start_in_tadp, export_start |-> (phase_q == PhaseTadp) && (mode_i == ModeTrain),
             clk_i, rst_ni)
  `DK_ASSERT(a_no_update_frozen, freeze_q |-> !adapt_o.dfe_upd, clk_i, rst_ni)
  `DK_ASSERT(a_flush_thaws, flush |=> !freeze_q, clk_i, rst_ni)
  `DK_ASSERT(a_frozen_in_tadp, freeze_q |-> (phase_q == PhaseTadp), clk_i, rst_ni)
  `DK_ASSERT(a_no_init_frozen, !(freeze_q && adapt_o.dfe_init), clk_i, rst_ni)
  `DK_ASSERT(a_init_single_cycle, adapt_o.ffe_init |=> !adapt_o.ffe_init, clk_i, rst_ni)
  `DK_ASSERT(a_retry_in_training, retry |-> (phase_q == PhaseTdfe) || (phase_q == PhaseTadp),
             clk_i, rst_ni)
  `DK_ASSERT(a_restart_enters_tset, restart |=> (phase_q == PhaseTset) && (timer_q == '0),
             clk_i, rst_ni)
  `DK_ASSERT(a_one_retry_outcome, !(restart && stop), clk_i, rst_ni)
  `DK_ASSERT(a_no_start_stopped, stopped_q |-> !export_start, clk_i, rst_ni)
  `DK_ASSERT(a_no_start_on_fail, guard_fail |-> !export_start, clk_i, rst_ni)
  `DK_ASSERT(a_fail_has_rule, guard_fail |-> |{gain_fail_q, main_fail_q, b1_fail_q}, clk_i,
             rst_ni)
  `DK_ASSERT(
      a_no_holds_unscheduled,
    !cfg_i.sched_en && !freeze_next_i |=> !(adapt_o.agc_hold || adapt_o.dc_hold || adapt_o.blw_hold || adapt_o.tim_hold),
      clk_i, rst_ni)
  `DK_ASSERT(
    a_frozen,
    freeze_next_i |=> adapt_o.agc_hold && adapt_o.dc_hold && adapt_o.blw_hold
             && adapt_o.tim_hold && !(adapt_o.echo_en || adapt_o.next_en || adapt_o.ffe_en
             || adapt_o.dfe_upd), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_adapt_known, adapt_o, clk_i, rst_ni)

endmodule
