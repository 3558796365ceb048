// ============================================================================
// dk_dsp.sv : Disko-DSP top level, four pairs
// ============================================================================

`include "dk_assert.svh"

module dk_dsp
  import dk_pkg::*;
  import dk_diag_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes    = lanes_of(ApBuild),
  localparam int unsigned HistLen  = hist_len_of(ApBuild)
) (
  input logic clk_i,
  input logic rst_ni,

  // converters
  input  logic [NumPairs-1:0]                      adc_valid_i,
  input  logic [NumPairs-1:0][     Lanes-1:0][9:0] adc_data_i,
  output logic                                     dac_valid_o,
  output logic [NumPairs-1:0][     Lanes-1:0][9:0] dac_data_o,
  output logic [NumPairs-1:0][PhaseWidth-1:0]      phase_o,

  // PCS transmit and receive
  input  logic                                 tx_valid_i,
  output logic                                 tx_ready_o,
  input  logic [NumPairs-1:0][Lanes-1:0][ 3:0] tx_idx_i,
  output logic                                 rx_valid_o,
  output logic [NumPairs-1:0][Lanes-1:0][11:0] rx_soft_o,
  output logic [NumPairs-1:0][Lanes-1:0][ 3:0] rx_dec_o,

  // partner precoder coefficients
  input  logic        ld_valid_i,
  output logic        ld_ready_o,
  input  logic [ 1:0] ld_pair_i,
  input  logic [ 5:0] ld_tap_i,
  input  logic [15:0] ld_coef_i,
  input  logic        ld_last_i,

  // own precoder coefficients
  output logic        ex_valid_o,
  input  logic        ex_ready_i,
  output logic [ 1:0] ex_pair_o,
  output logic [ 5:0] ex_tap_o,
  output logic [15:0] ex_coef_o,
  output logic        ex_last_o,

  // link control
  input  logic [1:0] rate_i,
  input  logic [1:0] mode_i,
  input  logic       master_i,
  input  logic       fr_ack_i,
  output logic       fr_req_o,
  output logic       full_retrain_o,
  output logic       irq_o,

  // APB4
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o
);

  // ==========================================================================
  // Reset and control
  // ==========================================================================

  logic  rst_n;
  logic  run;
  ctrl_t ctrl;
  cfg_t  cfg;
  logic  rate_refused;

  dk_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n),
    .run_o (run)
  );

  // supervisor controls to every pair, its events and status
  adapt_t                                                         adapt;
  exp_evt_t                                                       exp_evt;
  super_status_t                                                  super_status;
  logic          [   NumPairs-1:0][DfeTaps-1:0][DfeFiltWidth-1:0] dfe_taps;
  train_cfg_t                                                     train_cfg;
  train_ctl_t                                                     train_ctl;
  logic          [   NumPairs-1:0]                                ffe_main_tap;
  logic          [   NumPairs-1:0][GuardGainWidth-1:0]              dfe_gain;
  logic          [   NumPairs-1:0][DfeFiltWidth-1:0]              dfe_b1_preset;
  logic                                                           full_retrain_set;

  // recovery configuration, events and status
  rec_cfg_t                                                       rec_cfg;
  rec_evt_t                                                       rec_evt;
  rec_status_t                                                    rec_status;

  // checkpoint store commands, events and status
  ckpt_cmd_t                                                      ckpt_cmd;
  ckpt_inject_t                                                   ckpt_inject;
  ckpt_evt_t                                                      ckpt_evt;
  ckpt_status_t                                                   ckpt_status;

  // cable diagnostic settings, results and events
  diag_cfg_t                                                      diag_cfg;
  diag_result_t  [   NumPairs-1:0]                                diag_result;
  diag_status_t                                                   diag_status;
  diag_evt_t                                                      diag_evt;

  // ==========================================================================
  // Coefficient bus
  // ==========================================================================

  // APB window request, arbitrated in dk_ckpt, and the holders' answers
  cbus_req_t                                                      apb_req;
  cbus_req_t                                                      cbus_req;
  cbus_rsp_t     [CbusHolders-1:0]                                cbus_rsp;
  cbus_rsp_t                                                      cbus_rsp_any;

  // Every answer comes from a holder's register and is zero without a hit,
  // so the OR is the answer of the one holder that hit.
  always_comb begin
    cbus_rsp_any = '0;
    for (int h = 0; h < CbusHolders; h++) begin
      cbus_rsp_any.hit |= cbus_rsp[h].hit;
      cbus_rsp_any.rdata |= cbus_rsp[h].rdata;
    end
  end

  // ==========================================================================
  // Transmit path
  // ==========================================================================

  logic                                                           hist_valid;
  logic          [   NumPairs-1:0][  Lanes-1:0][             9:0] hist_code;
  logic          [   NumPairs-1:0]                                thp_set_ready;
  tx_evt_t                                                        tx_evt;

  dk_thp #(
    .ApBuild(ApBuild)
  ) u_thp (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .run_i              (run),
    .ctrl_i             (ctrl),
    .mode_i             (mode_e'(mode_i)),
    .tx_valid_i         (tx_valid_i),
    .tx_ready_o         (tx_ready_o),
    .tx_idx_i           (tx_idx_i),
    .ld_valid_i         (ld_valid_i),
    .ld_ready_o         (ld_ready_o),
    .ld_pair_i          (ld_pair_i),
    .ld_tap_i           (ld_tap_i),
    .ld_coef_i          (ld_coef_i),
    .ld_last_i          (ld_last_i),
    .dac_valid_o        (dac_valid_o),
    .dac_data_o         (dac_data_o),
    .hist_valid_o       (hist_valid),
    .hist_code_o        (hist_code),
    .set_ready_o        (thp_set_ready),
    .full_retrain_set_i (full_retrain_set),
    .full_retrain_o     (full_retrain_o),
    .evt_o              (tx_evt),
    .cbus_req_i         (cbus_req),
    .cbus_rsp_o         (cbus_rsp[CbusIdxThp])
  );

  // ==========================================================================
  // Receive path, one slice per pair
  // ==========================================================================

  logic      [NumPairs-1:0][ HistLen-1:0][               9:0] hist;

  logic      [NumPairs-1:0]                                   slc_valid;
  mode_e     [NumPairs-1:0]                                   slc_mode;
  flags_t    [NumPairs-1:0]                                   slc_flags;
  logic      [NumPairs-1:0][   Lanes-1:0][      ErrWidth-1:0] slc_err;
  logic      [NumPairs-1:0]                                   blw_valid;
  mode_e     [NumPairs-1:0]                                   blw_mode;
  flags_t    [NumPairs-1:0]                                   blw_flags;
  logic      [NumPairs-1:0][   Lanes-1:0][      ErrWidth-1:0] blw_err;
  logic      [NumPairs-1:0][   Lanes-1:0][   UnfoldWidth-1:0] tim_y;
  logic      [NumPairs-1:0][   Lanes-1:0][UnfoldDecWidth-1:0] tim_d;
  logic      [NumPairs-1:0][   Lanes-1:0][     SoftWidth-1:0] rx_soft;
  logic      [NumPairs-1:0][   Lanes-1:0][      IdxWidth-1:0] rx_dec;
  logic      [NumPairs-1:0][MseWidth-1:0]                     mse;

  cond_evt_t [NumPairs-1:0]                                   cond_evt;
  logic      [NumPairs-1:0]                                   echo_sat;
  logic      [NumPairs-1:0]                                   next_sat;
  logic      [NumPairs-1:0]                                   ffe_sat;
  logic      [NumPairs-1:0]                                   dfe_sat;
  adj_err_t  [NumPairs-1:0]                                   adj_err;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair

    // aggressors in increasing pair order, skipping the victim
    localparam int unsigned Agg0 = (p == 0) ? 1 : 0;
    localparam int unsigned Agg1 = (p <= 1) ? 2 : 1;
    localparam int unsigned Agg2 = (p <= 2) ? 3 : 2;

    logic                                                         cond_valid;
    mode_e                                                        cond_mode;
    flags_t                                                       cond_flags;
    logic   [       Lanes-1:0][SampleWidth-1:0]                   cond_data;

    logic                                                         next_valid;
    logic   [NumAggressor-1:0][      Lanes-1:0][ReplicaWidth-1:0] next_replica;

    logic                                                         canc_valid;
    mode_e                                                        canc_mode;
    flags_t                                                       canc_flags;
    logic   [       Lanes-1:0][  CancWidth-1:0]                   canc_data;

    logic                                                         ffe_valid;
    mode_e                                                        ffe_mode;
    flags_t                                                       ffe_flags;
    logic   [       Lanes-1:0][  SoftWidth-1:0]                   ffe_soft;
    logic   [       Lanes-1:0][UnfoldWidth-1:0]                   ffe_unfold;

    logic                                                         sum_valid;
    mode_e                                                        sum_mode;
    flags_t                                                       sum_flags;
    logic   [       Lanes-1:0][  SoftWidth-1:0]                   sum_soft;
    logic   [       Lanes-1:0][UnfoldWidth-1:0]                   sum_unfold;

    dk_rxcond #(
      .ApBuild(ApBuild)
    ) u_rxcond (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .cfg_i       (cfg),
      .adapt_i     (adapt),
      .pair_i      (2'(p)),
      .adc_valid_i (adc_valid_i[p]),
      .adc_data_i  (adc_data_i[p]),
      .blw_valid_i (blw_valid[p]),
      .blw_mode_i  (blw_mode[p]),
      .blw_flags_i (blw_flags[p]),
      .blw_err_i   (blw_err[p]),
      .cond_valid_o(cond_valid),
      .cond_mode_o (cond_mode),
      .cond_flags_o(cond_flags),
      .cond_data_o (cond_data),
      .evt_o       (cond_evt[p]),
      .cbus_req_i  (cbus_req),
      .cbus_rsp_o  (cbus_rsp[p])
    );

    dk_next #(
      .ApBuild(ApBuild)
    ) u_next (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .pair_i      (2'(p)),
      .hist_valid_i(hist_valid),
      .hist_i      ({hist[Agg2], hist[Agg1], hist[Agg0]}),
      .rep_valid_o (next_valid),
      .rep_o       (next_replica),
      .sat_evt_o   (next_sat[p]),
      .adapt_i     (adapt),
      .adj_i       (adj_err[p]),
      .canc_valid_i(canc_valid),
      .canc_mode_i (canc_mode),
      .canc_flags_i(canc_flags),
      .canc_data_i (canc_data),
      .cbus_req_i  (cbus_req),
      .cbus_rsp_o  (cbus_rsp[NumPairs+p])
    );

    dk_echo #(
      .ApBuild(ApBuild)
    ) u_echo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .pair_i      (2'(p)),
      .hist_valid_i(hist_valid),
      .hist_code_i (hist_code[p]),
      .hist_o      (hist[p]),
      .cond_valid_i(cond_valid),
      .cond_mode_i (cond_mode),
      .cond_flags_i(cond_flags),
      .cond_data_i (cond_data),
      .next_valid_i(next_valid),
      .next_i      (next_replica),
      .canc_valid_o(canc_valid),
      .canc_mode_o (canc_mode),
      .canc_flags_o(canc_flags),
      .canc_data_o (canc_data),
      .sat_evt_o   (echo_sat[p]),
      .adapt_i     (adapt),
      .adj_i       (adj_err[p]),
      .cbus_req_i  (cbus_req),
      .cbus_rsp_o  (cbus_rsp[2*NumPairs+p])
    );

    dk_ffe #(
      .ApBuild(ApBuild)
    ) u_ffe (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .cfg_i       (cfg),
      .adapt_i     (adapt),
      .train_i     (train_ctl),
      .pair_i      (2'(p)),
      .canc_valid_i(canc_valid),
      .canc_mode_i (canc_mode),
      .canc_flags_i(canc_flags),
      .canc_data_i (canc_data),
      .ffe_valid_o (ffe_valid),
      .ffe_mode_o  (ffe_mode),
      .ffe_flags_o (ffe_flags),
      .ffe_soft_o  (ffe_soft),
      .ffe_unfold_o(ffe_unfold),
      .err_valid_i (slc_valid[p]),
      .err_mode_i  (slc_mode[p]),
      .err_flags_i (slc_flags[p]),
      .err_i       (slc_err[p]),
      .adj_o       (adj_err[p]),
      .sat_evt_o   (ffe_sat[p]),
      .main_tap_o  (ffe_main_tap[p]),
      .cbus_req_i  (cbus_req),
      .cbus_rsp_o  (cbus_rsp[3*NumPairs+p])
    );

    dk_dfe #(
      .ApBuild(ApBuild)
    ) u_dfe (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .pair_i      (2'(p)),
      .adapt_i     (adapt),
      .train_i     (train_ctl),
      .ffe_valid_i (ffe_valid),
      .ffe_mode_i  (ffe_mode),
      .ffe_flags_i (ffe_flags),
      .ffe_soft_i  (ffe_soft),
      .ffe_unfold_i(ffe_unfold),
      .sum_valid_o (sum_valid),
      .sum_mode_o  (sum_mode),
      .sum_flags_o (sum_flags),
      .sum_soft_o  (sum_soft),
      .sum_unfold_o(sum_unfold),
      .filt_o      (dfe_taps[p]),
      .gain_o      (dfe_gain[p]),
      .b1_preset_o (dfe_b1_preset[p]),
      .sat_evt_o   (dfe_sat[p]),
      .cbus_req_i  (cbus_req),
      .cbus_rsp_o  (cbus_rsp[4*NumPairs+p])
    );

    dk_slicer #(
      .ApBuild(ApBuild)
    ) u_slicer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .cfg_i       (cfg),
      .sum_valid_i (sum_valid),
      .sum_mode_i  (sum_mode),
      .sum_flags_i (sum_flags),
      .sum_soft_i  (sum_soft),
      .sum_unfold_i(sum_unfold),
      .slc_valid_o (slc_valid[p]),
      .slc_mode_o  (slc_mode[p]),
      .slc_flags_o (slc_flags[p]),
      .slc_soft_o  (rx_soft[p]),
      .slc_dec_o   (rx_dec[p]),
      .slc_err_o   (slc_err[p]),
      .tim_y_o     (tim_y[p]),
      .tim_d_o     (tim_d[p]),
      .mse_o       (mse[p]),
      .blw_valid_o (blw_valid[p]),
      .blw_mode_o  (blw_mode[p]),
      .blw_flags_o (blw_flags[p]),
      .blw_err_o   (blw_err[p])
    );

  end : g_pair

  assign rx_valid_o = slc_valid[0];
  assign rx_soft_o  = rx_soft;
  assign rx_dec_o   = rx_dec;

  // ==========================================================================
  // Timing recovery and strobe
  // ==========================================================================

  logic [NumPairs-1:0] tloss_evt;
  logic                tim_sat_evt;

  dk_timing #(
    .ApBuild(ApBuild)
  ) u_timing (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .run_i         (run),
    .rate_i        (rate_e'(rate_i)),
    .mode_i        (mode_e'(mode_i)),
    .master_i      (master_i),
    .cfg_i         (cfg),
    .adapt_i       (adapt),
    .ctrl_o        (ctrl),
    .rate_refused_o(rate_refused),
    .slc_valid_i   (slc_valid),
    .slc_mode_i    (slc_mode),
    .slc_flags_i   (slc_flags),
    .tim_y_i       (tim_y),
    .tim_d_i       (tim_d),
    .phase_o       (phase_o),
    .tloss_evt_o   (tloss_evt),
    .tim_sat_evt_o (tim_sat_evt),
    .cbus_req_i    (cbus_req),
    .cbus_rsp_o    (cbus_rsp[CbusIdxTim])
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  dk_regs #(
    .ApBuild(ApBuild)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .ctrl_i        (ctrl),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .cfg_o         (cfg),
    .train_cfg_o   (train_cfg),
    .rec_cfg_o     (rec_cfg),
    .ckpt_inject_o (ckpt_inject),
    .cbus_req_o    (apb_req),
    .cbus_rsp_i    (cbus_rsp_any),
    .cond_evt_i    (cond_evt),
    .echo_sat_i    (echo_sat),
    .next_sat_i    (next_sat),
    .ffe_sat_i     (ffe_sat),
    .tx_evt_i      (tx_evt),
    .rate_refused_i(rate_refused),
    .tloss_evt_i   (tloss_evt),
    .tim_sat_i     (tim_sat_evt),
    .dfe_sat_i     (dfe_sat),
    .exp_evt_i     (exp_evt),
    .super_status_i(super_status),
    .ckpt_evt_i    (ckpt_evt),
    .rec_evt_i     (rec_evt),
    .diag_evt_i    (diag_evt),
    .thp_ready_i   (thp_set_ready),
    .full_retrain_i(full_retrain_o),
    .mse_i         (mse),
    .phase_i       (phase_o),
    .guard_gain_i  (dfe_gain),
    .ckpt_status_i (ckpt_status),
    .rec_status_i  (rec_status),
    .irq_o         (irq_o),
    .diag_cfg_o    (diag_cfg),
    .diag_result_i (diag_result),
    .diag_status_i (diag_status)
  );

  // ==========================================================================
  // Supervisor
  // ==========================================================================

  dk_super #(
    .ApBuild(ApBuild)
  ) u_super (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ctrl_i             (ctrl),
    .mode_i             (mode_e'(mode_i)),
    .cfg_i              (cfg),
    .mse_i              (mse),
    .dfe_taps_i         (dfe_taps),
    .train_cfg_i        (train_cfg),
    .ffe_main_tap_i     (ffe_main_tap),
    .dfe_gain_i         (dfe_gain),
    .dfe_b1_preset_i    (dfe_b1_preset),
    .adapt_o            (adapt),
    .train_o            (train_ctl),
    .ex_valid_o         (ex_valid_o),
    .ex_ready_i         (ex_ready_i),
    .ex_pair_o          (ex_pair_o),
    .ex_tap_o           (ex_tap_o),
    .ex_coef_o          (ex_coef_o),
    .ex_last_o          (ex_last_o),
    .evt_o              (exp_evt),
    .status_o           (super_status),
    .rec_cfg_i          (rec_cfg),
    .slc_valid_i        (slc_valid),
    .slc_flags_i        (slc_flags),
    .cond_evt_i         (cond_evt),
    .echo_sat_i         (echo_sat),
    .next_sat_i         (next_sat),
    .ffe_sat_i          (ffe_sat),
    .dfe_sat_i          (dfe_sat),
    .tim_sat_i          (tim_sat_evt),
    .tloss_i            (tloss_evt),
    .fr_ack_i           (fr_ack_i),
    .ckpt_evt_i         (ckpt_evt),
    .ckpt_status_i      (ckpt_status),
    .ckpt_cmd_o         (ckpt_cmd),
    .fr_req_o           (fr_req_o),
    .full_retrain_set_o (full_retrain_set),
    .rec_evt_o          (rec_evt),
    .rec_status_o       (rec_status)
  );

  // ==========================================================================
  // Checkpoint store and bus arbiter
  // ==========================================================================

  cbus_rd_req_t diag_req;
  logic         diag_flush;
  logic         diag_ready;
  cbus_rd_rsp_t diag_rsp;

  dk_ckpt #(
    .ApBuild(ApBuild)
  ) u_ckpt (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .run_i       (run),
    .ctrl_i      (ctrl),
    .apb_req_i   (apb_req),
    .diag_req_i  (diag_req),
    .diag_flush_i(diag_flush),
    .diag_ready_o(diag_ready),
    .diag_rsp_o  (diag_rsp),
    .cbus_req_o  (cbus_req),
    .cbus_rsp_i  (cbus_rsp_any),
    .cmd_i       (ckpt_cmd),
    .inject_i    (ckpt_inject),
    .evt_o       (ckpt_evt),
    .status_o    (ckpt_status)
  );

  // ==========================================================================
  // Cable diagnostics
  // ==========================================================================

  dk_diag #(
    .ApBuild(ApBuild)
  ) u_diag (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .ctrl_i    (ctrl),
    .rb_start_i(ckpt_cmd.rb_start),
    .cfg_i     (diag_cfg),
    .req_o     (diag_req),
    .flush_o   (diag_flush),
    .ready_i   (diag_ready),
    .rsp_i     (diag_rsp),
    .result_o  (diag_result),
    .status_o  (diag_status),
    .evt_o     (diag_evt)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [CbusHolders-1:0] cbus_hits;

  always_comb begin
    for (int h = 0; h < CbusHolders; h++) begin
      cbus_hits[h] = cbus_rsp[h].hit;
    end
  end

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_one_hit, $onehot0(cbus_hits), clk_i, rst_n)
  /* verilator lint_on SYNCASYNCNET */

endmodule
