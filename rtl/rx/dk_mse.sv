// ============================================================================
// dk_mse.sv : mean-square error estimator of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_mse
  import dk_pkg::*;
#(
  parameter int unsigned Lanes    = 2,
  parameter int unsigned SqWidth  = 23,
  localparam int unsigned AccWidth = 32
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          update_i,
  input  logic [Lanes-1:0][SqWidth-1:0] sq_i,
  output logic [MseWidth-1:0]           mse_o
);

  // ==========================================================================
  // Estimator
  // ==========================================================================

  // M + ((e*e << 8) - M + 2^10) >>> 11 is formed as
  // M - M[31:11] + (e*e >> 3) + e*e[2] - borrow, where the rounding half
  // flips bit 10 of e*e << 8 and carries its bit 2 up, and borrow is set when
  // the low 11 bits of that sum are below those of M. It is the same value with
  // one carry-propagate add per lane, which keeps both lanes of a 10G vector
  // in one clock.
  localparam int unsigned Decay    = 11;
  localparam int unsigned SqShift  = 8;
  localparam int unsigned LowWidth = Decay - SqShift;

  logic [AccWidth-1:0] acc_q;
  logic [AccWidth-1:0] acc_d;
  logic [Decay-1:0]    sq_low;
  logic                borrow;

  always_comb begin
    acc_d = acc_q;
    for (int l = 0; l < Lanes; l++) begin
      sq_low = {~sq_i[l][LowWidth-1], sq_i[l][LowWidth-2:0], SqShift'(0)};
      borrow = sq_low < acc_d[Decay-1:0];
      acc_d  = acc_d - (acc_d >> Decay) + AccWidth'(sq_i[l] >> LowWidth)
             + AccWidth'(sq_i[l][LowWidth-1]) - AccWidth'(borrow);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (update_i) begin
      acc_q <= acc_d;
    end
  end

  assign mse_o = acc_q[AccWidth-1 -: MseWidth];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_only_on_update, (acc_q != $past(acc_q)) |-> $past(update_i), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_mse_known, mse_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
