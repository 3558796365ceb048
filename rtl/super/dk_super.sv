// ============================================================================
// dk_super.sv : supervisor, training schedule and coefficient export
// ============================================================================

`include "dk_assert.svh"

module dk_super
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic  clk_i,
  input logic  rst_ni,
  input ctrl_t ctrl_i,
  input mode_e mode_i,
  input cfg_t  cfg_i,

  // receive path state
  input logic [NumPairs-1:0][MseWidth-1:0]                   mse_i,
  input logic [NumPairs-1:0][ DfeTaps-1:0][DfeFiltWidth-1:0] dfe_taps_i,
  input train_cfg_t                                          train_cfg_i,
  input logic [NumPairs-1:0]                                 ffe_main_tap_i,
  input logic [NumPairs-1:0][GuardGainWidth-1:0]             dfe_gain_i,
  input logic [NumPairs-1:0][DfeFiltWidth-1:0]               dfe_b1_preset_i,

  // recovery inputs
  input rec_cfg_t                           rec_cfg_i,
  input logic      [NumPairs-1:0]           slc_valid_i,
  input flags_t    [NumPairs-1:0]           slc_flags_i,
  input cond_evt_t [NumPairs-1:0]           cond_evt_i,
  input logic      [NumPairs-1:0]           echo_sat_i,
  input logic      [NumPairs-1:0]           next_sat_i,
  input logic      [NumPairs-1:0]           ffe_sat_i,
  input logic      [NumPairs-1:0]           dfe_sat_i,
  input logic                               tim_sat_i,
  input logic      [NumPairs-1:0]           tloss_i,
  input logic                               fr_ack_i,
  input ckpt_evt_t                          ckpt_evt_i,
  input ckpt_status_t                       ckpt_status_i,

  // controls to every pair
  output adapt_t     adapt_o,
  output train_ctl_t train_o,

  // checkpoint commands and retrain requests
  output ckpt_cmd_t ckpt_cmd_o,
  output logic      fr_req_o,
  output logic      full_retrain_set_o,

  // export stream
  output logic                    ex_valid_o,
  input  logic                    ex_ready_i,
  output logic [             1:0] ex_pair_o,
  output logic [             5:0] ex_tap_o,
  output logic [ThpCoefWidth-1:0] ex_coef_o,
  output logic                    ex_last_o,

  // events and status
  output exp_evt_t      evt_o,
  output super_status_t status_o,
  output rec_evt_t      rec_evt_o,
  output rec_status_t   rec_status_o
);

  phase_e                      phase;
  logic   [AdaptStepWidth-1:0] ffe_shift;
  logic                        export_start;
  logic                        export_active;
  logic                        freeze_next;
  logic                        readapt_next;
  logic                        guard_fail;
  logic                        restart;
  logic                        train_stop;
  guard_status_t               guard_status;

  // tap 1 filter bits of every pair for the guard
  logic [NumPairs-1:0][DfeFiltWidth-1:0] dfe_b1;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      dfe_b1[p] = dfe_taps_i[p][0];
    end
  end

  // ==========================================================================
  // Training schedule
  // ==========================================================================

  dk_sched #(
    .ApBuild(ApBuild)
  ) u_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl_i),
    .mode_i        (mode_i),
    .cfg_i         (cfg_i),
    .train_cfg_i   (train_cfg_i),
    .mse_i         (mse_i),
    .export_busy_i (export_active),
    .freeze_next_i (freeze_next),
    .readapt_next_i(readapt_next),
    .main_tap_i    (ffe_main_tap_i),
    .gain_i        (dfe_gain_i),
    .b1_i          (dfe_b1),
    .b1_preset_i   (dfe_b1_preset_i),
    .adapt_o       (adapt_o),
    .train_o       (train_o),
    .phase_o       (phase),
    .ffe_shift_o   (ffe_shift),
    .export_start_o(export_start),
    .guard_fail_o  (guard_fail),
    .restart_o     (restart),
    .stop_o        (train_stop),
    .guard_status_o(guard_status)
  );

  // ==========================================================================
  // Recovery
  // ==========================================================================

  logic [NumPairs-1:0] sat;

  // The saturation bits of the adaptive units leave them from registers
  // without the flush mask, which is applied here.
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      sat[p] = cond_evt_i[p].sat || ((echo_sat_i[p] || next_sat_i[p] || ffe_sat_i[p]
            || dfe_sat_i[p]) && !ctrl_i.flush);
    end
  end

  dk_recov #(
    .ApBuild(ApBuild)
  ) u_recov (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctrl_i            (ctrl_i),
    .mode_i            (mode_i),
    .phase_i           (phase),
    .rec_cfg_i         (rec_cfg_i),
    .mse_i             (mse_i),
    .slc_valid_i       (slc_valid_i),
    .slc_flags_i       (slc_flags_i),
    .sat_i             (sat),
    .tim_sat_i         (tim_sat_i),
    .tloss_i           (tloss_i),
    .fr_ack_i          (fr_ack_i),
    .train_stop_i      (train_stop),
    .ckpt_evt_i        (ckpt_evt_i),
    .ckpt_status_i     (ckpt_status_i),
    .ckpt_cmd_o        (ckpt_cmd_o),
    .fr_req_o          (fr_req_o),
    .full_retrain_set_o(full_retrain_set_o),
    .freeze_next_o     (freeze_next),
    .readapt_next_o    (readapt_next),
    .evt_o             (rec_evt_o),
    .status_o          (rec_status_o)
  );

  logic unused_cond;
  always_comb begin
    unused_cond = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      unused_cond ^= ^{cond_evt_i[p].adc_missing, cond_evt_i[p].adc_offstrobe,
                       cond_evt_i[p].clip, cond_evt_i[p].impulse};
    end
  end

  // ==========================================================================
  // Export engine
  // ==========================================================================

  exp_evt_t export_evt;

  dk_export u_export (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .strobe_i  (ctrl_i.strobe),
    .flush_i   (ctrl_i.flush),
    .mode_i    (mode_i),
    .start_i   (export_start),
    .dfe_taps_i(dfe_taps_i),
    .ex_valid_o(ex_valid_o),
    .ex_ready_i(ex_ready_i),
    .ex_pair_o (ex_pair_o),
    .ex_tap_o  (ex_tap_o),
    .ex_coef_o (ex_coef_o),
    .ex_last_o (ex_last_o),
    .evt_o     (export_evt),
    .active_o  (export_active),
    .done_o    (status_o.done),
    .aborted_o (status_o.aborted),
    .limited_o (status_o.limited)
  );

  // export events beside the registered guard and restart events
  always_comb begin
    evt_o            = export_evt;
    evt_o.guard_fail = guard_fail;
    evt_o.restart    = restart;
  end

  assign status_o.guard     = guard_status;
  assign status_o.phase     = phase;
  assign status_o.ffe_shift = ffe_shift;
  assign status_o.active    = export_active;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, evt_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_rec_evt_known, rec_evt_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_rec_status_known, rec_status_o, clk_i, rst_ni)
  `DK_ASSERT(a_export_in_tadp, export_active |-> (phase == PhaseTadp), clk_i, rst_ni)
  `DK_ASSERT(a_no_init_during_export, !(export_active && (adapt_o.dfe_init || adapt_o.ffe_init)),
             clk_i, rst_ni)
  `DK_ASSERT(
    a_rollback_frozen,
    (rec_status_o.state == RecRollback) |-> !(adapt_o.echo_en || adapt_o.next_en
             || adapt_o.ffe_en || adapt_o.dfe_upd), clk_i, rst_ni)

endmodule
