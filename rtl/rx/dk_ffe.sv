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
  // Widths and stages
  // ==========================================================================

  localparam int unsigned LineDepth   = Taps + Lanes - 1;
  localparam int unsigned TapIdxWidth = $clog2(Taps);
  localparam int unsigned BusWords    = 2 * Taps;
  localparam int unsigned BusIdxWidth = $clog2(BusWords);
  localparam int unsigned MagWidth    = FfeFiltWidth;
  localparam int unsigned ProdWidth   = FfeFiltWidth + CancWidth;
  localparam int unsigned GroupSize   = 4;
  localparam int unsigned Groups      = Taps / GroupSize;
  localparam int unsigned HalfGroups  = Groups / 2;
  localparam int unsigned GroupWidth  = ProdWidth + $clog2(GroupSize);
  localparam int unsigned HalfWidth   = GroupWidth + 2;
  localparam int unsigned SumWidth    = HalfWidth + 1;
  localparam int unsigned RoundShift  = 13;
  localparam int unsigned YrWidth     = SumWidth - RoundShift;
  // The update and adjoint windows keep their full-size length at every tap
  // count, because the cancellers expect the adjoint error Ka vectors late.
  localparam int unsigned Window      = ffe_window_of(Lanes);
  localparam int unsigned InitShift   = FfeGuardWidth;

  // stage numbers are clocks after the ADC strobe
  localparam int unsigned InStage    = CancLatency + 1;
  localparam int unsigned ProdStage  = InStage + 1;
  localparam int unsigned GroupStage = InStage + 2;
  localparam int unsigned HalfStage  = InStage + 3;
  localparam int unsigned ResStage   = InStage + 4;
  localparam int unsigned OutStage   = FfeLatency;
  localparam int unsigned EvtStage = RxLatency - 1;  // the event register follows

  localparam logic signed [HalfWidth-1:0] RoundBias = HalfWidth'(1) <<< (RoundShift - 1);

  typedef struct packed {
    logic   valid;
    mode_e  mode;
    flags_t flags;
    logic   sat;
  } tag_t;

  typedef struct packed {
    logic [Lanes-1:0][SoftWidth-1:0]   folded;
    logic [Lanes-1:0][UnfoldWidth-1:0] unfold;
  } result_t;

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

  // one count serves the update and the adjoint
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

  // ==========================================================================
  // Tap update (c+21 to c+27)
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

  dk_ffe_lms #(
    .Lanes (Lanes),
    .Taps  (Taps)
  ) u_lms (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (ctrl_i.flush),
    .canc_valid_i      (canc_valid_i),
    .canc_data_i       (canc_data_i),
    .err_valid_i       (err_valid_i),
    .err_mode_i        (err_mode_i),
    .err_window_flag_i (window_flag),
    .err_i             (err_i),
    .precond_i         (train_i.ffe_pc),
    .enable_i          (adapt_i.ffe_en),
    .shift_i           (step_shift_q),
    .coef_i            (coef_q),
    .upd_o             (upd_write),
    .upd_flag_o        (upd_flag),
    .upd_coef_o        (upd_coef),
    .upd_sat_o         (upd_sat)
  );

  // ==========================================================================
  // Adjoint error (c+21 to c+25)
  // ==========================================================================

  logic adj_clamp;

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
    .coef_i            (coef_q),
    .adj_o             (adj_o),
    .clamp_o           (adj_clamp)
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

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  tag_t [EvtStage:InStage] tag_q;
  tag_t                    tag_in;
  logic                    sat_res;

  always_comb begin
    tag_in       = '0;
    tag_in.valid = canc_valid_i;
    tag_in.mode  = canc_mode_i;
    tag_in.flags = canc_flags_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (ctrl_i.flush) begin
      tag_q <= '0;
    end else begin
      tag_q[InStage] <= tag_in;
      for (int s = InStage + 1; s <= EvtStage; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
      tag_q[ResStage].sat <= sat_res;
    end
  end

  // ==========================================================================
  // Delay line (c+8)
  // ==========================================================================

  // entry 0 holds the newest symbol, the last lane of the newest vector
  logic [LineDepth-1:0][CancWidth-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (ctrl_i.flush) begin
      line_q <= '0;
    end else if (canc_valid_i) begin
      for (int i = LineDepth - 1; i >= Lanes; i--) begin
        line_q[i] <= line_q[i-Lanes];
      end
      for (int l = 0; l < Lanes; l++) begin
        line_q[Lanes-1-l] <= canc_data_i[l];
      end
    end
  end

  // ==========================================================================
  // Tap products (c+9)
  // ==========================================================================

  logic signed [ProdWidth-1:0] prod_d [Lanes][Taps];
  logic signed [ProdWidth-1:0] prod_q [Lanes][Taps];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < Taps; k++) begin
        prod_d[l][k] = ProdWidth'($signed(coef_q[k][FfeCoefWidth-1 -: FfeFiltWidth]))
                       * ProdWidth'($signed(line_q[Lanes-1-l+k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int k = 0; k < Taps; k++) begin
          prod_q[l][k] <= '0;
        end
      end
    end else if (tag_q[InStage].valid) begin
      prod_q <= prod_d;
    end
  end

  // ==========================================================================
  // Adder tree (c+10, c+11)
  // ==========================================================================

  logic signed [GroupWidth-1:0] group_d [Lanes][Groups];
  logic signed [GroupWidth-1:0] group_q [Lanes][Groups];
  logic signed [HalfWidth-1:0]  half_d [Lanes][2];
  logic signed [HalfWidth-1:0]  half_q [Lanes][2];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int g = 0; g < Groups; g++) begin
        group_d[l][g] = '0;
        for (int i = 0; i < GroupSize; i++) begin
          group_d[l][g] += GroupWidth'(prod_q[l][GroupSize*g+i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int g = 0; g < Groups; g++) begin
          group_q[l][g] <= '0;
        end
      end
    end else if (tag_q[ProdStage].valid) begin
      group_q <= group_d;
    end
  end

  // the rounding constant rides in the first half
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      half_d[l][0] = RoundBias;
      half_d[l][1] = '0;
      for (int g = 0; g < HalfGroups; g++) begin
        half_d[l][0] += HalfWidth'(group_q[l][g]);
        half_d[l][1] += HalfWidth'(group_q[l][HalfGroups+g]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        half_q[l][0] <= '0;
        half_q[l][1] <= '0;
      end
    end else if (tag_q[GroupStage].valid) begin
      half_q <= half_d;
    end
  end

  // ==========================================================================
  // Final sum, fold and clamps (c+12)
  // ==========================================================================

  logic signed [SumWidth-1:0] sum_res;
  logic signed [YrWidth-1:0]  yr_res;
  result_t                    res_d;
  mode_e                      mode_res;

  assign mode_res = tag_q[HalfStage].mode;

  always_comb begin
    res_d   = '0;
    sat_res = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      sum_res = SumWidth'(half_q[l][0]) + SumWidth'(half_q[l][1]);
      yr_res  = YrWidth'(sum_res >>> RoundShift);

      // DATA keeps Yr modulo the fold range, so it is never clamped
      if (mode_res == ModeData) begin
        res_d.folded[l] = yr_res[SoftWidth-1:0];
      end else begin
        res_d.folded[l] = SoftWidth'(sat_s(wide_t'(yr_res), SoftWidth));
      end
      res_d.unfold[l] = UnfoldWidth'(sat_s(wide_t'(yr_res), UnfoldWidth));

      sat_res |= sat_s_hit(wide_t'(yr_res), UnfoldWidth);
      sat_res |= ((mode_res == ModeQuiet) || (mode_res == ModeTrain))
                 && sat_s_hit(wide_t'(yr_res), SoftWidth);
    end
    sat_res &= tag_q[HalfStage].valid;
  end

  // ==========================================================================
  // Output delay (c+13 to c+16)
  // ==========================================================================

  result_t [OutStage:ResStage] res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = ResStage; s <= OutStage; s++) begin
        res_q[s] <= '0;
      end
    end else begin
      if (tag_q[HalfStage].valid) begin
        res_q[ResStage] <= res_d;
      end
      for (int s = ResStage + 1; s <= OutStage; s++) begin
        if (tag_q[s-1].valid) begin
          res_q[s] <= res_q[s-1];
        end
      end
    end
  end

  assign ffe_valid_o  = tag_q[OutStage].valid;
  assign ffe_mode_o   = tag_q[OutStage].mode;
  assign ffe_flags_o  = tag_q[OutStage].flags;
  assign ffe_soft_o   = res_q[OutStage].folded;
  assign ffe_unfold_o = res_q[OutStage].unfold;

  // The receive clamp (c+20), the update saturation and the adjoint clamp
  // share the event register. A saturated update counts even when a bus
  // write or the init replaces it. The bit leaving in a flush cycle is masked
  // by the statistics and the supervisor, because the flush is not known a
  // cycle ahead.
  logic sat_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_evt_q <= 1'b0;
    end else begin
      sat_evt_q <= ((tag_q[EvtStage].sat || adj_clamp) && !ctrl_i.flush)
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
  assign unused_inputs = ^{ctrl_i.strobe, ctrl_i.rate, ctrl_i.mode, cfg_i, adapt_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The halves sum equal group counts, the update needs the taps beside the
  // cursor, and the adjoint window holds the errors of at most FfeTaps taps.
  if ((Taps % (2 * GroupSize) != 0) || (Taps < FfeCursor + 2)
      || (Taps > FfeTaps)) begin : g_taps_check
    $error("dk_ffe: the tap count must be a multiple of %0d from %0d to %0d", 2 * GroupSize,
           FfeCursor + 2, FfeTaps);
  end

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_latency, ffe_valid_o |-> $past(canc_valid_i, OutStage - CancLatency),
             clk_i, rst_ni)
  `DK_ASSERT(a_strobe_aligned, ffe_valid_o && !ctrl_i.flush |-> ctrl_i.strobe, clk_i, rst_ni)
  `DK_ASSERT(a_tag_travels,
             ffe_valid_o |-> (ffe_mode_o == $past(canc_mode_i, OutStage - CancLatency))
             && (ffe_flags_o == $past(canc_flags_i, OutStage - CancLatency)), clk_i, rst_ni)
  `DK_ASSERT(a_data_known, ffe_valid_o |-> !$isunknown({ffe_mode_o, ffe_flags_o, ffe_soft_o,
             ffe_unfold_o}), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_valid_known, ffe_valid_o, clk_i, rst_ni)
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
  /* verilator lint_on SYNCASYNCNET */

endmodule
