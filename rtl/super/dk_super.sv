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

  // controls to every pair
  output adapt_t adapt_o,

  // export stream
  output logic                    ex_valid_o,
  input  logic                    ex_ready_i,
  output logic [             1:0] ex_pair_o,
  output logic [             5:0] ex_tap_o,
  output logic [ThpCoefWidth-1:0] ex_coef_o,
  output logic                    ex_last_o,

  // events and status
  output exp_evt_t      evt_o,
  output super_status_t status_o
);

  phase_e                      phase;
  logic   [AdaptStepWidth-1:0] ffe_shift;
  logic                        export_start;
  logic                        export_active;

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
    .mse_i         (mse_i),
    .export_busy_i (export_active),
    .adapt_o       (adapt_o),
    .phase_o       (phase),
    .ffe_shift_o   (ffe_shift),
    .export_start_o(export_start)
  );

  // ==========================================================================
  // Export engine
  // ==========================================================================

  dk_export u_export (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .strobe_i  (ctrl_i.strobe),
    .mode_i    (mode_i),
    .start_i   (export_start),
    .dfe_taps_i(dfe_taps_i),
    .ex_valid_o(ex_valid_o),
    .ex_ready_i(ex_ready_i),
    .ex_pair_o (ex_pair_o),
    .ex_tap_o  (ex_tap_o),
    .ex_coef_o (ex_coef_o),
    .ex_last_o (ex_last_o),
    .evt_o     (evt_o),
    .active_o  (export_active),
    .done_o    (status_o.done),
    .aborted_o (status_o.aborted),
    .limited_o (status_o.limited)
  );

  assign status_o.phase     = phase;
  assign status_o.ffe_shift = ffe_shift;
  assign status_o.active    = export_active;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, evt_o, clk_i, rst_ni)

endmodule
