// ============================================================================
// dk_ffe_adjoint.sv : slicer error through the time-reversed FFE
// ============================================================================

`include "dk_assert.svh"

module dk_ffe_adjoint
  import dk_pkg::*;
#(
  parameter int unsigned  Lanes  = 2,
  parameter int unsigned  Taps   = FfeTaps,
  localparam int unsigned Window = ffe_window_of(Lanes)
) (
  input  logic                                clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                flush_i,

  // slicer error (c+20)
  input  logic                                err_valid_i,
  input  mode_e                               err_mode_i,
  input  logic                                err_window_flag_i,
  input  logic [Lanes-1:0][ErrWidth-1:0]      err_i,

  // taps, read in c+21
  input  logic [Taps-1:0][FfeCoefWidth-1:0]   coef_i,

  // arrival cycle c+24, clamp one cycle later
  output adj_err_t                            adj_o,
  output logic                                clamp_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================

  localparam int unsigned LineDepth   = Lanes * (Window + 1);
  localparam int unsigned TapShift    = FfeGuardWidth + 4;
  localparam int unsigned ProdWidth   = AdjWidth + ErrWidth;
  localparam int unsigned SumWidth    = ProdWidth + $clog2(Taps + 1);
  localparam int unsigned RoundShift  = 8;
  localparam int unsigned ScaledWidth = SumWidth - RoundShift;

  localparam logic [SumWidth-1:0] RoundBias = SumWidth'(1) << (RoundShift - 1);

  typedef struct packed {
    logic valid;
    logic flag;
  } tag_t;

  // ==========================================================================
  // Error line and window tags (c+20)
  // ==========================================================================

  // entry 0 holds the newest symbol, the last lane of the newest vector
  logic [LineDepth-1:0][ErrWidth-1:0] line_q;
  logic [Window-1:0]                  adapt_hist_q;
  tag_t                               tag_in;
  tag_t                               prod_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q       <= '0;
      adapt_hist_q <= '0;
    end else if (flush_i) begin
      line_q       <= '0;
      adapt_hist_q <= '0;
    end else if (err_valid_i) begin
      for (int i = LineDepth - 1; i >= Lanes; i--) begin
        line_q[i] <= line_q[i-Lanes];
      end
      for (int l = 0; l < Lanes; l++) begin
        line_q[Lanes-1-l] <= err_i[l];
      end
      adapt_hist_q <= {adapt_hist_q[Window-2:0],
                       (err_mode_i == ModeTrain) || (err_mode_i == ModeData)};
    end
  end

  // the window of this error ends Window vectors earlier
  always_comb begin
    tag_in       = '0;
    tag_in.valid = err_valid_i && adapt_hist_q[Window-1];
    tag_in.flag  = err_window_flag_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_tag_q <= '0;
    end else if (flush_i) begin
      prod_tag_q <= '0;
    end else begin
      prod_tag_q <= tag_in;
    end
  end

  // ==========================================================================
  // Tap times error (c+21)
  // ==========================================================================

  // Lane l of the oldest vector of the window meets tap j at entry
  // Lanes * (Window + 1) - 1 - l - j.
  logic signed [ProdWidth-1:0] prod_d [Lanes][Taps];
  logic signed [ProdWidth-1:0] prod_q [Lanes][Taps];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int j = 0; j < Taps; j++) begin
        prod_d[l][j] = ProdWidth'($signed(coef_i[j][FfeCoefWidth-1:TapShift]))
                       * ProdWidth'($signed(line_q[LineDepth-1-l-j]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_tag_q.valid) begin
      prod_q <= prod_d;
    end
  end

  logic prod_valid_q;
  logic prod_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_flag_q  <= 1'b0;
    end else begin
      prod_valid_q <= prod_tag_q.valid && !flush_i;
      if (prod_tag_q.valid) begin
        prod_flag_q <= prod_tag_q.flag;
      end
    end
  end

  // ==========================================================================
  // Carry-save sum (c+22) and carry-propagate add (c+23)
  // ==========================================================================

  logic [Lanes-1:0]                tree_valid;
  logic [Lanes-1:0][SumWidth-1:0]  tree_sum;
  logic                            tree_flag_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic [SumWidth-1:0] operand [Taps + 1];

    always_comb begin
      for (int j = 0; j < Taps; j++) begin
        operand[j] = SumWidth'(prod_q[l][j]);
      end
      operand[Taps] = RoundBias;
    end

    dk_csa_tree #(
      .Operands (Taps + 1),
      .Width    (SumWidth),
      .Stages   (1)
    ) u_tree (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (flush_i),
      .valid_i   (prod_valid_q),
      .operand_i (operand),
      .valid_o   (tree_valid[l]),
      .sum_o     (tree_sum[l])
    );
  end : g_lane

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_flag_q <= 1'b0;
    end else if (prod_valid_q) begin
      tree_flag_q <= prod_flag_q;
    end
  end

  // ==========================================================================
  // Rounding and clamp (c+23), output and clamp (c+24)
  // ==========================================================================

  logic signed [ScaledWidth-1:0]      scaled;
  logic [MaxLanes-1:0][AdjWidth-1:0]  adj_err_d;
  logic                               clamp_d;
  adj_err_t                           adj_q;
  logic                               clamp_q;

  always_comb begin
    adj_err_d = '0;
    clamp_d   = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      scaled       = ScaledWidth'($signed(tree_sum[l]) >>> RoundShift);
      adj_err_d[l] = AdjWidth'(sat_s(wide_t'(scaled), AdjWidth));
      clamp_d     |= sat_s_hit(wide_t'(scaled), AdjWidth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_q       <= '0;
      clamp_q     <= 1'b0;
    end else if (flush_i) begin
      adj_q       <= '0;
      clamp_q     <= 1'b0;
    end else begin
      adj_q.valid <= tree_valid[0];
      if (tree_valid[0]) begin
        adj_q.flag <= tree_flag_q;
        adj_q.err  <= adj_err_d;
      end
      clamp_q     <= tree_valid[0] && clamp_d;
    end
  end

  assign adj_o   = adj_q;
  // the event register of dk_ffe reports the clamp one cycle later
  assign clamp_o = clamp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_adj_valid_known, adj_o.valid, clk_i, rst_ni)
  `DK_ASSERT(a_adj_known, adj_o.valid |-> !$isunknown(adj_o), clk_i, rst_ni)
  `DK_ASSERT(a_adj_after_error, adj_o.valid |-> $past(err_valid_i, 4), clk_i, rst_ni)
  `DK_ASSERT(a_lanes_together, tree_valid == {Lanes{tree_valid[0]}}, clk_i, rst_ni)
  `DK_ASSERT(a_clamp_with_adj, clamp_o |-> adj_o.valid, clk_i, rst_ni)

endmodule
