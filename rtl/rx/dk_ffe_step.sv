// ============================================================================
// dk_ffe_step.sv : FFE step, rounding and saturating tap write
// ============================================================================

`include "dk_assert.svh"

module dk_ffe_step
  import dk_pkg::*;
#(
  parameter int unsigned Taps = FfeTaps
) (
  input  logic                                clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                flush_i,

  // preconditioned gradient and its tag (c+27)
  input  logic                                grad_valid_i,
  input  logic                                grad_adapt_i,
  input  logic                                grad_data_i,
  input  logic                                grad_flag_i,
  input  logic [Taps-1:0][FfePcWidth-1:0]     grad_i,

  // step controls and taps of the write cycle
  input  logic                                enable_i,
  input  logic [AdaptStepWidth-1:0]           shift_i,
  input  logic [Taps-1:0][FfeCoefWidth-1:0]   coef_i,

  output logic                                upd_o,
  output logic                                upd_flag_o,
  output logic [Taps-1:0][FfeCoefWidth-1:0]   upd_coef_o,
  output logic [Taps-1:0]                     upd_sat_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned PcWidth   = FfePcWidth;
  localparam int unsigned StepWidth = PcWidth + 1;
  localparam int unsigned NextWidth = StepWidth + 1;
  localparam int unsigned TopWidth  = NextWidth - FfeCoefWidth + 1;
  localparam int unsigned NearWidth = FfeCoefWidth + 2;
  localparam int unsigned FarWidth  = StepWidth - FfeCoefWidth - 1;

  localparam logic [FfeCoefWidth-1:0] CoefMax = {1'b0, {(FfeCoefWidth-1){1'b1}}};
  localparam logic [FfeCoefWidth-1:0] CoefMin = {1'b1, {(FfeCoefWidth-1){1'b0}}};

  localparam int unsigned TapBefore = FfeCursor - 1;
  localparam int unsigned TapAfter  = FfeCursor + 1;

  // ==========================================================================
  // Step, rounding and saturating write (c+27)
  // ==========================================================================

  // With h = floor(2v / 2^Sf), W - rnd(v, Sf) is W + ~(h >>> 1) + !h[0] for
  // every shift including 0. In DATA the pair beside the cursor becomes
  // W + ~(h5 >>> 2) + ~(h7 >>> 2) + 2 - f, f being the carry of the four low
  // bits. The shift is read in this cycle, so the rounding costs no adder and
  // the add is a written-out parallel prefix, because a mapped ripple adder
  // does not fit behind the shifter. A single step beyond 29 bits always
  // saturates the tap, so those taps add only NearWidth bits and take the
  // clamp from the step's own top bits.
  function automatic logic [NextWidth-1:0] prefix_add(input logic [NextWidth-1:0] x,
                                                      input logic [NextWidth-1:0] y,
                                                      input logic             carry);
    logic [NextWidth-1:0] gen;
    logic [NextWidth-1:0] prop;
    logic [NextWidth-1:0] half;
    half     = x ^ y;
    gen      = x & y;
    prop     = half;
    gen[0]   = gen[0] | (half[0] & carry);
    for (int d = 1; d < NextWidth; d = 2 * d) begin
      for (int i = NextWidth - 1; i >= d; i--) begin
        gen[i]  = gen[i] | (prop[i] & gen[i-d]);
        prop[i] = prop[i] & prop[i-d];
      end
    end
    return half ^ {gen[NextWidth-2:0], carry};
  endfunction

  logic signed [StepWidth-1:0] step_h [Taps];
  logic [NextWidth-1:0]        before_inv;
  logic [NextWidth-1:0]        after_inv;
  logic [2:0]                  pair_low;
  logic [1:0]                  pair_half;

  always_comb begin
    for (int k = 0; k < Taps; k++) begin
      step_h[k] = $signed({grad_i[k], 1'b0}) >>> shift_i;
    end
  end

  assign pair_low   = 3'(step_h[TapBefore][1]) + 3'(step_h[TapBefore][0])
                      + 3'(step_h[TapAfter][1]) + 3'(step_h[TapAfter][0]);
  assign pair_half  = 2'(pair_low >> 1);
  assign before_inv = ~NextWidth'(step_h[TapBefore] >>> 2);
  assign after_inv  = ~NextWidth'(step_h[TapAfter] >>> 2);

  for (genvar k = 0; k < Taps; k++) begin : g_write
    logic [NextWidth-1:0]    coef_ext;
    logic [NextWidth-1:0]    step_inv;
    logic [NearWidth-1:0]    near_w;
    logic [2:0]              near_top;
    logic [FarWidth-1:0]     step_top;
    logic                    step_far;
    logic                    near_sat;
    logic [FfeCoefWidth-1:0] single_coef;

    assign coef_ext = NextWidth'($signed(coef_i[k]));
    assign step_inv = ~NextWidth'(step_h[k] >>> 1);
    assign near_w   = NearWidth'(prefix_add(coef_ext, step_inv, !step_h[k][0]));
    assign step_top = FarWidth'(step_h[k] >>> (FfeCoefWidth + 1));
    assign step_far = !((&step_top) || !(|step_top));
    assign near_top = near_w[NearWidth-1:FfeCoefWidth-1];
    assign near_sat = step_far || !((&near_top) || !(|near_top));

    always_comb begin
      if (step_far) begin
        single_coef = step_top[FarWidth-1] ? CoefMax : CoefMin;
      end else if (near_sat) begin
        single_coef = near_top[2] ? CoefMin : CoefMax;
      end else begin
        single_coef = near_w[FfeCoefWidth-1:0];
      end
    end

    if ((k == TapBefore) || (k == TapAfter)) begin : g_pair
      logic [NextWidth-1:0]    pair_sum;
      logic [NextWidth-1:0]    pair_carry;
      logic [NextWidth-1:0]    next_w;
      logic [TopWidth-1:0]     next_top;
      logic                    pair_sat;
      logic [FfeCoefWidth-1:0] pair_coef;

      assign pair_sum   = coef_ext ^ before_inv ^ after_inv;
      assign pair_carry = {(coef_ext[NextWidth-2:0] & before_inv[NextWidth-2:0])
                           | (coef_ext[NextWidth-2:0] & after_inv[NextWidth-2:0])
                           | (before_inv[NextWidth-2:0] & after_inv[NextWidth-2:0]),
                           pair_half == 2'd0};
      assign next_w     = prefix_add(pair_sum, pair_carry, pair_half != 2'd2);
      assign next_top   = next_w[NextWidth-1:FfeCoefWidth-1];
      assign pair_sat   = !((&next_top) || !(|next_top));
      assign pair_coef  = pair_sat ? (next_top[TopWidth-1] ? CoefMin : CoefMax)
                                   : next_w[FfeCoefWidth-1:0];

      assign upd_coef_o[k] = grad_data_i ? pair_coef : single_coef;
      assign upd_sat_o[k]  = grad_data_i ? pair_sat : near_sat;
    end else begin : g_single
      assign upd_coef_o[k] = single_coef;
      assign upd_sat_o[k]  = near_sat;
    end
  end

  assign upd_flag_o = grad_valid_i && grad_adapt_i && grad_flag_i;
  assign upd_o      = grad_valid_i && grad_adapt_i && !grad_flag_i && enable_i && !flush_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_upd_known, upd_o, clk_i, rst_ni)
  `DK_ASSERT(a_upd_data_known, upd_o |-> !$isunknown({upd_coef_o, upd_sat_o}), clk_i, rst_ni)
  `DK_ASSERT(a_no_upd_when_flagged, upd_flag_o |-> !upd_o, clk_i, rst_ni)

  // DATA steps move the taps beside the cursor together
  `DK_ASSERT(a_cursor_pair_together,
             upd_o && grad_data_i && !upd_sat_o[TapBefore] && !upd_sat_o[TapAfter]
             |-> (upd_coef_o[TapAfter] - upd_coef_o[TapBefore])
                 == (coef_i[TapAfter] - coef_i[TapBefore]), clk_i, rst_ni)

endmodule
