// ============================================================================
// dk_csa_comb.sv : combinational carry-save reduction to two operands
// ============================================================================

`include "dk_assert.svh"

module dk_csa_comb #(
  parameter int unsigned Operands = 3,
  parameter int unsigned Width    = 32
) (
  input  logic [Width-1:0] operand_i [Operands],
  output logic [Width-1:0] sum_o,
  output logic [Width-1:0] carry_o
);

  // The reduction is combinational here, so its clock, reset and valid are
  // tied off and carry no state.
  logic unused_valid;

  dk_csa_reduce #(
    .Operands (Operands),
    .Width    (Width),
    .Stages   (0)
  ) u_reduce (
    .clk_i     (1'b0),
    .rst_ni    (1'b1),
    .clear_i   (1'b0),
    .valid_i   (1'b1),
    .operand_i (operand_i),
    .valid_o   (unused_valid),
    .sum_o     (sum_o),
    .carry_o   (carry_o)
  );

endmodule
