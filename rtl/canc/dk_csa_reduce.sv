// ============================================================================
// dk_csa_reduce.sv : pipelined carry-save reduction to two operands
// ============================================================================

`include "dk_assert.svh"

module dk_csa_reduce #(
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
  localparam int unsigned RegLevels = (Levels < Stages) ? Levels : Stages;
  localparam int unsigned PadStages = Stages - RegLevels;
  localparam int unsigned LastCount = count_at(Levels);

  // register after level l when the running share of stages steps up
  function automatic bit registered(input int unsigned level);
    return (level * RegLevels) / Levels > ((level - 1) * RegLevels) / Levels;
  endfunction

  // ==========================================================================
  // Levels of 3:2 compressors
  // ==========================================================================

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Count = count_at(l);

    logic             valid;
    logic [Width-1:0] ops [Count];

    if (l == 0) begin : g_input
      assign valid = valid_i;
      assign ops   = operand_i;
    end else begin : g_reduce
      localparam int unsigned PrevCount = count_at(l - 1);
      localparam int unsigned Groups    = PrevCount / 3;
      localparam int unsigned Rest      = PrevCount % 3;

      logic [Width-1:0] comb [Count];

      for (genvar g = 0; g < Groups; g++) begin : g_csa
        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;

        assign a = g_level[l-1].ops[3*g];
        assign b = g_level[l-1].ops[3*g+1];
        assign c = g_level[l-1].ops[3*g+2];

        assign comb[2*g]   = a ^ b ^ c;
        assign comb[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < Rest; r++) begin : g_pass
        assign comb[2*Groups+r] = g_level[l-1].ops[3*Groups+r];
      end

      if (registered(l)) begin : g_reg
        logic valid_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            valid_q <= 1'b0;
          end else begin
            valid_q <= g_level[l-1].valid && !clear_i;
          end
        end

        // data stages carry no reset, the valid bit qualifies them
        always_ff @(posedge clk_i) begin
          if (g_level[l-1].valid) begin
            ops <= comb;
          end
        end

        assign valid = valid_q;
      end else begin : g_comb
        assign valid = g_level[l-1].valid;
        assign ops   = comb;
      end
    end
  end : g_level

  // ==========================================================================
  // Padding stages for short trees
  // ==========================================================================

  logic [Width-1:0] last_sum;
  logic [Width-1:0] last_carry;

  if (LastCount == 1) begin : g_one
    assign last_sum   = g_level[Levels].ops[0];
    assign last_carry = '0;
  end else begin : g_two
    assign last_sum   = g_level[Levels].ops[0];
    assign last_carry = g_level[Levels].ops[1];
  end

  for (genvar s = 0; s <= PadStages; s++) begin : g_pad
    logic             valid;
    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    if (s == 0) begin : g_head
      assign valid = g_level[Levels].valid;
      assign sum   = last_sum;
      assign carry = last_carry;
    end else begin : g_stage
      logic             valid_q;
      logic [Width-1:0] sum_q;
      logic [Width-1:0] carry_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= g_pad[s-1].valid && !clear_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (g_pad[s-1].valid) begin
          sum_q   <= g_pad[s-1].sum;
          carry_q <= g_pad[s-1].carry;
        end
      end

      assign valid = valid_q;
      assign sum   = sum_q;
      assign carry = carry_q;
    end
  end : g_pad

  assign valid_o = g_pad[PadStages].valid;
  assign sum_o   = g_pad[PadStages].sum;
  assign carry_o = g_pad[PadStages].carry;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A combinational reduction has no clocked state to check, and its clock
  // and controls stay unused.
  if (Stages > 0) begin : g_checks
    `DK_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
    `DK_ASSERT(a_pair_known, valid_o |-> !$isunknown({sum_o, carry_o}), clk_i, rst_ni)
  end else begin : g_no_clock
    logic unused_ctrl;
    assign unused_ctrl = ^{clk_i, rst_ni, clear_i};
  end

endmodule
