// ============================================================================
// dk_dfe_csa.sv : carry-save reduction of many operands to two
// ============================================================================

`include "dk_assert.svh"

module dk_dfe_csa #(
  parameter int unsigned Operands = 3,
  parameter int unsigned Width    = 32
) (
  input  logic [Width-1:0] operand_i [Operands],
  output logic [Width-1:0] sum_o,
  output logic [Width-1:0] carry_o
);

  // ==========================================================================
  // Tree shape
  // ==========================================================================

  function automatic int unsigned reduce_count(input int unsigned count);
    return (count / 3) * 2 + (count % 3);
  endfunction

  function automatic int unsigned count_at(input int unsigned level);
    int unsigned count;
    count = Operands;
    for (int unsigned i = 0; i < level; i++) begin
      count = reduce_count(count);
    end
    return count;
  endfunction

  function automatic int unsigned level_total();
    int unsigned count;
    int unsigned levels;
    count  = Operands;
    levels = 0;
    while (count > 2) begin
      count  = reduce_count(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned Levels    = level_total();
  localparam int unsigned LastCount = count_at(Levels);

  // ==========================================================================
  // Levels of 3:2 compressors
  // ==========================================================================

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Count = count_at(l);

    logic [Width-1:0] ops [Count];

    if (l == 0) begin : g_input
      assign ops = operand_i;
    end else begin : g_reduce
      localparam int unsigned PrevCount = count_at(l - 1);
      localparam int unsigned Groups    = PrevCount / 3;
      localparam int unsigned Rest      = PrevCount % 3;

      for (genvar g = 0; g < Groups; g++) begin : g_csa
        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;

        assign a = g_level[l-1].ops[3*g];
        assign b = g_level[l-1].ops[3*g+1];
        assign c = g_level[l-1].ops[3*g+2];

        assign ops[2*g]   = a ^ b ^ c;
        assign ops[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < Rest; r++) begin : g_pass
        assign ops[2*Groups+r] = g_level[l-1].ops[3*Groups+r];
      end
    end
  end : g_level

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sum_o = g_level[Levels].ops[0];

  if (LastCount == 1) begin : g_one
    assign carry_o = '0;
  end else begin : g_two
    assign carry_o = g_level[Levels].ops[1];
  end

endmodule
