// ============================================================================
// dk_fv_sat_tb.sv : random simulation of the saturation harnesses
// ============================================================================

module dk_fv_sat_tb;
  import dk_pkg::*;

  localparam int unsigned Seed         = 32'd33107;
  localparam int unsigned Cycles       = 100000;
  localparam int unsigned CounterWidth = 3;
  localparam int unsigned CancTaps     = 16;
  localparam int unsigned CancSlots    = CancTaps / CancBlocks;
  localparam int unsigned Lanes        = lanes_of(1'b0);
  localparam int unsigned FfeWrite     = RxLatency + 7;
  localparam int unsigned GainRunStart = 20000;
  localparam int unsigned GainRunEnd   = 90000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Harnesses
  // ==========================================================================

  logic counter_clear;
  logic counter_event;

  dk_fv_sat_counter #(
    .Width (CounterWidth)
  ) u_counter (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .clear_i (counter_clear),
    .event_i (counter_event)
  );

  logic                                         canc_valid;
  logic [$clog2(CancBlocks)-1:0]                canc_block;
  logic [CancShiftWidth-1:0]                    canc_shift;
  logic [0:0][CancSlots-1:0][CancGradWidth-1:0] canc_grad;

  dk_fv_sat_canc #(
    .Taps (CancTaps)
  ) u_canc (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .upd_valid_i (canc_valid),
    .upd_block_i (canc_block),
    .upd_shift_i (canc_shift),
    .upd_grad_i  (canc_grad)
  );

  logic                                 flush;
  logic                                 ffe_canc_valid;
  logic [Lanes-1:0][CancWidth-1:0]      ffe_canc_data;
  logic                                 ffe_err_valid;
  mode_e                                ffe_err_mode;
  logic                                 ffe_err_flag;
  logic [Lanes-1:0][ErrWidth-1:0]       ffe_err;
  logic                                 ffe_precond;
  logic [AdaptStepWidth-1:0]            ffe_shift;
  logic [FfeTaps-1:0][FfeCoefWidth-1:0] ffe_coef;

  dk_fv_sat_ffe #(
    .Lanes (Lanes)
  ) u_ffe (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .flush_i           (flush),
    .canc_valid_i      (ffe_canc_valid),
    .canc_data_i       (ffe_canc_data),
    .err_valid_i       (ffe_err_valid),
    .err_mode_i        (ffe_err_mode),
    .err_window_flag_i (ffe_err_flag),
    .err_i             (ffe_err),
    .precond_i         (ffe_precond),
    .enable_i          (1'b1),
    .shift_i           (ffe_shift),
    .coef_i            (ffe_coef)
  );

  ctrl_t                             ctrl;
  adapt_t                            adapt;
  train_ctl_t                        train;
  logic                              dfe_valid;
  mode_e                             dfe_mode;
  flags_t                            dfe_flags;
  logic [Lanes-1:0][SoftWidth-1:0]   dfe_soft;
  logic [Lanes-1:0][UnfoldWidth-1:0] dfe_unfold;
  logic [SoftWidth-1:0]              dfe_level;

  dk_fv_sat_dfe #(
    .ApBuild (1'b0)
  ) u_dfe (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .ctrl_i       (ctrl),
    .adapt_i      (adapt),
    .train_i      (train),
    .ffe_valid_i  (dfe_valid),
    .ffe_mode_i   (dfe_mode),
    .ffe_flags_i  (dfe_flags),
    .ffe_soft_i   (dfe_soft),
    .ffe_unfold_i (dfe_unfold)
  );

  logic                                               tim_master;
  cfg_t                                               tim_cfg;
  logic [NumPairs-1:0]                                tim_valid;
  mode_e [NumPairs-1:0]                               tim_mode;
  flags_t [NumPairs-1:0]                              tim_flags;
  logic [NumPairs-1:0][Lanes-1:0][UnfoldWidth-1:0]    tim_y;
  logic [NumPairs-1:0][Lanes-1:0][UnfoldDecWidth-1:0] tim_d;

  dk_fv_sat_timing #(
    .ApBuild (1'b0)
  ) u_timing (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .rate_i      (Rate10G),
    .mode_i      (ModeTrain),
    .master_i    (tim_master),
    .cfg_i       (tim_cfg),
    .adapt_i     ('0),
    .slc_valid_i (tim_valid),
    .slc_mode_i  (tim_mode),
    .slc_flags_i (tim_flags),
    .tim_y_i     (tim_y),
    .tim_d_i     (tim_d)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  int unsigned failures;

  `define DK_FV_CHECK(name, prop) \
    name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
      else begin failures++; $error("%s failed", `"name`"); end

  localparam logic [CounterWidth-1:0] CountMax = '1;

  `DK_FV_CHECK(a_counter_exact, u_counter.count == u_counter.expected)
  `DK_FV_CHECK(a_counter_holds, counter_event && !counter_clear && u_counter.count == CountMax
                                |=> u_counter.count == CountMax)
  `DK_FV_CHECK(a_counter_steps, counter_event && !counter_clear && u_counter.count != CountMax
                                |=> u_counter.count == $past(u_counter.count) + 1'b1)

  `DK_FV_CHECK(a_canc_words, 1'b1 |=> u_canc.u_coef.coef_q == $past(u_canc.expected))
  `DK_FV_CHECK(a_canc_event, u_canc.upd_sat == u_canc.clamp_any)

  `DK_FV_CHECK(a_ffe_words, u_ffe.u_lms.tag_q[FfeWrite].valid
                            |-> u_ffe.upd_coef == u_ffe.expected && u_ffe.upd_sat == u_ffe.clamp)
  `DK_FV_CHECK(a_ffe_passes, u_ffe.pass_ok)

  `DK_FV_CHECK(a_dfe_words, u_dfe.u_dfe.upd && !u_dfe.u_dfe.init
                            |=> u_dfe.u_dfe.coef_q == $past(u_dfe.expected))
  `DK_FV_CHECK(a_dfe_event, 1'b1 |=> u_dfe.sat_evt == $past(u_dfe.u_dfe.upd && (|u_dfe.clamp)
                                                            || u_dfe.sum_clamp))
  `DK_FV_CHECK(a_dfe_gain_bound, u_dfe.gain_bound_ok)

  `DK_FV_CHECK(a_tim_integ, u_timing.u_timing.integ_update
                            |=> 48'(u_timing.u_timing.integ_q) == $past(u_timing.integ_next))
  `DK_FV_CHECK(a_tim_phase, u_timing.u_timing.loop_update
                            |=> 48'(u_timing.u_timing.phase_q) == $past(u_timing.phase_next))
  `DK_FV_CHECK(a_tim_event, 1'b1 |=> u_timing.tim_sat_evt == $past(u_timing.event_d))

  for (genvar p = 0; p < NumPairs; p++) begin : g_offset
    `DK_FV_CHECK(a_tim_offset, u_timing.u_timing.offset_update[p]
                               |=> 48'($signed(u_timing.g_pair[p].offset))
                                   == $past(u_timing.offset_next[p]))
  end

  // ==========================================================================
  // Exercise counts: clamps seen by each check
  // ==========================================================================

  int unsigned counter_clamps;
  int unsigned canc_clamps;
  int unsigned ffe_clamps;
  int unsigned ffe_pair_steps;
  int unsigned ffe_precond_steps;
  int unsigned dfe_clamps;
  int unsigned dfe_gain_blocks;
  int unsigned tim_clamps;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (counter_event && !counter_clear && u_counter.count == CountMax) begin
        counter_clamps <= counter_clamps + 1;
      end
      if (u_canc.clamp_any) begin
        canc_clamps <= canc_clamps + 1;
      end
      if (u_ffe.u_lms.tag_q[FfeWrite].valid && (|u_ffe.clamp)) begin
        ffe_clamps <= ffe_clamps + 1;
      end
      if (u_ffe.u_lms.tag_q[FfeWrite].valid && u_ffe.data) begin
        ffe_pair_steps <= ffe_pair_steps + 1;
      end
      if (u_ffe.u_lms.tag_q[FfeWrite].valid && u_ffe.u_lms.tag_q[FfeWrite].precond) begin
        ffe_precond_steps <= ffe_precond_steps + 1;
      end
      if (u_dfe.u_dfe.term_valid_q && u_dfe.u_dfe.term_train_q && u_dfe.u_dfe.term_clean_q
          && u_dfe.u_dfe.block_done) begin
        dfe_gain_blocks <= dfe_gain_blocks + 1;
      end
      if (u_dfe.u_dfe.upd && (|u_dfe.clamp)) begin
        dfe_clamps <= dfe_clamps + 1;
      end
      if (u_timing.event_d) begin
        tim_clamps <= tim_clamps + 1;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // a gain block needs 16,384 symbols with no flush and no other mode
  function automatic logic gain_run(input int unsigned cycle);
    return (cycle >= GainRunStart) && (cycle < GainRunEnd);
  endfunction

  initial begin
    void'($urandom(Seed));
    failures       = 0;
    counter_clamps = 0;
    canc_clamps    = 0;
    ffe_clamps     = 0;
    ffe_pair_steps = 0;
    ffe_precond_steps = 0;
    dfe_clamps     = 0;
    dfe_gain_blocks = 0;
    tim_clamps     = 0;
    rst_n          = 1'b0;
    counter_clear  = 1'b0;
    counter_event  = 1'b0;
    canc_valid     = 1'b0;
    canc_block     = '0;
    canc_shift     = '0;
    canc_grad      = '0;
    flush          = 1'b0;
    ffe_canc_valid = 1'b0;
    ffe_canc_data  = '0;
    ffe_err_valid  = 1'b0;
    ffe_err_mode   = ModeTrain;
    ffe_err_flag   = 1'b0;
    ffe_err        = '0;
    ffe_precond    = 1'b0;
    ffe_shift      = '0;
    ffe_coef       = '0;
    ctrl           = '0;
    adapt          = '0;
    train          = '0;
    dfe_valid      = 1'b0;
    dfe_mode       = ModeTrain;
    dfe_flags      = '0;
    dfe_soft       = '0;
    dfe_unfold     = '0;
    dfe_level      = '0;
    tim_master     = 1'b0;
    tim_cfg        = '0;
    tim_valid      = '0;
    tim_mode       = '{default: ModeTrain};
    tim_flags      = '0;
    tim_y          = '0;
    tim_d          = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // statistics counter
      counter_clear = chance(30);
      counter_event = chance(600);

      // canceller: small shifts drive the words to both rails
      canc_valid = chance(700);
      canc_block = 3'($urandom);
      canc_shift = chance(900) ? CancShiftWidth'($urandom % 6) : CancShiftWidth'($urandom);
      for (int j = 0; j < CancSlots; j++) begin
        canc_grad[0][j] = CancGradWidth'($urandom);
      end

      // FFE: a delayed canceller output meets every error
      flush          = chance(1);
      ffe_canc_valid = (cycle % 2) == 0;
      ffe_canc_data  = {Lanes{CancWidth'($urandom)}};
      ffe_err_valid  = u_ffe.u_grad.delay_valid_q[RxLatency] && !flush;
      ffe_err_mode   = chance(500) ? ModeData : ModeTrain;
      ffe_err_flag   = chance(20);
      ffe_err        = {Lanes{ErrWidth'($urandom)}};
      ffe_precond    = chance(500);
      ffe_shift      = chance(800) ? AdaptStepWidth'($urandom % 8) : AdaptStepWidth'($urandom);
      for (int k = 0; k < FfeTaps; k++) begin
        ffe_coef[k] = chance(300) ? {chance(500) ? 2'b01 : 2'b10, 26'($urandom)}
                                  : FfeCoefWidth'($urandom);
      end

      // DFE
      ctrl.flush      = flush && !gain_run(cycle);
      adapt.dfe_upd   = !chance(50);
      adapt.dfe_en    = chance(500);
      adapt.dfe_init  = ($urandom % 20000) == 0;
      train.preset    = chance(500);
      adapt.dfe_shift = chance(900) ? AdaptStepWidth'($urandom % 4) : AdaptStepWidth'($urandom);
      dfe_valid       = (cycle % 2) == 0;
      // long TRAIN runs let the gain blocks complete
      if (gain_run(cycle)) begin
        dfe_mode = ModeTrain;
      end else if (($urandom % 5000) == 0) begin
        dfe_mode = chance(800) ? ModeTrain : mode_e'($urandom % 4);
      end
      dfe_flags       = chance(5) ? flags_t'(1) : '0;
      // runs of one large level give errors of one sign, which walk the taps
      // to a rail
      if (chance(3)) begin
        dfe_level = SoftWidth'($urandom);
      end
      dfe_soft        = chance(700) ? {Lanes{dfe_level}} : {Lanes{SoftWidth'($urandom)}};
      dfe_unfold      = {Lanes{UnfoldWidth'($urandom)}};

      // timing loop: large errors and small shifts reach the rails
      if (chance(2)) begin
        tim_master = !tim_master;
      end
      tim_cfg.tim_en       = 1'b1;
      tim_cfg.tim_kp_shift = 5'($urandom % 4);
      tim_cfg.tim_ki_shift = 5'($urandom % 6);
      tim_cfg.tim_ko_shift = 5'($urandom % 4);
      tim_cfg.tim_limit    = 3'($urandom);
      tim_valid            = {NumPairs{u_timing.u_timing.ctrl.strobe}};
      for (int p = 0; p < NumPairs; p++) begin
        tim_mode[p]  = chance(500) ? ModeData : ModeTrain;
        tim_flags[p] = chance(10) ? flags_t'(2) : '0;
        tim_y[p]     = {Lanes{UnfoldWidth'($urandom)}};
        tim_d[p]     = {Lanes{UnfoldDecWidth'($urandom)}};
      end
    end

    $display("dk_fv_sat_tb: seed %0d, %0d cycles, %0d assertion failures", Seed, Cycles, failures);
    $display("dk_fv_sat_tb: clamps seen: counter %0d, canceller %0d, FFE %0d, DFE %0d, timing %0d",
             counter_clamps, canc_clamps, ffe_clamps, dfe_clamps, tim_clamps);
    $display("dk_fv_sat_tb: %0d FFE steps of the cursor pair, %0d preconditioned FFE steps",
             ffe_pair_steps, ffe_precond_steps);
    $display("dk_fv_sat_tb: %0d DFE gain blocks", dfe_gain_blocks);
    if (failures != 0) begin
      $fatal(1, "dk_fv_sat_tb: %0d assertion failures", failures);
    end
    if (counter_clamps == 0 || canc_clamps == 0 || ffe_clamps == 0 || ffe_pair_steps == 0
        || ffe_precond_steps == 0 || dfe_clamps == 0 || dfe_gain_blocks == 0 || tim_clamps == 0) begin
      $fatal(1, "dk_fv_sat_tb: a saturation check was not exercised");
    end
    $finish;
  end

endmodule
