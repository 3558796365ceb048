// ============================================================================
// dk_fv_recov_tb.sv : random simulation of the recovery progress harness
// ============================================================================

module dk_fv_recov_tb;
  import dk_pkg::*;

  localparam int unsigned Seed   = 32'd20417;
  localparam int unsigned Cycles = 400000;

  logic                              clk;
  logic                              rst_n;
  ctrl_t                             ctrl;
  mode_e                             mode;
  phase_e                            phase;
  rec_cfg_t                          rec_cfg;
  logic [NumPairs-1:0][MseWidth-1:0] mse;
  logic [NumPairs-1:0]               slc_valid;
  flags_t [NumPairs-1:0]             slc_flags;
  logic [NumPairs-1:0]               sat;
  logic                              tim_sat;
  logic [NumPairs-1:0]               tloss;
  logic                              fr_ack;
  ckpt_evt_t                         ckpt_evt;
  ckpt_status_t                      ckpt_status;

  dk_fv_recov u_wrap (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .ctrl_i        (ctrl),
    .mode_i        (mode),
    .phase_i       (phase),
    .rec_cfg_i     (rec_cfg),
    .mse_i         (mse),
    .slc_valid_i   (slc_valid),
    .slc_flags_i   (slc_flags),
    .sat_i         (sat),
    .tim_sat_i     (tim_sat),
    .tloss_i       (tloss),
    .fr_ack_i      (fr_ack),
    .ckpt_evt_i    (ckpt_evt),
    .ckpt_status_i (ckpt_status)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Properties
  // ==========================================================================

  int unsigned failures;

  function automatic logic zero_state(input rec_state_e state);
    return (state == RecIdle) || (state == RecFrReq) || (state == RecReadapt)
        || (state == RecFull);
  endfunction

  a_progress : assert property (@(posedge clk) disable iff (!rst_n)
    u_wrap.in_run |-> u_wrap.run_d < u_wrap.bound)
    else begin failures++; $error("%s failed", "a_progress"); end

  a_run_starts_fresh : assert property (@(posedge clk) disable iff (!rst_n)
    u_wrap.in_run && !$past(u_wrap.in_run) |-> u_wrap.u_recov.episode_q == '0
                                               && u_wrap.status.episode)
    else begin failures++; $error("%s failed", "a_run_starts_fresh"); end

  a_run_per_strobe : assert property (@(posedge clk) disable iff (!rst_n)
    u_wrap.in_run |-> u_wrap.run_d <= 4 * u_wrap.u_recov.episode_q + u_wrap.gap_q + 1)
    else begin failures++; $error("%s failed", "a_run_per_strobe"); end

  a_episode_below_limit : assert property (@(posedge clk) disable iff (!rst_n)
    u_wrap.in_run |-> 17'(u_wrap.u_recov.episode_q) < u_wrap.u_recov.episode_len)
    else begin failures++; $error("%s failed", "a_episode_below_limit"); end

  a_episode_zero : assert property (@(posedge clk) disable iff (!rst_n)
    !u_wrap.status.episode || zero_state(u_wrap.status.state)
    |-> u_wrap.u_recov.episode_q == '0)
    else begin failures++; $error("%s failed", "a_episode_zero"); end

  a_episode_in_rollback : assert property (@(posedge clk) disable iff (!rst_n)
    u_wrap.status.state inside {RecRollback, RecVerify} |-> u_wrap.status.episode)
    else begin failures++; $error("%s failed", "a_episode_in_rollback"); end

  a_strobe_gap : assert property (@(posedge clk) disable iff (!rst_n)
    u_wrap.gap_q == 3'd3 |-> ctrl.strobe)
    else begin failures++; $error("%s failed", "a_strobe_gap"); end

  // ==========================================================================
  // Exercise counts
  // ==========================================================================

  int unsigned run_clocks;
  int unsigned runs_ended;
  int unsigned runs_by_timer;
  int unsigned longest_run;
  int unsigned promotions;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_wrap.in_run) begin
        run_clocks <= run_clocks + 1;
        if (u_wrap.run_d > longest_run) begin
          longest_run <= u_wrap.run_d;
        end
      end
      if (u_wrap.run_q != 0 && !u_wrap.in_run) begin
        runs_ended <= runs_ended + 1;
      end
      if (ctrl.strobe && u_wrap.u_recov.episode_due && !u_wrap.u_recov.leave) begin
        runs_by_timer <= runs_by_timer + 1;
      end
      if (u_wrap.u_recov.promote && ctrl.strobe) begin
        promotions <= promotions + 1;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic logic [15:0] small_count(input int unsigned limit);
    return 16'($urandom % (limit + 1));
  endfunction

  int unsigned period;
  int unsigned phase_count;
  int unsigned regime;
  logic        quiet;
  logic        redraw;

  task automatic draw_config();
    rec_cfg.rec_en        = (regime == 5) || !chance(20);
    rec_cfg.mse_ceil      = 13'd4588;
    rec_cfg.div_shift     = 3'($urandom % 4);
    rec_cfg.div_count     = small_count(6);
    rec_cfg.ref_settle    = small_count(8);
    rec_cfg.sat_window    = small_count(32);
    rec_cfg.sat_limit     = small_count(8);
    rec_cfg.snap_interval = small_count(8);
    rec_cfg.probation     = small_count(8);
    rec_cfg.verify        = small_count(16);
    rec_cfg.verify_settle = small_count(8);
    rec_cfg.ack_timeout   = small_count(64);
    rec_cfg.readapt       = small_count(32);
    rec_cfg.flag_limit    = small_count(8);
  endtask

  initial begin
    void'($urandom(Seed));
    failures      = 0;
    run_clocks    = 0;
    runs_ended    = 0;
    runs_by_timer = 0;
    longest_run   = 0;
    promotions    = 0;
    rst_n         = 1'b0;
    ctrl          = '0;
    mode          = ModeData;
    phase         = PhaseDtrk;
    rec_cfg       = '0;
    rec_cfg.episode_limit = 8'd1 + 8'($urandom % 2);
    draw_config();
    mse           = '0;
    slc_valid     = '0;
    slc_flags     = '0;
    sat           = '0;
    tim_sat       = 1'b0;
    tloss         = '0;
    fr_ack        = 1'b0;
    ckpt_evt      = '0;
    ckpt_status   = '0;
    period        = 1;
    phase_count   = 0;
    regime        = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // link regime, redrawn now and then with a flush to leave FULL
      redraw = (($urandom % 5000) == 0);
      if (redraw) begin
        regime = $urandom % 8;
        draw_config();
      end

      // regime 5 diverges while the rollback never ends, so the episode timer
      // must close the run, which needs a quiet link for 256 strobes or more
      quiet      = (regime == 5);

      // rate, flush and strobe
      ctrl.flush = redraw || (!quiet && chance(1));
      if (ctrl.flush) begin
        ctrl.rate = rate_e'($urandom % 3);
        period    = 1 << strobe_shift(ctrl.rate, 1'b0);
      end
      phase_count  = (phase_count + 1) % period;
      ctrl.strobe  = (phase_count == 0);

      mode       = (!quiet && chance(2)) ? mode_e'($urandom % 4) : ModeData;
      ctrl.mode  = mode;
      phase      = (!quiet && chance(2)) ? phase_e'($urandom % 7) : PhaseDtrk;
      for (int p = 0; p < NumPairs; p++) begin
        mse[p]       = (regime == 0 || quiet) ? MseWidth'(4000 + $urandom % 2000)
                     : (regime == 1) ? MseWidth'($urandom % 9000)
                     :                 MseWidth'(500 + $urandom % 200);
        slc_valid[p] = chance(500);
        slc_flags[p] = (regime == 2) ? flags_t'($urandom % 4) : chance(5) ? flags_t'(1) : '0;
        sat[p]       = (regime == 3) ? chance(300) : chance(2);
        tloss[p]     = (regime == 4) && chance(5);
      end
      tim_sat = chance(2);
      fr_ack  = u_wrap.fr_req ? chance(20) : chance(1);

      ckpt_evt                  = '0;
      ckpt_evt.snap_done        = chance(10);
      ckpt_evt.snap_abandon     = chance(2);
      ckpt_evt.rb_done          = !quiet && chance(20);
      ckpt_evt.rb_empty         = !quiet && chance(2);
      ckpt_evt.rb_uncorrectable = !quiet && chance(2);
      ckpt_evt.rb_corrected     = chance(2);
      ckpt_status.bank[0]       = bank_state_e'($urandom % 3);
      ckpt_status.bank[1]       = chance(500) ? BankValid : BankEmpty;
      ckpt_status.snap_busy     = chance(100);
      ckpt_status.rb_busy       = chance(100);
    end

    $display("dk_fv_recov_tb: seed %0d, %0d cycles, %0d run clocks, %0d runs ended",
             Seed, Cycles, run_clocks, runs_ended);
    $display("dk_fv_recov_tb: %0d runs ended by the episode timer, longest run %0d clocks",
             runs_by_timer, longest_run);
    $display("dk_fv_recov_tb: %0d promotions, %0d assertion failures", promotions, failures);
    if (failures != 0) begin
      $fatal(1, "dk_fv_recov_tb: %0d assertion failures", failures);
    end
    if (run_clocks == 0 || runs_ended == 0 || runs_by_timer == 0) begin
      $fatal(1, "dk_fv_recov_tb: the progress property was not exercised");
    end
    $finish;
  end

endmodule
