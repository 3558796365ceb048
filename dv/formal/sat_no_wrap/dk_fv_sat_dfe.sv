// ============================================================================
// dk_fv_sat_dfe.sv : DFE tap update saturation harness
// ============================================================================

module dk_fv_sat_dfe
  import dk_pkg::*;
#(
  parameter bit          ApBuild  = 1'b0,
  parameter int unsigned EdgeTaps = DfeTaps,
  localparam int unsigned Lanes = lanes_of(ApBuild)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  ctrl_t                             ctrl_i,
  input  adapt_t                            adapt_i,
  input  train_ctl_t                        train_i,
  input  logic                              ffe_valid_i,
  input  mode_e                             ffe_mode_i,
  input  flags_t                            ffe_flags_i,
  input  logic [Lanes-1:0][SoftWidth-1:0]   ffe_soft_i,
  input  logic [Lanes-1:0][UnfoldWidth-1:0] ffe_unfold_i
);

  localparam int unsigned GradWidth = ErrWidth + 1;
  localparam int unsigned RefWidth  = GradWidth + DfeCoefWidth + 8;

  typedef logic signed [RefWidth-1:0] ref_t;

  localparam ref_t CoefMax = (ref_t'(1) <<< (DfeCoefWidth - 1)) - 1;
  localparam ref_t CoefMin = -(ref_t'(1) <<< (DfeCoefWidth - 1));

  localparam int unsigned ClampDepth = RxLatency - FfeLatency - 1;

  cbus_req_t cbus_idle;
  logic      sat_evt;

  assign cbus_idle = '0;

  dk_dfe #(
    .ApBuild (ApBuild)
  ) u_dfe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctrl_i       (ctrl_i),
    .pair_i       (2'd0),
    .adapt_i      (adapt_i),
    .train_i      (train_i),
    .ffe_valid_i  (ffe_valid_i),
    .ffe_mode_i   (ffe_mode_i),
    .ffe_flags_i  (ffe_flags_i),
    .ffe_soft_i   (ffe_soft_i),
    .ffe_unfold_i (ffe_unfold_i),
    .sum_valid_o  (),
    .sum_mode_o   (),
    .sum_flags_o  (),
    .sum_soft_o   (),
    .sum_unfold_o (),
    .filt_o       (),
    .sat_evt_o    (sat_evt),
    .gain_o       (),
    .b1_preset_o  (),
    .cbus_req_i   (cbus_idle),
    .cbus_rsp_o   ()
  );

  // ==========================================================================
  // Reference: Bd <= sat24(Bd + rnd(64 g, Sd))
  // ==========================================================================

  // rnd(64 g, s) = (64 g + 2^(s-1)) >>> s, taken as (h >>> 1) + h[0] with
  // h = 128 g >>> s, the rnd task proving the two equal
  function automatic ref_t rnd64(input logic signed [GradWidth-1:0] value,
                                 input logic [AdaptStepWidth-1:0]   shift);
    logic signed [GradWidth+6:0] halves;
    halves = $signed({value, 7'b0}) >>> shift;
    return ref_t'(halves >>> 1) + (halves[0] ? ref_t'(1) : ref_t'(0));
  endfunction

  localparam int unsigned Patterns = 4 ** Lanes;

  ref_t [Patterns-1:0]                  step;
  logic [DfeTaps-1:0]                   clamp;
  logic [DfeTaps-1:0][DfeCoefWidth-1:0] expected;
  logic                                 sum_clamp;
  logic                                 clamp_q;

  for (genvar t = 0; t < Patterns; t++) begin : g_step
    assign step[t] = rnd64($signed(u_dfe.grad_q[t]), adapt_i.dfe_shift);
  end

  for (genvar k = 1; k <= DfeTaps; k++) begin : g_tap
    ref_t exact;

    assign exact = ref_t'($signed(u_dfe.coef_q[k-1])) + step[u_dfe.g_upd[k].pattern];

    assign clamp[k-1]    = (exact > CoefMax) || (exact < CoefMin);
    assign expected[k-1] = (exact > CoefMax) ? DfeCoefWidth'(CoefMax)
                         : (exact < CoefMin) ? DfeCoefWidth'(CoefMin)
                         :                     DfeCoefWidth'(exact);
  end

  // The event register also carries the summing-point clamps, which the
  // flush masks. Only the tap part is checked against the reference.
  assign sum_clamp = u_dfe.clamp_q[ClampDepth-1] && !ctrl_i.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_q <= 1'b0;
    end else begin
      clamp_q <= |u_dfe.tap_sat || sum_clamp;
    end
  end

  // ==========================================================================
  // Gain block: |term| <= Lanes 2^17 and |sum| <= count 2^17 hold, so the
  // block sum never wraps
  // ==========================================================================

  localparam int unsigned YuMax = 1 << (UnfoldWidth - 1);

  typedef logic signed [47:0] long_t;

  function automatic long_t magnitude(input long_t value);
    return (value < 0) ? -value : value;
  endfunction

  logic gain_bound_ok;

  assign gain_bound_ok =
      (magnitude(long_t'(u_dfe.term_q)) <= long_t'(Lanes * YuMax))
      && (magnitude(long_t'(u_dfe.block_sum_q)) <= long_t'(u_dfe.block_count_q) * long_t'(YuMax))
      && ((u_dfe.block_count_q % Lanes) == 0)
      && (long_t'(u_dfe.block_next)
          == long_t'(u_dfe.block_sum_q) + long_t'(u_dfe.term_q));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni && !init_q) begin
      // the first and last EdgeTaps taps, every tap by default
      for (int k = 0; k < DfeTaps; k++) begin
        if ((k < EdgeTaps) || (k >= DfeTaps - EdgeTaps)) begin
          assert (!(u_dfe.upd && !u_dfe.init) || (u_dfe.coef_d[k] == expected[k]));
          assert (u_dfe.tap_sat[k] == (u_dfe.upd && clamp[k]));
        end
      end
      assert (sat_evt == clamp_q);
      assert (gain_bound_ok);
    end
  end
`endif

endmodule
