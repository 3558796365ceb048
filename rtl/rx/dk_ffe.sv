// ============================================================================
// dk_ffe.sv : feed-forward equalizer
// ============================================================================

`include "dk_assert.svh"

module dk_ffe
  import dk_pkg::*;
#(
  parameter bit           ApBuild = 1'b0,
  parameter int unsigned  Taps    = FfeTaps,
  localparam int unsigned Lanes   = lanes_of(ApBuild)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  ctrl_t                             ctrl_i,
  input  cfg_t                              cfg_i,
  input  adapt_t                            adapt_i,
  input  train_ctl_t                        train_i,
  input  logic [1:0]                        pair_i,

  // canceller output
  input  logic                              canc_valid_i,
  input  mode_e                             canc_mode_i,
  input  flags_t                            canc_flags_i,
  input  logic [Lanes-1:0][CancWidth-1:0]   canc_data_i,

  // equalized values
  output logic                              ffe_valid_o,
  output mode_e                             ffe_mode_o,
  output flags_t                            ffe_flags_o,
  output logic [Lanes-1:0][SoftWidth-1:0]   ffe_soft_o,
  output logic [Lanes-1:0][UnfoldWidth-1:0] ffe_unfold_o,

  // slicer error
  input  logic                              err_valid_i,
  input  mode_e                             err_mode_i,
  input  flags_t                            err_flags_i,
  input  logic [Lanes-1:0][ErrWidth-1:0]    err_i,

  // adjoint error to the cancellers of the pair
  output adj_err_t                          adj_o,
  output logic                              sat_evt_o,
  output logic                              main_tap_o,

  // coefficient bus
  input  cbus_req_t                         cbus_req_i,
  output cbus_rsp_t                         cbus_rsp_o
);

  // ==========================================================================
  // Regressor, error products and lane sum (c+9 to c+22)
  // ==========================================================================

  logic                                window_flag;
  logic                                prod_valid;
  logic                                sum_valid;
  logic [Taps-1:0][FfeGradWidth-1:0]   lane_sum;

  dk_ffe_grad #(
    .Lanes (Lanes),
    .Taps  (Taps)
  ) u_grad (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (ctrl_i.flush),
    .canc_valid_i (canc_valid_i),
    .canc_data_i  (canc_data_i),
    .err_valid_i  (err_valid_i),
    .err_i        (err_i),
    .prod_valid_i (prod_valid),
    .sum_valid_i  (sum_valid),
    .grad_o       (lane_sum)
  );

  // ==========================================================================
  // Update tags and preconditioner passes (c+21 to c+26)
  // ==========================================================================

  logic                                grad_valid;
  logic                                grad_adapt;
  logic                                grad_data;
  logic                                grad_flag;
  logic [Taps-1:0][FfePcWidth-1:0]     grad;

  dk_ffe_lms #(
    .Taps (Taps)
  ) u_lms (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (ctrl_i.flush),
    .err_valid_i       (err_valid_i),
    .err_mode_i        (err_mode_i),
    .err_window_flag_i (window_flag),
    .grad_i            (lane_sum),
    .precond_i         (train_i.ffe_pc),
    .prod_valid_o      (prod_valid),
    .sum_valid_o       (sum_valid),
    .grad_valid_o      (grad_valid),
    .grad_adapt_o      (grad_adapt),
    .grad_data_o       (grad_data),
    .grad_flag_o       (grad_flag),
    .grad_o            (grad)
  );

  // ==========================================================================
  // Taps, presets, bus port and tap write (c+27)
  // ==========================================================================

  logic [Taps-1:0][FfeCoefWidth-1:0] coef;
  logic [Taps-1:0][FfeFiltWidth-1:0] filt_coef;
  logic                              filt_sat;
  logic                              adj_clamp;

  dk_ffe_coef #(
    .Lanes (Lanes),
    .Taps  (Taps)
  ) u_coef (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctrl_i       (ctrl_i),
    .cfg_i        (cfg_i),
    .adapt_i      (adapt_i),
    .train_i      (train_i),
    .pair_i       (pair_i),
    .err_valid_i  (err_valid_i),
    .err_flags_i  (err_flags_i),
    .grad_valid_i (grad_valid),
    .grad_adapt_i (grad_adapt),
    .grad_data_i  (grad_data),
    .grad_flag_i  (grad_flag),
    .grad_i       (grad),
    .coef_o       (coef),
    .window_o     (window_flag),
    .filt_sat_i   (filt_sat),
    .adj_clamp_i  (adj_clamp),
    .sat_evt_o    (sat_evt_o),
    .main_tap_o   (main_tap_o),
    .cbus_req_i   (cbus_req_i),
    .cbus_rsp_o   (cbus_rsp_o)
  );

  // ==========================================================================
  // Filter (c+8 to c+16)
  // ==========================================================================

  for (genvar k = 0; k < Taps; k++) begin : g_filt_coef
    assign filt_coef[k] = coef[k][FfeCoefWidth-1 -: FfeFiltWidth];
  end

  dk_ffe_filt #(
    .Lanes (Lanes),
    .Taps  (Taps)
  ) u_filt (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (ctrl_i.flush),
    .canc_valid_i (canc_valid_i),
    .canc_mode_i  (canc_mode_i),
    .canc_flags_i (canc_flags_i),
    .canc_data_i  (canc_data_i),
    .coef_i       (filt_coef),
    .ffe_valid_o  (ffe_valid_o),
    .ffe_mode_o   (ffe_mode_o),
    .ffe_flags_o  (ffe_flags_o),
    .ffe_soft_o   (ffe_soft_o),
    .ffe_unfold_o (ffe_unfold_o),
    .sat_o        (filt_sat)
  );

  // ==========================================================================
  // Adjoint error (c+21 to c+25)
  // ==========================================================================

  dk_ffe_adjoint #(
    .Lanes (Lanes),
    .Taps  (Taps)
  ) u_adjoint (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (ctrl_i.flush),
    .err_valid_i       (err_valid_i),
    .err_mode_i        (err_mode_i),
    .err_window_flag_i (window_flag),
    .err_i             (err_i),
    .coef_i            (coef),
    .adj_o             (adj_o),
    .clamp_o           (adj_clamp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_strobe_aligned, ffe_valid_o && !ctrl_i.flush |-> ctrl_i.strobe, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
