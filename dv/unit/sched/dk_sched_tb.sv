// ============================================================================
// dk_sched_tb.sv : flat-port wrapper of dk_sched for its testbench
// ============================================================================

module dk_sched_tb
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // symbol strobe and modes
  input  logic        strobe_i,
  input  logic        flush_i,
  input  logic [ 1:0] rate_i,
  input  logic [ 1:0] cur_mode_i,
  input  logic [ 1:0] mode_i,

  // configuration
  input  logic        sched_en_i,
  input  logic        echo_en_i,
  input  logic        next_en_i,
  input  logic        ffe_en_i,
  input  logic        dfe_en_i,
  input  logic [ 4:0] canc_q_i,
  input  logic [ 4:0] canc_t_i,
  input  logic [ 4:0] canc_d_i,
  input  logic [ 4:0] ffe_start_i,
  input  logic [ 4:0] ffe_floor_i,
  input  logic [ 4:0] dfe_shift_i,
  input  logic [15:0] holdoff_i,
  input  logic [15:0] anneal_i,
  input  logic [15:0] q_settle_i,
  input  logic [15:0] t_settle_i,
  input  logic [23:0] export_mse_i,
  input  logic [15:0] export_dwell_i,
  input  logic        preset_en_i,
  input  logic        ffe_pc_i,
  input  logic [15:0] ffe_hold_i,
  input  logic [15:0] train_limit_i,
  input  logic        gain_en_i,
  input  logic        main_en_i,
  input  logic        b1_en_i,
  input  logic [ 3:0] restart_limit_i,
  input  logic [11:0] gain_min_i,
  input  logic [11:0] gain_max_i,
  input  logic [13:0] b1_window_i,

  // receive state, export and recovery
  input  logic [23:0] mse0_i,
  input  logic [23:0] mse1_i,
  input  logic [23:0] mse2_i,
  input  logic [23:0] mse3_i,
  input  logic        export_busy_i,
  input  logic        freeze_next_i,
  input  logic        readapt_next_i,

  // guard measures
  input  logic [ 3:0] main_tap_i,
  input  logic [15:0] gain0_i,
  input  logic [15:0] gain1_i,
  input  logic [15:0] gain2_i,
  input  logic [15:0] gain3_i,
  input  logic [15:0] b1_0_i,
  input  logic [15:0] b1_1_i,
  input  logic [15:0] b1_2_i,
  input  logic [15:0] b1_3_i,
  input  logic [15:0] b1_preset0_i,
  input  logic [15:0] b1_preset1_i,
  input  logic [15:0] b1_preset2_i,
  input  logic [15:0] b1_preset3_i,

  // controls
  output logic        agc_hold_o,
  output logic        dc_hold_o,
  output logic        blw_hold_o,
  output logic        tim_hold_o,
  output logic        echo_en_o,
  output logic        next_en_o,
  output logic        canc_quiet_o,
  output logic [ 5:0] canc_shift_o,
  output logic        ffe_en_o,
  output logic [ 4:0] ffe_shift_o,
  output logic        ffe_init_o,
  output logic        dfe_en_o,
  output logic        dfe_upd_o,
  output logic [ 4:0] dfe_shift_o,
  output logic        dfe_init_o,
  output logic        preset_o,
  output logic        ffe_pc_o,

  // schedule state and events
  output logic [ 2:0] phase_o,
  output logic [ 4:0] anneal_o,
  output logic        export_start_o,
  output logic        guard_fail_o,
  output logic        restart_o,
  output logic        stop_o,
  output logic [19:0] guard_status_o
);

  ctrl_t                                     ctrl;
  cfg_t                                      cfg;
  train_cfg_t                                train_cfg;
  logic       [NumPairs-1:0][MseWidth-1:0]   mse;
  logic       [NumPairs-1:0][GuardGainWidth-1:0] gain;
  logic       [NumPairs-1:0][DfeFiltWidth-1:0] b1;
  logic       [NumPairs-1:0][DfeFiltWidth-1:0] b1_preset;
  adapt_t                                    adapt;
  train_ctl_t                                train;
  phase_e                                    phase;

  always_comb begin
    ctrl        = '0;
    ctrl.strobe = strobe_i;
    ctrl.flush  = flush_i;
    ctrl.rate   = rate_e'(rate_i);
    ctrl.mode   = mode_e'(cur_mode_i);

    cfg              = '0;
    cfg.sched_en     = sched_en_i;
    cfg.echo_en      = echo_en_i;
    cfg.next_en      = next_en_i;
    cfg.ffe_en       = ffe_en_i;
    cfg.dfe_en       = dfe_en_i;
    cfg.canc_q_shift = canc_q_i;
    cfg.canc_t_shift = canc_t_i;
    cfg.canc_d_shift = canc_d_i;
    cfg.ffe_start    = ffe_start_i;
    cfg.ffe_floor    = ffe_floor_i;
    cfg.dfe_shift    = dfe_shift_i;
    cfg.holdoff      = holdoff_i;
    cfg.anneal       = anneal_i;
    cfg.q_settle     = q_settle_i;
    cfg.t_settle     = t_settle_i;
    cfg.export_mse   = export_mse_i;
    cfg.export_dwell = export_dwell_i;

    train_cfg               = '0;
    train_cfg.preset_en     = preset_en_i;
    train_cfg.ffe_pc        = ffe_pc_i;
    train_cfg.ffe_hold      = ffe_hold_i;
    train_cfg.train_limit   = train_limit_i;
    train_cfg.gain_en       = gain_en_i;
    train_cfg.main_en       = main_en_i;
    train_cfg.b1_en         = b1_en_i;
    train_cfg.restart_limit = restart_limit_i;
    train_cfg.gain_min      = gain_min_i;
    train_cfg.gain_max      = gain_max_i;
    train_cfg.b1_window     = b1_window_i;

    mse       = {mse3_i, mse2_i, mse1_i, mse0_i};
    gain      = {gain3_i, gain2_i, gain1_i, gain0_i};
    b1        = {b1_3_i, b1_2_i, b1_1_i, b1_0_i};
    b1_preset = {b1_preset3_i, b1_preset2_i, b1_preset1_i, b1_preset0_i};
  end

  dk_sched #(
    .ApBuild(ApBuild)
  ) u_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl),
    .mode_i        (mode_e'(mode_i)),
    .cfg_i         (cfg),
    .train_cfg_i   (train_cfg),
    .mse_i         (mse),
    .export_busy_i (export_busy_i),
    .freeze_next_i (freeze_next_i),
    .readapt_next_i(readapt_next_i),
    .main_tap_i    (main_tap_i),
    .gain_i        (gain),
    .b1_i          (b1),
    .b1_preset_i   (b1_preset),
    .adapt_o       (adapt),
    .train_o       (train),
    .phase_o       (phase),
    .ffe_shift_o   (anneal_o),
    .export_start_o(export_start_o),
    .guard_fail_o  (guard_fail_o),
    .restart_o     (restart_o),
    .stop_o        (stop_o),
    .guard_status_o(guard_status_o)
  );

  assign agc_hold_o   = adapt.agc_hold;
  assign dc_hold_o    = adapt.dc_hold;
  assign blw_hold_o   = adapt.blw_hold;
  assign tim_hold_o   = adapt.tim_hold;
  assign echo_en_o    = adapt.echo_en;
  assign next_en_o    = adapt.next_en;
  assign canc_quiet_o = adapt.canc_quiet;
  assign canc_shift_o = adapt.canc_shift;
  assign ffe_en_o     = adapt.ffe_en;
  assign ffe_shift_o  = adapt.ffe_shift;
  assign ffe_init_o   = adapt.ffe_init;
  assign dfe_en_o     = adapt.dfe_en;
  assign dfe_upd_o    = adapt.dfe_upd;
  assign dfe_shift_o  = adapt.dfe_shift;
  assign dfe_init_o   = adapt.dfe_init;
  assign preset_o     = train.preset;
  assign ffe_pc_o     = train.ffe_pc;
  assign phase_o      = phase;

endmodule
