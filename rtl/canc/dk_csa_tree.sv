// ============================================================================
// dk_csa_tree.sv : pipelined carry-save adder tree
// ============================================================================

`include "dk_assert.svh"

module dk_csa_tree #(
  parameter int unsigned Operands = 3,
  parameter int unsigned Width    = 32,
  parameter int unsigned Stages   = 1
) (
  input  logic             clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic             clear_i,
  input  logic             valid_i,
  input  logic [Width-1:0] operand_i [Operands],
  output logic             valid_o,
  output logic [Width-1:0] sum_o
);

  // ==========================================================================
  // Compressor levels and padding stages
  // ==========================================================================

  logic [Width-1:0] pair_sum;
  logic [Width-1:0] pair_carry;

  dk_csa_reduce #(
    .Operands (Operands),
    .Width    (Width),
    .Stages   (Stages)
  ) u_reduce (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .valid_i   (valid_i),
    .operand_i (operand_i),
    .valid_o   (valid_o),
    .sum_o     (pair_sum),
    .carry_o   (pair_carry)
  );

  // ==========================================================================
  // Carry-propagate add
  // ==========================================================================

  assign sum_o = pair_sum + pair_carry;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_sum_known, valid_o |-> !$isunknown(sum_o), clk_i, rst_ni)

endmodule
