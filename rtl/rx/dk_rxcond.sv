// ============================================================================
// dk_rxcond.sv : ADC capture, AGC, DC and baseline-wander removal
// ============================================================================

`include "dk_assert.svh"

module dk_rxcond
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes = lanes_of(ApBuild)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  ctrl_t                             ctrl_i,
  input  cfg_t                              cfg_i,
  input  adapt_t                            adapt_i,
  input  logic [1:0]                        pair_i,

  // converter
  input  logic                              adc_valid_i,
  input  logic [Lanes-1:0][AdcWidth-1:0]    adc_data_i,

  // slicer error for the baseline-wander loop, one cycle ahead of the PCS port
  input  logic                              blw_valid_i,
  input  mode_e                             blw_mode_i,
  input  flags_t                            blw_flags_i,
  input  logic [Lanes-1:0][ErrWidth-1:0]    blw_err_i,

  // conditioned samples
  output logic                              cond_valid_o,
  output mode_e                             cond_mode_o,
  output flags_t                            cond_flags_o,
  output logic [Lanes-1:0][SampleWidth-1:0] cond_data_o,
  output cond_evt_t                         evt_o,

  // coefficient bus
  input  cbus_req_t                         cbus_req_i,
  output cbus_rsp_t                         cbus_rsp_o
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned GainWidth   = 16;
  localparam int unsigned GainFrac    = 10;
  localparam int unsigned ProdWidth   = AdcWidth + GainWidth + 1;
  localparam int unsigned AbsWidth    = SampleWidth + 1;
  localparam int unsigned AgcErrWidth = AbsWidth + 2;
  localparam int unsigned ZSumWidth   = LoopAccWidth + 2;
  localparam int unsigned ErrSumWidth = ErrWidth + 1;
  localparam int unsigned HoldWidth   = $bits(cfg_i.imp_hold);
  localparam int unsigned BlwGain     = 6;
  localparam int unsigned BlwShift    = 8;
  localparam int unsigned EvtStage    = RxLatency;
  localparam int unsigned BlwStage    = RxLatency - 1;
  localparam int unsigned OutStage    = CondLatency;
  localparam int unsigned BusWidth    = LoopAccWidth + 1;
  localparam int unsigned BusWords    = 3;

  localparam logic [LoopAccWidth-1:0] GaReset = 24'h100000;
  localparam logic [AdcWidth-1:0]     AdcMin  = {1'b1, {(AdcWidth-1){1'b0}}};
  localparam logic [AdcWidth-1:0]     AdcMax  = {1'b0, {(AdcWidth-1){1'b1}}};

  // vector tag: valid bit, mode, flags and the events gathered so far
  typedef struct packed {
    logic   valid;
    mode_e  mode;
    flags_t flags;
    logic   missing;
    logic   clip;
    logic   impulse;
    logic   sat;
  } tag_t;

  // ==========================================================================
  // Loop states
  // ==========================================================================

  logic [LoopAccWidth-1:0]        ga_q;
  logic signed [LoopAccWidth-1:0] da_q;
  logic signed [LoopAccWidth-1:0] ba_q;

  // ==========================================================================
  // Coefficient bus port
  // ==========================================================================

  // Words GA, DA and BA at 0x240 to 0x242 of the pair. GA is unsigned, so the
  // port carries one extra bit to read it zero-extended and the others
  // sign-extended.
  logic                        bus_hit;
  logic [1:0]                  bus_index;
  logic                        bus_write;
  logic [1:0]                  bus_word;
  logic [BusWidth-1:0]         bus_wdata;
  logic [BusWidth-1:0]         bus_rword;
  logic [LoopAccWidth-1:0]     loop_wdata;
  logic                        ga_wr;
  logic                        da_wr;
  logic                        ba_wr;

  assign bus_hit   = (cbus_req_i.addr[CbusAddrWidth-1:10] == 3'(pair_i))
                  && (cbus_req_i.addr[9:2] == CbusAgcGain[9:2])
                  && (cbus_req_i.addr[1:0] != 2'd3);
  assign bus_index = cbus_req_i.addr[1:0];

  dk_cbus_port #(
    .Words     (BusWords),
    .DataWidth (BusWidth),
    .Signed    (1'b1)
  ) u_cbus_port (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (cbus_req_i),
    .hit_i   (bus_hit),
    .index_i (bus_index),
    .write_o (bus_write),
    .index_o (bus_word),
    .wdata_o (bus_wdata),
    .rword_i (bus_rword),
    .rsp_o   (cbus_rsp_o)
  );

  always_comb begin
    case (bus_word)
      2'd0:    bus_rword = {1'b0, ga_q};
      2'd1:    bus_rword = {da_q[LoopAccWidth-1], da_q};
      default: bus_rword = {ba_q[LoopAccWidth-1], ba_q};
    endcase
  end

  assign loop_wdata = bus_wdata[LoopAccWidth-1:0];
  assign ga_wr      = bus_write && (bus_word == 2'd0);
  assign da_wr      = bus_write && (bus_word == 2'd1);
  assign ba_wr      = bus_write && (bus_word == 2'd2);

  // ==========================================================================
  // Capture and flags (c)
  // ==========================================================================

  logic [AdcWidth-1:0]  sample0 [Lanes];
  logic [AdcWidth-1:0]  sample_abs0;
  logic                 clip0;
  logic                 over0;
  logic                 impulse_evt0;
  logic [HoldWidth-1:0] hang_q;

  always_comb begin
    clip0 = 1'b0;
    over0 = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      sample0[l]  = adc_valid_i ? adc_data_i[l] : '0;
      sample_abs0 = sample0[l][AdcWidth-1] ? (~sample0[l] + AdcWidth'(1)) : sample0[l];
      clip0 |= (sample0[l] == AdcMin) || (sample0[l] == AdcMax);
      over0 |= (cfg_i.imp_thresh != '0) && (sample_abs0 >= cfg_i.imp_thresh);
    end
    impulse_evt0 = !adc_valid_i || over0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hang_q <= '0;
    end else if (ctrl_i.flush) begin
      hang_q <= '0;
    end else if (ctrl_i.strobe) begin
      if (impulse_evt0) begin
        hang_q <= cfg_i.imp_hold;
      end else if (hang_q != '0) begin
        hang_q <= hang_q - HoldWidth'(1);
      end
    end
  end

  logic                valid1_q;
  logic                missing1_q;
  flags_t              flags1_q;
  logic                impulse_evt1_q;
  logic [AdcWidth-1:0] adc1_q [Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q       <= 1'b0;
      missing1_q     <= 1'b0;
      flags1_q       <= '0;
      impulse_evt1_q <= 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        adc1_q[l] <= '0;
      end
    end else begin
      valid1_q <= ctrl_i.strobe && !ctrl_i.flush;
      if (ctrl_i.strobe) begin
        missing1_q       <= !adc_valid_i;
        flags1_q.clip    <= clip0;
        flags1_q.impulse <= impulse_evt0 || (hang_q != '0);
        impulse_evt1_q   <= impulse_evt0;
        adc1_q           <= sample0;
      end
    end
  end

  logic              offstrobe;
  logic [EvtStage:1] off_q;

  assign offstrobe = adc_valid_i && !ctrl_i.strobe && !ctrl_i.flush && (ctrl_i.mode != ModeOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_q <= '0;
    end else if (ctrl_i.flush) begin
      off_q <= '0;
    end else begin
      off_q <= {off_q[EvtStage-1:1], offstrobe};
    end
  end

  // ==========================================================================
  // Mode and gain multiply (c+1)
  // ==========================================================================

  // the vector's own mode is on ctrl_i from the cycle after its strobe
  logic [GainWidth-1:0]        gain1;
  logic signed [ProdWidth-1:0] prod1 [Lanes];
  tag_t                        tag1;

  always_comb begin
    tag1         = '0;
    tag1.valid   = valid1_q;
    tag1.mode    = ctrl_i.mode;
    tag1.flags   = flags1_q;
    tag1.missing = valid1_q && missing1_q && (ctrl_i.mode != ModeOff);
    tag1.clip    = valid1_q && flags1_q.clip;
    tag1.impulse = valid1_q && impulse_evt1_q;
  end

  assign gain1 = ga_q[LoopAccWidth-1 -: GainWidth];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      prod1[l] = ProdWidth'($signed(adc1_q[l])) * ProdWidth'($signed({1'b0, gain1}));
    end
  end

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  logic sat2;
  logic sat3;
  logic sat4;
  logic sat5;
  logic blw_sat;
  tag_t [EvtStage:2] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (ctrl_i.flush) begin
      tag_q <= '0;
    end else begin
      tag_q[2]     <= tag1;
      tag_q[3]     <= tag_q[2];
      tag_q[3].sat <= tag_q[2].sat || sat2;
      tag_q[4]     <= tag_q[3];
      tag_q[4].sat <= tag_q[3].sat || sat3;
      tag_q[5]     <= tag_q[4];
      tag_q[5].sat <= tag_q[4].sat || sat4;
      tag_q[6]     <= tag_q[5];
      tag_q[6].sat <= tag_q[5].sat || sat5;
      for (int s = 7; s <= EvtStage; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
      tag_q[EvtStage].sat <= tag_q[BlwStage].sat || blw_sat;
    end
  end

  // ==========================================================================
  // Gain rounding (c+2)
  // ==========================================================================

  logic signed [ProdWidth-1:0]   prod2_q [Lanes];
  logic signed [SampleWidth-1:0] y2 [Lanes];
  logic [AbsWidth-1:0]           y_abs2 [Lanes];
  wide_t                         y_round2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        prod2_q[l] <= '0;
      end
    end else if (valid1_q) begin
      prod2_q <= prod1;
    end
  end

  always_comb begin
    sat2 = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      y_round2  = round_shift(wide_t'(prod2_q[l]), GainFrac);
      y2[l]     = SampleWidth'(sat_s(y_round2, SampleWidth));
      y_abs2[l] = y2[l][SampleWidth-1] ? (AbsWidth'(0) - AbsWidth'(y2[l])) : AbsWidth'(y2[l]);
      sat2     |= tag_q[2].valid && sat_s_hit(y_round2, SampleWidth);
    end
  end

  // ==========================================================================
  // AGC update (c+3)
  // ==========================================================================

  logic signed [SampleWidth-1:0] y3_q [Lanes];
  logic [AbsWidth-1:0]           y_abs3_q [Lanes];
  logic signed [AgcErrWidth-1:0] agc_err3;
  wide_t                         ga_sum3;
  logic [LoopAccWidth-1:0]       ga_next3;
  logic                          agc_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        y3_q[l]     <= '0;
        y_abs3_q[l] <= '0;
      end
    end else if (tag_q[2].valid) begin
      y3_q     <= y2;
      y_abs3_q <= y_abs2;
    end
  end

  always_comb begin
    agc_err3 = '0;
    for (int l = 0; l < Lanes; l++) begin
      agc_err3 += AgcErrWidth'(cfg_i.agc_target) - AgcErrWidth'(y_abs3_q[l]);
    end
    ga_sum3  = wide_t'(ga_q) + (wide_t'(agc_err3) >>> cfg_i.agc_shift);
    ga_next3 = LoopAccWidth'(sat_u(ga_sum3, LoopAccWidth));
  end

  assign agc_update = tag_q[3].valid && (tag_q[3].flags == '0) && cfg_i.agc_en
                      && !adapt_i.agc_hold && !ctrl_i.flush;
  assign sat3       = agc_update && sat_u_hit(ga_sum3, LoopAccWidth);

  dk_loop_reg #(
    .Width      (LoopAccWidth),
    .ResetValue (GaReset)
  ) u_ga (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .write_i  (ga_wr),
    .wdata_i  (loop_wdata),
    .update_i (agc_update),
    .next_i   (ga_next3),
    .state_o  (ga_q)
  );

  // ==========================================================================
  // DC removal (c+4)
  // ==========================================================================

  logic signed [SampleWidth-1:0]  y4_q [Lanes];
  logic signed [LoopAccWidth-1:0] dc4;
  logic signed [SampleWidth-1:0]  z4 [Lanes];
  wide_t                          z_diff4;
  logic signed [ZSumWidth-1:0]    da_sum4;
  logic signed [LoopAccWidth-1:0] da_next4;
  logic                           z_sat4;
  logic                           dc_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        y4_q[l] <= '0;
      end
    end else if (tag_q[3].valid) begin
      y4_q <= y3_q;
    end
  end

  assign dc4 = da_q >>> cfg_i.dc_shift;

  always_comb begin
    z_sat4  = 1'b0;
    da_sum4 = ZSumWidth'(da_q);
    for (int l = 0; l < Lanes; l++) begin
      z_diff4  = wide_t'(y4_q[l]) - wide_t'(dc4);
      z4[l]    = SampleWidth'(sat_s(z_diff4, SampleWidth));
      z_sat4  |= sat_s_hit(z_diff4, SampleWidth);
      da_sum4 += ZSumWidth'(z4[l]);
    end
    da_next4 = LoopAccWidth'(sat_s(wide_t'(da_sum4), LoopAccWidth));
  end

  assign dc_update = tag_q[4].valid && (tag_q[4].flags == '0) && cfg_i.dc_en
                     && !adapt_i.dc_hold && !ctrl_i.flush;
  assign sat4      = (tag_q[4].valid && z_sat4)
                     || (dc_update && sat_s_hit(wide_t'(da_sum4), LoopAccWidth));

  dk_loop_reg #(
    .Width      (LoopAccWidth),
    .ResetValue ('0)
  ) u_da (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .write_i  (da_wr),
    .wdata_i  (loop_wdata),
    .update_i (dc_update),
    .next_i   (da_next4),
    .state_o  (da_q)
  );

  // ==========================================================================
  // Baseline-wander removal (c+5)
  // ==========================================================================

  logic signed [SampleWidth-1:0]  z5_q [Lanes];
  logic signed [LoopAccWidth-1:0] blw5;
  logic [Lanes-1:0][SampleWidth-1:0] s5;
  wide_t                          s_diff5;
  logic [Lanes-1:0][SampleWidth-1:0] s6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        z5_q[l] <= '0;
      end
    end else if (tag_q[4].valid) begin
      z5_q <= z4;
    end
  end

  assign blw5 = ba_q >>> BlwShift;

  always_comb begin
    sat5 = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      s_diff5 = wide_t'(z5_q[l]) - wide_t'(blw5);
      s5[l]   = SampleWidth'(sat_s(s_diff5, SampleWidth));
      sat5   |= tag_q[5].valid && sat_s_hit(s_diff5, SampleWidth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_q <= '0;
    end else if (tag_q[5].valid) begin
      s6_q <= s5;
    end
  end

  // ==========================================================================
  // Baseline-wander update (c+20)
  // ==========================================================================

  // The slicer error arrives in c+19 and is registered here for the update
  // in c+20, which reads its enable, hold and shift in that cycle.
  localparam int unsigned BlwStepWidth = ErrSumWidth + BlwGain;

  logic signed [ErrSumWidth-1:0]  err_sum;
  logic signed [BlwStepWidth-1:0] step_q;
  logic                          blw_pend_q;
  logic                          blw_ready;
  wide_t                         blw_step;
  wide_t                         ba_sum;
  logic                          blw_update;
  logic [LoopAccWidth-1:0]       ba_next;

  always_comb begin
    err_sum = '0;
    for (int l = 0; l < Lanes; l++) begin
      err_sum += ErrSumWidth'($signed(blw_err_i[l]));
    end
  end

  assign blw_ready = blw_valid_i && (blw_flags_i == '0)
                     && ((blw_mode_i == ModeTrain) || (blw_mode_i == ModeData)) && !ctrl_i.flush;

  // Update formed in c+19 from the enable, hold and shift of that cycle, and
  // added to the state in c+20.
  wide_t ahead_step;
  logic  ahead_take;

  assign ahead_step = (wide_t'(err_sum) <<< BlwGain) >>> cfg_i.blw_shift;
  assign ahead_take = blw_ready && cfg_i.blw_en && !adapt_i.blw_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blw_pend_q <= 1'b0;
      step_q     <= '0;
    end else begin
      blw_pend_q <= ahead_take;
      if (ahead_take) begin
        step_q <= BlwStepWidth'(ahead_step);
      end
    end
  end

  assign blw_step   = wide_t'(step_q);
  assign ba_sum     = wide_t'(ba_q) + blw_step;
  assign ba_next    = LoopAccWidth'(sat_s(ba_sum, LoopAccWidth));
  assign blw_update = blw_pend_q && !ctrl_i.flush;

  // Saturation event, judged in c+19 so that it leaves from a register in c+20.
  // The state the next update meets is the bus write or the update landing
  // now, and the two steps are summed at once rather than one after the other.
  wide_t ahead_bus;
  wide_t ahead_both;
  wide_t ahead_idle;
  logic  ahead_hit;

  assign ahead_bus  = wide_t'($signed(loop_wdata)) + ahead_step;
  assign ahead_both = wide_t'(ba_q) + blw_step + ahead_step;
  assign ahead_idle = wide_t'(ba_q) + ahead_step;
  always_comb begin
    if (ba_wr) begin
      ahead_hit = sat_s_hit(ahead_bus, LoopAccWidth);
    end else if (blw_update && sat_s_hit(ba_sum, LoopAccWidth)) begin
      ahead_hit = ba_sum[WideWidth-1] ? (ahead_step < 0) : (ahead_step > 0);
    end else if (blw_update) begin
      ahead_hit = sat_s_hit(ahead_both, LoopAccWidth);
    end else begin
      ahead_hit = sat_s_hit(ahead_idle, LoopAccWidth);
    end
  end

  assign blw_sat = ahead_take && ahead_hit;

  dk_loop_reg #(
    .Width      (LoopAccWidth),
    .ResetValue ('0)
  ) u_ba (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .write_i  (ba_wr),
    .wdata_i  (loop_wdata),
    .update_i (blw_update),
    .next_i   (ba_next),
    .state_o  (ba_q)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign cond_valid_o = tag_q[OutStage].valid;
  assign cond_mode_o  = tag_q[OutStage].mode;
  assign cond_flags_o = tag_q[OutStage].flags;
  assign cond_data_o  = s6_q;

  // events leave unmasked, the register file drops those of the flush cycle
  always_comb begin
    evt_o               = '0;
    evt_o.adc_missing   = tag_q[EvtStage].missing;
    evt_o.adc_offstrobe = off_q[EvtStage];
    evt_o.clip          = tag_q[EvtStage].clip;
    evt_o.impulse       = tag_q[EvtStage].impulse;
    evt_o.sat           = tag_q[EvtStage].sat;
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.tim_en, cfg_i.tim_kp_shift, cfg_i.tim_ki_shift, cfg_i.tim_ko_shift,
                           cfg_i.tim_limit, cfg_i.mse_target, cfg_i.echo_en, cfg_i.next_en,
                           cfg_i.ffe_en, cfg_i.dfe_en, cfg_i.sched_en, cfg_i.canc_q_shift,
                           cfg_i.canc_t_shift, cfg_i.canc_d_shift, cfg_i.ffe_start,
                           cfg_i.ffe_floor, cfg_i.dfe_shift, cfg_i.holdoff, cfg_i.anneal,
                           cfg_i.q_settle, cfg_i.t_settle, cfg_i.ffe_init, cfg_i.export_mse,
                           cfg_i.export_dwell, ctrl_i.rate, adapt_i.tim_hold, adapt_i.echo_en,
                           adapt_i.next_en, adapt_i.canc_quiet, adapt_i.canc_shift,
                           adapt_i.ffe_en, adapt_i.ffe_shift, adapt_i.ffe_init, adapt_i.dfe_en,
                           adapt_i.dfe_upd, adapt_i.dfe_shift, adapt_i.dfe_init,
                           bus_wdata[BusWidth-1:LoopAccWidth]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  `DK_ASSERT(a_cond_latency, cond_valid_o |-> $past(ctrl_i.strobe, OutStage), clk_i, rst_ni)
  `DK_ASSERT(a_cond_mode_travels,
             cond_valid_o |-> (cond_mode_o == $past(ctrl_i.mode, OutStage - 1)), clk_i, rst_ni)
  `DK_ASSERT(a_cond_missing_flagged, cond_valid_o && $past(!adc_valid_i, OutStage)
             |-> cond_flags_o.impulse, clk_i, rst_ni)
  `DK_ASSERT(a_cond_data_known,
             cond_valid_o |-> !$isunknown({cond_mode_o, cond_flags_o, cond_data_o}), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_cond_valid_known, cond_valid_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_cond_evt_known, evt_o, clk_i, rst_ni)

  // the slicer error of c+19 belongs to the vector at that stage here
  `DK_ASSERT(a_blw_aligned, blw_valid_i == tag_q[BlwStage].valid, clk_i, rst_ni)
  `DK_ASSERT(a_blw_mode_aligned, blw_valid_i |-> (blw_mode_i == tag_q[BlwStage].mode),
             clk_i, rst_ni)

  // a loop state moves only by a bus write or on an unflagged vector outside the flush cycle
  `DK_ASSERT(a_agc_update_clean, (ga_q != $past(ga_q)) |-> $past(ga_wr
             || tag_q[3].valid && (tag_q[3].flags == '0) && !ctrl_i.flush), clk_i, rst_ni)
  `DK_ASSERT(a_dc_update_clean, (da_q != $past(da_q)) |-> $past(da_wr
             || tag_q[4].valid && (tag_q[4].flags == '0) && !ctrl_i.flush), clk_i, rst_ni)
  `DK_ASSERT(a_blw_update_clean, (ba_q != $past(ba_q)) |-> $past(ba_wr
             || tag_q[EvtStage].valid && (tag_q[EvtStage].flags == '0) && !ctrl_i.flush),
             clk_i, rst_ni)

  // the event agrees with the update it predicts
  `DK_ASSERT(a_blw_event_matches, !$past(tag_q[BlwStage].sat) && !ctrl_i.flush
             |-> (tag_q[EvtStage].sat == (blw_update && sat_s_hit(ba_sum, LoopAccWidth))),
             clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
