// ============================================================================
// dk_fv_sat_canc.sv : canceller coefficient update saturation harness
// ============================================================================

module dk_fv_sat_canc
  import dk_pkg::*;
#(
  parameter int unsigned Taps = 16,
  localparam int unsigned BlockTaps  = Taps / CancBlocks,
  localparam int unsigned BlockWidth = $clog2(CancBlocks)
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          upd_valid_i,
  input  logic [BlockWidth-1:0]                         upd_block_i,
  input  logic [CancShiftWidth-1:0]                     upd_shift_i,
  input  logic [0:0][BlockTaps-1:0][CancGradWidth-1:0]  upd_grad_i
);

  localparam int unsigned RefWidth = CancGradWidth + CancCoefWidth;

  typedef logic signed [RefWidth-1:0] ref_t;

  localparam ref_t CoefMax = (ref_t'(1) <<< (CancCoefWidth - 1)) - 1;
  localparam ref_t CoefMin = -(ref_t'(1) <<< (CancCoefWidth - 1));

  cbus_req_t cbus_idle;
  logic      upd_sat;

  assign cbus_idle = '0;

  dk_canc_coef #(
    .Sets      (1),
    .Taps      (Taps),
    .SetStride (int'(CbusNextBase) - int'(CbusEchoBase)),
    .Base      (CbusEchoBase)
  ) u_coef (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pair_i      (2'd0),
    .cbus_req_i  (cbus_idle),
    .cbus_rsp_o  (),
    .filt_o      (),
    .upd_valid_i (upd_valid_i),
    .upd_block_i (upd_block_i),
    .upd_shift_i (upd_shift_i),
    .upd_grad_i  (upd_grad_i),
    .upd_sat_o   (upd_sat)
  );

  // ==========================================================================
  // Reference: W <= sat26(W + rnd(g, Sc))
  // ==========================================================================

  // rnd(g, s) = (g + 2^(s-1)) >>> s, taken as ((2g >>> s) + 1) >>> 1, which
  // is the same for every shift and keeps the shifter one wide operand
  function automatic ref_t rnd(input ref_t value, input logic [CancShiftWidth-1:0] shift);
    return ((ref_t'(value <<< 1) >>> shift) + ref_t'(1)) >>> 1;
  endfunction

  logic [Taps-1:0]                     selected;
  logic [Taps-1:0]                     clamp;
  logic [Taps-1:0][CancCoefWidth-1:0]  expected;
  logic                                clamp_any;

  always_comb begin
    for (int k = 0; k < Taps; k++) begin
      ref_t exact;
      exact       = ref_t'($signed(u_coef.coef_q[k]))
                  + rnd(ref_t'($signed(upd_grad_i[0][k % BlockTaps])), upd_shift_i);
      selected[k] = upd_valid_i && (upd_block_i == BlockWidth'(k / BlockTaps));
      clamp[k]    = selected[k] && ((exact > CoefMax) || (exact < CoefMin));
      expected[k] = !selected[k]     ? u_coef.coef_q[k]
                  : (exact > CoefMax) ? CancCoefWidth'(CoefMax)
                  : (exact < CoefMin) ? CancCoefWidth'(CoefMin)
                  :                     CancCoefWidth'(exact);
    end
  end

  assign clamp_any = |clamp;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni && !init_q) begin
      for (int k = 0; k < Taps; k++) begin
        assert (u_coef.coef_d[k] == expected[k]);
      end
      assert (upd_sat == clamp_any);
    end
  end
`endif

endmodule
