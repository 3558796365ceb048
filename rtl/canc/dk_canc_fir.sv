// ============================================================================
// dk_canc_fir.sv : canceller product array and replica tree
// ============================================================================

`include "dk_assert.svh"

module dk_canc_fir
  import dk_pkg::*;
#(
  parameter bit          ApBuild = 1'b0,
  parameter int unsigned Taps    = echo_taps_of(ApBuild),
  parameter int unsigned HistLen = hist_len_of(ApBuild),
  localparam int unsigned Lanes   = lanes_of(ApBuild)
) (
  input  logic                                    clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                    rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ctrl_t                                   ctrl_i,
  input  logic                                    hist_valid_i,
  input  logic [HistLen-1:0][DacWidth-1:0]        hist_i,
  input  logic [Taps-1:0][CancFiltWidth-1:0]      filt_i,
  output logic                                    rep_valid_o,
  output logic [Lanes-1:0][ReplicaWidth-1:0]      rep_o,
  output logic                                    rep_sat_o
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned ProdWidth  = DacWidth + CancFiltWidth;
  localparam int unsigned RepShift   = 12;

  // The sum is at most Taps * 2^26 plus the rounding constant in magnitude,
  // which fits with one sign bit. Short trees are widened so that the
  // saturation check keeps a guard bit.
  localparam int unsigned TreeWidth  = ProdWidth + $clog2(Taps);
  localparam int unsigned MinWidth   = RepShift + ReplicaWidth + 1;
  localparam int unsigned SumWidth   = (TreeWidth > MinWidth) ? TreeWidth : MinWidth;
  localparam int unsigned ShiftWidth = SumWidth - RepShift;
  localparam int unsigned TreeStages = 3;

  localparam int unsigned Off10G  = hist_offset(Rate10G);
  localparam int unsigned Off5G   = hist_offset(Rate5G);
  localparam int unsigned Off2G5  = hist_offset(Rate2G5);

  localparam logic [SumWidth-1:0] RoundConst = SumWidth'(1) << (RepShift - 1);

  localparam logic [ReplicaWidth-1:0] RepMax = {1'b0, {(ReplicaWidth-1){1'b1}}};
  localparam logic [ReplicaWidth-1:0] RepMin = {1'b1, {(ReplicaWidth-1){1'b0}}};

  // ==========================================================================
  // Start of a vector
  // ==========================================================================

  // The history and the coefficients are read one cycle after the history
  // write, so the taps see the codes of the vector just written.
  logic start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= hist_valid_i && !ctrl_i.flush;
    end
  end

  // ==========================================================================
  // Tap select and products
  // ==========================================================================

  logic rate_10g;
  logic rate_5g;

  assign rate_10g = (ctrl_i.rate == Rate10G);
  assign rate_5g  = (ctrl_i.rate == Rate5G);

  logic prod_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= start_q && !ctrl_i.flush;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    localparam int unsigned LaneLag = Lanes - 1 - l;

    for (genvar k = 0; k < Taps; k++) begin : g_tap
      logic [DacWidth-1:0]  code;
      logic [ProdWidth-1:0] prod;
      logic [ProdWidth-1:0] prod_q;

      assign code = rate_10g ? hist_i[k + Off10G + LaneLag]
                  : rate_5g  ? hist_i[k + Off5G + LaneLag]
                  :            hist_i[k + Off2G5 + LaneLag];

      assign prod = ProdWidth'($signed(code)) * ProdWidth'($signed(filt_i[k]));

      always_ff @(posedge clk_i) begin
        if (start_q) begin
          prod_q <= prod;
        end
      end
    end : g_tap
  end : g_lane

  // ==========================================================================
  // Carry-save trees
  // ==========================================================================

  logic [Lanes-1:0]                tree_valid;
  logic [Lanes-1:0][SumWidth-1:0]  tree_sum;

  for (genvar l = 0; l < Lanes; l++) begin : g_tree
    logic [SumWidth-1:0] operand [Taps+1];

    for (genvar k = 0; k < Taps; k++) begin : g_ext
      assign operand[k] = SumWidth'($signed(g_lane[l].g_tap[k].prod_q));
    end

    // rounding constant rides in the tree as one more operand
    assign operand[Taps] = RoundConst;

    dk_csa_tree #(
      .Operands (Taps + 1),
      .Width    (SumWidth),
      .Stages   (TreeStages)
    ) u_tree (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (ctrl_i.flush),
      .valid_i   (prod_valid_q),
      .operand_i (operand),
      .valid_o   (tree_valid[l]),
      .sum_o     (tree_sum[l])
    );
  end : g_tree

  // ==========================================================================
  // Round and saturate
  // ==========================================================================

  logic [Lanes-1:0][ReplicaWidth-1:0] rep_d;
  logic [Lanes-1:0]                   lane_sat;

  for (genvar l = 0; l < Lanes; l++) begin : g_sat
    logic [ShiftWidth-1:0] shifted;
    logic                  over;

    assign shifted = tree_sum[l][SumWidth-1:RepShift];
    assign over    = (shifted[ShiftWidth-1:ReplicaWidth-1] != '0)
                  && (shifted[ShiftWidth-1:ReplicaWidth-1] != '1);

    assign lane_sat[l] = over;
    assign rep_d[l]    = !over                  ? shifted[ReplicaWidth-1:0]
                       : shifted[ShiftWidth-1] ? RepMin
                       :                         RepMax;
  end : g_sat

  logic                               rep_valid_q;
  logic [Lanes-1:0][ReplicaWidth-1:0] rep_q;
  logic                               rep_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_valid_q <= 1'b0;
      rep_q       <= '0;
      rep_sat_q   <= 1'b0;
    end else begin
      rep_valid_q <= (&tree_valid) && !ctrl_i.flush;
      if (&tree_valid) begin
        rep_q     <= rep_d;
        rep_sat_q <= |lane_sat;
      end
    end
  end

  assign rep_valid_o = rep_valid_q;
  assign rep_o       = rep_q;
  assign rep_sat_o   = rep_sat_q;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // history past the widest window is kept for adaptation
  localparam int unsigned WindowEnd = Taps + Off10G + Lanes - 1;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.strobe, ctrl_i.mode, hist_i[HistLen-1:WindowEnd]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_lanes_aligned, tree_valid == {Lanes{tree_valid[0]}}, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_rep_valid_known, rep_valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_rep_known, rep_valid_o |-> !$isunknown({rep_o, rep_sat_o}), clk_i, rst_ni)
  `DK_ASSERT(a_latency, rep_valid_o |-> $past(hist_valid_i, ReplicaLatency), clk_i, rst_ni)

endmodule
