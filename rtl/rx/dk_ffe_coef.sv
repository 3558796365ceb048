// ============================================================================
// dk_ffe_coef.sv : FFE taps, presets, bus port and tap write
// ============================================================================

`include "dk_assert.svh"

module dk_ffe_coef
  import dk_pkg::*;
#(
  parameter int unsigned Lanes = 2,
  parameter int unsigned Taps  = FfeTaps
) (
  input  logic                              clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ctrl_t                             ctrl_i,
  input  cfg_t                              cfg_i,
  input  adapt_t                            adapt_i,
  input  train_ctl_t                        train_i,
  input  logic [1:0]                        pair_i,

  // slicer flags
  input  logic                              err_valid_i,
  input  flags_t                            err_flags_i,

  // preconditioned gradient of the update part (c+27)
  input  logic                              grad_valid_i,
  input  logic                              grad_adapt_i,
  input  logic                              grad_data_i,
  input  logic                              grad_flag_i,
  input  logic [Taps-1:0][FfePcWidth-1:0]   grad_i,

  // taps and error window flag to the filter, the update and the adjoint
  output logic [Taps-1:0][FfeCoefWidth-1:0] coef_o,
  output logic                              window_o,

  // clamps of the filter (c+20) and the adjoint
  input  logic                              filt_sat_i,
  input  logic                              adj_clamp_i,

  output logic                              sat_evt_o,
  output logic                              main_tap_o,

  // coefficient bus
  input  cbus_req_t                         cbus_req_i,
  output cbus_rsp_t                         cbus_rsp_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned TapIdxWidth = $clog2(Taps);
  localparam int unsigned BusWords    = 2 * Taps;
  localparam int unsigned BusIdxWidth = $clog2(BusWords);
  localparam int unsigned MagWidth    = FfeFiltWidth;
  // The update and adjoint windows keep their full-size length at every tap
  // count, because the cancellers expect the adjoint error Ka vectors late.
  localparam int unsigned Window      = ffe_window_of(Lanes);
  localparam int unsigned InitShift   = FfeGuardWidth;

  // ==========================================================================
  // Bus port, taps then presets
  // ==========================================================================

  localparam logic [9:0] PresetOffset = 10'h020;

  logic [Taps-1:0][FfeCoefWidth-1:0] coef_q;
  logic [Taps-1:0][FfeCoefWidth-1:0] preset_q;
  logic [9:0]                        req_word;
  logic                              req_tap;
  logic                              req_preset;
  logic                              req_hit;
  logic [BusIdxWidth-1:0]            req_index;
  logic                              bus_access;
  logic [BusIdxWidth-1:0]            bus_access_index;
  logic                              bus_write;
  logic                              preset_write;
  logic [TapIdxWidth-1:0]            bus_index;
  logic [FfeCoefWidth-1:0]           bus_wdata;
  logic [FfeCoefWidth-1:0]           bus_rword;

  assign req_word   = cbus_req_i.addr[9:0] - CbusFfeBase;
  assign req_tap    = req_word < 10'(Taps);
  assign req_preset = (req_word >= PresetOffset) && (req_word < PresetOffset + 10'(Taps));
  assign req_hit    = (cbus_req_i.addr[CbusAddrWidth-1:10] == 3'(pair_i))
                      && (req_tap || req_preset);
  assign req_index  = req_tap ? BusIdxWidth'(req_word[TapIdxWidth-1:0])
                              : BusIdxWidth'(req_word[TapIdxWidth-1:0]) + BusIdxWidth'(Taps);

  dk_cbus_port #(
    .Words     (BusWords),
    .DataWidth (FfeCoefWidth),
    .Signed    (1'b1)
  ) u_cbus_port (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (cbus_req_i),
    .hit_i   (req_hit),
    .index_i (req_index),
    .write_o (bus_access),
    .index_o (bus_access_index),
    .wdata_o (bus_wdata),
    .rword_i (bus_rword),
    .rsp_o   (cbus_rsp_o)
  );

  logic bus_on_preset;

  assign bus_on_preset = bus_access_index >= BusIdxWidth'(Taps);
  assign bus_index     = bus_on_preset ? TapIdxWidth'(bus_access_index - BusIdxWidth'(Taps))
                                       : TapIdxWidth'(bus_access_index);
  assign bus_write     = bus_access && !bus_on_preset;
  assign preset_write  = bus_access && bus_on_preset;
  assign bus_rword     = bus_on_preset ? preset_q[bus_index] : coef_q[bus_index];

  // ==========================================================================
  // Presets
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_q <= '0;
    end else if (preset_write) begin
      preset_q[bus_index] <= bus_wdata;
    end
  end

  // ==========================================================================
  // Error window flag (c+20)
  // ==========================================================================

  // One count serves the update and the adjoint. The flag is the OR of the
  // slicer flags with the count, so it leaves this part without a register.
  logic window_flag;

  dk_flag_window #(
    .Window (Window)
  ) u_flag_window (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (ctrl_i.flush),
    .valid_i   (err_valid_i),
    .flagged_i (err_flags_i != '0),
    .window_o  (window_flag)
  );

  assign window_o = window_flag;

  // ==========================================================================
  // Tap write (c+27)
  // ==========================================================================

  logic                              upd_write;
  logic                              upd_flag;
  logic [Taps-1:0][FfeCoefWidth-1:0] upd_coef;
  logic [Taps-1:0]                   upd_sat;
  logic [AdaptStepWidth-1:0]         step_shift_q;

  // The step shift is taken one cycle before the write, so the shifter
  // starts at a register rather than at the supervisor's logic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_shift_q <= '0;
    end else begin
      step_shift_q <= adapt_i.ffe_shift;
    end
  end

  dk_ffe_step #(
    .Taps (Taps)
  ) u_step (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (ctrl_i.flush),
    .grad_valid_i (grad_valid_i),
    .grad_adapt_i (grad_adapt_i),
    .grad_data_i  (grad_data_i),
    .grad_flag_i  (grad_flag_i),
    .grad_i       (grad_i),
    .enable_i     (adapt_i.ffe_en),
    .shift_i      (step_shift_q),
    .coef_i       (coef_q),
    .upd_o        (upd_write),
    .upd_flag_o   (upd_flag),
    .upd_coef_o   (upd_coef),
    .upd_sat_o    (upd_sat)
  );

  // ==========================================================================
  // Coefficient writes, bus over initialization over update
  // ==========================================================================

  logic [Taps-1:0][FfeCoefWidth-1:0] coef_d;

  always_comb begin
    coef_d = coef_q;
    for (int k = 0; k < Taps; k++) begin
      if (bus_write && (32'(bus_index) == k)) begin
        coef_d[k] = bus_wdata;
      end else if (adapt_i.ffe_init && train_i.preset) begin
        coef_d[k] = preset_q[k];
      end else if (adapt_i.ffe_init) begin
        coef_d[k] = (k == FfeCursor) ? FfeCoefWidth'($signed(cfg_i.ffe_init)) <<< InitShift : '0;
      end else if (upd_write) begin
        coef_d[k] = upd_coef[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else begin
      coef_q <= coef_d;
    end
  end

  assign coef_o = coef_q;

  // ==========================================================================
  // Saturation event
  // ==========================================================================

  // The receive clamp, the update saturation and the adjoint clamp share the
  // event register. A saturated update counts even when a bus write or the
  // init replaces it. The bit leaving in a flush cycle is masked by the
  // statistics and the supervisor, because the flush is not known a cycle
  // ahead.
  logic sat_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_evt_q <= 1'b0;
    end else begin
      sat_evt_q <= ((filt_sat_i || adj_clamp_i) && !ctrl_i.flush)
                || (upd_write && (upd_sat != '0));
    end
  end

  assign sat_evt_o = sat_evt_q;

  // ==========================================================================
  // Main tap measure
  // ==========================================================================

  // magnitudes of the taps of cycle t, then the compare, seen in t + 2
  logic [Taps-1:0][MagWidth-1:0] mag_d;
  logic [Taps-1:0][MagWidth-1:0] mag_q;
  logic                          main_d;
  logic                          main_q;

  always_comb begin
    for (int k = 0; k < Taps; k++) begin
      logic [MagWidth-1:0] filt;
      filt     = coef_q[k][FfeCoefWidth-1 -: FfeFiltWidth];
      mag_d[k] = filt[MagWidth-1] ? MagWidth'(-filt) : filt;
    end
  end

  // ties go to the cursor
  always_comb begin
    main_d = 1'b1;
    for (int k = 0; k < Taps; k++) begin
      if ((k != FfeCursor) && (mag_q[k] > mag_q[FfeCursor])) begin
        main_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_q  <= '0;
      main_q <= 1'b0;
    end else begin
      mag_q  <= mag_d;
      main_q <= main_d;
    end
  end

  assign main_tap_o = main_q;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.strobe, ctrl_i.rate, ctrl_i.mode, cfg_i, adapt_i, train_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // the update needs the taps beside the cursor, and the adjoint window holds
  // the errors of at most FfeTaps taps
  if ((Taps < FfeCursor + 2) || (Taps > FfeTaps)) begin : g_taps_check
    $error("dk_ffe_coef: the tap count must lie from %0d to %0d", FfeCursor + 2, FfeTaps);
  end

  `DK_ASSERT_KNOWN(a_sat_known, sat_evt_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_coef_known, coef_q, clk_i, rst_ni)
  `DK_ASSERT(a_rsp_timing, cbus_rsp_o.hit |-> $past(cbus_req_i.valid, CbusLatency),
             clk_i, rst_ni)

  // taps hold on an update whose window is flagged
  `DK_ASSERT(a_flagged_update_holds,
             upd_flag && !bus_write && !adapt_i.ffe_init |=> (coef_q == $past(coef_q)),
             clk_i, rst_ni)
  `DK_ASSERT(a_update_needs_enable, upd_write |-> adapt_i.ffe_en && !ctrl_i.flush,
             clk_i, rst_ni)

  // presets change only on a bus write
  `DK_ASSERT(a_preset_holds, !preset_write |=> (preset_q == $past(preset_q)), clk_i, rst_ni)
  `DK_ASSERT(a_preset_init, adapt_i.ffe_init && train_i.preset && !bus_write
             |=> (coef_q == $past(preset_q)), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_main_tap_known, main_tap_o, clk_i, rst_ni)

endmodule
