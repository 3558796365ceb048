// ============================================================================
// dk_canc_rr.sv : round-robin block counter of the cancellers
// ============================================================================

`include "dk_assert.svh"

module dk_canc_rr
  import dk_pkg::*;
#(
  localparam int unsigned BlockWidth = $clog2(CancBlocks)
) (
  input  logic                  clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output logic [BlockWidth-1:0] block_o
);

  // Only a reset clears the count. A flush leaves it running, so the block
  // order never depends on the rate history.
  logic [BlockWidth-1:0] block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else begin
      block_q <= block_q + 1'b1;
    end
  end

  assign block_o = block_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if ((1 << BlockWidth) != CancBlocks) begin : g_blocks_check
    $error("dk_canc_rr: the block count must be a power of two");
  end

  `DK_ASSERT_KNOWN(a_block_known, block_o, clk_i, rst_ni)
  `DK_ASSERT(a_block_steps, $past(rst_ni) |-> block_o == $past(block_o) + 1'b1, clk_i, rst_ni)

endmodule
