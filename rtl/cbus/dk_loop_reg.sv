// ============================================================================
// dk_loop_reg.sv : loop state register with bus write
// ============================================================================

`include "dk_assert.svh"

module dk_loop_reg #(
  parameter int unsigned      Width      = 24,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic             rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // coefficient bus write, applied at the end of the cycle
  input  logic             write_i,
  input  logic [Width-1:0] wdata_i,

  // loop update
  input  logic             update_i,
  input  logic [Width-1:0] next_i,

  output logic [Width-1:0] state_o
);

  logic [Width-1:0] state_q;

  // a bus write and an update in one cycle: the update is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ResetValue;
    end else if (write_i) begin
      state_q <= wdata_i;
    end else if (update_i) begin
      state_q <= next_i;
    end
  end

  assign state_o = state_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_moves_on_cause, (state_q != $past(state_q)) |-> $past(write_i || update_i),
             clk_i, rst_ni)
  `DK_ASSERT(a_write_wins, $past(write_i) |-> (state_q == $past(wdata_i)), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
