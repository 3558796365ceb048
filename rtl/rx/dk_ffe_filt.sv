// ============================================================================
// dk_ffe_filt.sv : FFE filter datapath
// ============================================================================

`include "dk_assert.svh"

module dk_ffe_filt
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
  input  logic                              flush_i,

  // canceller output
  input  logic                              canc_valid_i,
  input  mode_e                             canc_mode_i,
  input  flags_t                            canc_flags_i,
  input  logic [Lanes-1:0][CancWidth-1:0]   canc_data_i,

  // filter part of the taps
  input  logic [Taps-1:0][FfeFiltWidth-1:0] coef_i,

  // equalized values
  output logic                              ffe_valid_o,
  output mode_e                             ffe_mode_o,
  output flags_t                            ffe_flags_o,
  output logic [Lanes-1:0][SoftWidth-1:0]   ffe_soft_o,
  output logic [Lanes-1:0][UnfoldWidth-1:0] ffe_unfold_o,

  // receive clamp (c+20)
  output logic                              sat_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================

  localparam int unsigned LineDepth  = Taps + Lanes - 1;
  localparam int unsigned ProdWidth  = FfeFiltWidth + CancWidth;
  localparam int unsigned GroupSize  = 4;
  localparam int unsigned Groups     = Taps / GroupSize;
  localparam int unsigned HalfGroups = Groups / 2;
  localparam int unsigned GroupWidth = ProdWidth + $clog2(GroupSize);
  localparam int unsigned HalfWidth  = GroupWidth + 2;
  localparam int unsigned SumWidth   = HalfWidth + 1;
  localparam int unsigned RoundShift = 13;
  localparam int unsigned YrWidth    = SumWidth - RoundShift;

  // stage numbers are clocks after the ADC strobe
  localparam int unsigned InStage    = CancLatency + 1;
  localparam int unsigned ProdStage  = InStage + 1;
  localparam int unsigned GroupStage = InStage + 2;
  localparam int unsigned HalfStage  = InStage + 3;
  localparam int unsigned ResStage   = InStage + 4;
  localparam int unsigned OutStage   = FfeLatency;
  localparam int unsigned EvtStage   = RxLatency - 1;  // the event register follows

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
    end else if (flush_i) begin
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
    end else if (flush_i) begin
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
        prod_d[l][k] = ProdWidth'($signed(coef_i[k])) * ProdWidth'($signed(line_q[Lanes-1-l+k]));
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
  assign sat_o        = tag_q[EvtStage].sat;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // the halves sum equal group counts
  if (Taps % (2 * GroupSize) != 0) begin : g_taps_check
    $error("dk_ffe_filt: the tap count must be a multiple of %0d", 2 * GroupSize);
  end

  `DK_ASSERT(a_latency, ffe_valid_o |-> $past(canc_valid_i, OutStage - CancLatency),
             clk_i, rst_ni)
  `DK_ASSERT(a_tag_travels,
             ffe_valid_o |-> (ffe_mode_o == $past(canc_mode_i, OutStage - CancLatency))
             && (ffe_flags_o == $past(canc_flags_i, OutStage - CancLatency)), clk_i, rst_ni)
  `DK_ASSERT(a_data_known, ffe_valid_o |-> !$isunknown({ffe_mode_o, ffe_flags_o, ffe_soft_o,
             ffe_unfold_o}), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_valid_known, ffe_valid_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_sat_known, sat_o, clk_i, rst_ni)

endmodule
