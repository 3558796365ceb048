// ============================================================================
// dk_ffe.sv : 24-tap feed-forward equalizer
// ============================================================================

`include "dk_assert.svh"

module dk_ffe
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes = lanes_of(ApBuild)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  ctrl_t                             ctrl_i,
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
  output logic                              sat_evt_o,

  // coefficient bus
  input  cbus_req_t                         cbus_req_i,
  output cbus_rsp_t                         cbus_rsp_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================

  localparam int unsigned LineDepth   = FfeTaps + Lanes - 1;
  localparam int unsigned TapIdxWidth = $clog2(FfeTaps);
  localparam int unsigned ProdWidth   = FfeFiltWidth + CancWidth;
  localparam int unsigned GroupSize   = 4;
  localparam int unsigned Groups      = FfeTaps / GroupSize;
  localparam int unsigned HalfGroups  = Groups / 2;
  localparam int unsigned GroupWidth  = ProdWidth + $clog2(GroupSize);
  localparam int unsigned HalfWidth   = GroupWidth + 2;
  localparam int unsigned SumWidth    = HalfWidth + 1;
  localparam int unsigned RoundShift  = 13;
  localparam int unsigned YrWidth     = SumWidth - RoundShift;

  // stage numbers are clocks after the ADC strobe
  localparam int unsigned InStage    = CancLatency + 1;
  localparam int unsigned ProdStage  = InStage + 1;
  localparam int unsigned GroupStage = InStage + 2;
  localparam int unsigned HalfStage  = InStage + 3;
  localparam int unsigned ResStage   = InStage + 4;
  localparam int unsigned OutStage   = FfeLatency;
  localparam int unsigned EvtStage   = RxLatency;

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
  // Coefficients and bus port
  // ==========================================================================

  logic [FfeCoefWidth-1:0]  coef_q [FfeTaps];
  cbus_req_t                req_q;
  logic [9:0]               req_word;
  logic [TapIdxWidth-1:0]   req_tap;
  logic                     req_sel;
  cbus_rsp_t                rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= cbus_req_i;
    end
  end

  assign req_word = req_q.addr[9:0] - CbusFfeBase;
  assign req_tap  = req_word[TapIdxWidth-1:0];
  assign req_sel  = req_q.valid && (req_q.addr[CbusAddrWidth-1:10] == 3'(pair_i))
                    && (req_word < 10'(FfeTaps));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < FfeTaps; k++) begin
        coef_q[k] <= '0;
      end
    end else if (req_sel && req_q.write) begin
      coef_q[req_tap] <= req_q.wdata[FfeCoefWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (req_sel && !req_q.write) begin
      rsp_q.hit   <= 1'b1;
      rsp_q.rdata <= CbusDataWidth'($signed(coef_q[req_tap]));
    end else begin
      rsp_q <= '0;
    end
  end

  assign cbus_rsp_o = rsp_q;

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

  logic signed [ProdWidth-1:0] prod_d [Lanes][FfeTaps];
  logic signed [ProdWidth-1:0] prod_q [Lanes][FfeTaps];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < FfeTaps; k++) begin
        prod_d[l][k] = ProdWidth'($signed(coef_q[k][FfeCoefWidth-1 -: FfeFiltWidth]))
                       * ProdWidth'($signed(line_q[Lanes-1-l+k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int k = 0; k < FfeTaps; k++) begin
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

  // nothing is reported in the flush cycle
  assign sat_evt_o = tag_q[EvtStage].sat && !ctrl_i.flush;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.strobe, ctrl_i.rate, ctrl_i.mode, req_word[9:TapIdxWidth],
                           req_q.wdata[CbusDataWidth-1:FfeCoefWidth]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(FfeLatency_A, ffe_valid_o |-> $past(canc_valid_i, OutStage - CancLatency),
             clk_i, rst_ni)
  `DK_ASSERT(FfeStrobeAligned_A, ffe_valid_o && !ctrl_i.flush |-> ctrl_i.strobe, clk_i, rst_ni)
  `DK_ASSERT(FfeTagTravels_A,
             ffe_valid_o |-> (ffe_mode_o == $past(canc_mode_i, OutStage - CancLatency))
             && (ffe_flags_o == $past(canc_flags_i, OutStage - CancLatency)), clk_i, rst_ni)
  `DK_ASSERT(FfeDataKnown_A, ffe_valid_o |-> !$isunknown({ffe_mode_o, ffe_flags_o, ffe_soft_o,
             ffe_unfold_o}), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(FfeValidKnown_A, ffe_valid_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(FfeSatKnown_A, sat_evt_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(FfeRspKnown_A, cbus_rsp_o, clk_i, rst_ni)
  `DK_ASSERT(FfeRspTiming_A, cbus_rsp_o.hit |-> $past(cbus_req_i.valid && !cbus_req_i.write, 2),
             clk_i, rst_ni)
  `DK_ASSERT(FfeRspIdle_A, !cbus_rsp_o.hit |-> (cbus_rsp_o.rdata == '0), clk_i, rst_ni)
  `DK_ASSERT(FfeSatNeedsVector_A, sat_evt_o |-> tag_q[EvtStage].valid, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
