// ============================================================================
// dk_thp_prep.sv : look-ahead coefficient engine of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_thp_prep
  import dk_pkg::*;
#(
  parameter int unsigned LookFrac = 16,
  parameter int unsigned CWidth   = 21,
  parameter int unsigned N2Width  = 13
) (
  input  logic                                   clk_i,
  // the assertion macros also sample the reset, in disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  logic                                   restart_i,
  input  logic [ThpTaps:1][ThpCoefWidth-1:0]     shadow_i,

  output logic                                   busy_o,
  output logic [ThpCoefWidth-1:0]                prep_b1_o,
  output logic [N2Width-1:0]                     prep_n2_o,
  output logic [ThpLookTaps:2][CWidth-1:0]       prep_c_o
);

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // step 0 loads B1, step 1 squares it, step 2 rounds N2, steps 3 to 51
  // multiply for C2 to C50 and each product is written one step later
  localparam int unsigned StepWidth  = 6;
  localparam int unsigned StepN2     = 2;
  localparam int unsigned StepFirst  = 3;
  localparam int unsigned StepLast   = StepFirst + ThpLookTaps - 2;
  localparam int unsigned StepDone   = StepLast + 1;
  localparam int unsigned TapWidth   = 6;

  localparam int unsigned ProdWidth  = 2 * ThpCoefWidth + 2;
  localparam int unsigned SumWidth   = ProdWidth + 2;
  localparam int unsigned RoundShift = 2 * ThpCoefFrac - LookFrac;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [SumWidth-1:0]  csum_t;

  localparam logic [ThpCoefWidth-1:0] BZero = ThpCoefWidth'(1 << ThpCoefFrac);

  logic                 busy_q;
  logic [StepWidth-1:0] step_q;
  logic [TapWidth-1:0]  tap;

  assign tap = TapWidth'(step_q - StepWidth'(StepFirst - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (restart_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      busy_q <= (step_q != StepWidth'(StepDone));
      step_q <= step_q + 1'b1;
    end
  end

  // ==========================================================================
  // Operands
  // ==========================================================================

  logic [ThpCoefWidth-1:0] b1_q;
  logic [N2Width-1:0]      n2_q;
  logic [ThpCoefWidth-1:0] prev1_q;
  logic [ThpCoefWidth-1:0] prev2_q;
  logic [ThpCoefWidth-1:0] tap_coef;

  assign tap_coef = (tap <= TapWidth'(ThpTaps)) ? shadow_i[tap] : '0;

  // ==========================================================================
  // Products
  // ==========================================================================

  logic                    write_q;
  logic [TapWidth-1:0]     write_tap_q;
  logic [ThpCoefWidth-1:0] coef_q;
  prod_t                   prod_b1_q;
  prod_t                   prod_n2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_q        <= '0;
      n2_q        <= '0;
      prev1_q     <= '0;
      prev2_q     <= '0;
      write_q     <= 1'b0;
      write_tap_q <= '0;
      coef_q      <= '0;
      prod_b1_q   <= '0;
      prod_n2_q   <= '0;
    end else begin
      write_q <= 1'b0;
      if (busy_q && !restart_i) begin
        prod_b1_q <= prod_t'($signed(b1_q) * $signed(prev1_q));
        prod_n2_q <= prod_t'($signed({1'b0, n2_q}) * $signed(prev2_q));

        if (step_q == '0) begin
          b1_q    <= shadow_i[1];
          prev1_q <= shadow_i[1];
          prev2_q <= BZero;
        end

        if (step_q == StepWidth'(StepN2)) begin
          n2_q <= N2Width'((prod_b1_q + prod_t'(1 << 14)) >>> 15);
        end

        if (step_q >= StepWidth'(StepFirst) && step_q <= StepWidth'(StepLast)) begin
          write_q     <= 1'b1;
          write_tap_q <= tap;
          coef_q      <= tap_coef;
          prev1_q     <= tap_coef;
          prev2_q     <= prev1_q;
        end
      end
    end
  end

  // ==========================================================================
  // Rounding and prepared set
  // ==========================================================================

  csum_t coef_sum;

  assign coef_sum = (csum_t'($signed(coef_q)) <<< ThpCoefFrac)
                  - csum_t'(prod_b1_q) + csum_t'(prod_n2_q)
                  + csum_t'(1 << (RoundShift - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_b1_o <= '0;
      prep_n2_o <= '0;
      prep_c_o  <= '0;
    end else if (write_q && !restart_i) begin
      prep_c_o[write_tap_q] <= coef_sum[RoundShift +: CWidth];
      if (write_tap_q == TapWidth'(ThpLookTaps)) begin
        prep_b1_o <= b1_q;
        prep_n2_o <= n2_q;
      end
    end
  end

  assign busy_o = busy_q;

  logic unused_sum;
  assign unused_sum = ^{coef_sum[RoundShift-1:0], coef_sum[SumWidth-1:RoundShift+CWidth]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // the live load reads the prepared set up to one clock after a restart
  `DK_ASSERT(a_prep_write_late,
             restart_i |=> !write_q ##1 !write_q,
             clk_i, rst_ni)

  `DK_ASSERT(a_prep_tap_range,
             write_q |-> (write_tap_q >= TapWidth'(2) && write_tap_q <= TapWidth'(ThpLookTaps)),
             clk_i, rst_ni)

endmodule
