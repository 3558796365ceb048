// ============================================================================
// dk_counter.sv : saturating event counter with clear
// ============================================================================

`include "dk_assert.svh"

module dk_counter #(
  parameter int unsigned Width = 16
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             clear_i,
  input  logic             event_i,
  output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_q;

  // An event in the clearing cycle wins, so the count restarts at one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= Width'(event_i);
    end else if (event_i && !(&count_q)) begin
      count_q <= count_q + Width'(1);
    end
  end

  assign count_o = count_q;

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_holds_at_max, (&count_q && !clear_i) |=> &count_q, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
