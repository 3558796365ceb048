// ============================================================================
// dk_canc_rr_check.sv : round-robin update checker of a canceller
// ============================================================================

`include "dk_assert.svh"

module dk_canc_rr_check
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned BlockWidth = $clog2(CancBlocks)
) (
  input  logic                  clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                  flush_i,
  input  rate_e                 rate_i,
  input  logic                  enable_i,
  input  logic                  quiet_sel_i,

  // QUIET source: the canceller output
  input  logic                  quiet_valid_i,
  input  mode_e                 quiet_mode_i,
  input  flags_t                quiet_flags_i,

  // adjoint source
  input  logic                  adj_valid_i,
  input  logic                  adj_flag_i,

  // block writes
  input  logic                  upd_apply_i,
  input  logic [BlockWidth-1:0] upd_block_i
);

  // While the canceller is enabled, the selection holds and the selected source
  // keeps delivering unflagged error vectors, seen at the ports, every block is
  // written within eight clocks. A write whose selection changed since its read
  // is dropped by design, so a change restarts the run.
  localparam int unsigned LineDepth = 6;
  localparam int unsigned AgeWidth  = 4;

  // ==========================================================================
  // Arrival lines of both sources
  // ==========================================================================

  logic                 quiet_seen_q;
  logic [LineDepth-1:0] quiet_line_q;
  logic [LineDepth-1:0] adj_line_q;
  logic [1:0]           sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else begin
      sel_q <= {sel_q[0], quiet_sel_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_seen_q <= 1'b0;
      quiet_line_q <= '0;
      adj_line_q   <= '0;
    end else if (flush_i) begin
      quiet_seen_q <= 1'b0;
      quiet_line_q <= '0;
      adj_line_q   <= '0;
    end else begin
      quiet_seen_q <= quiet_valid_i && (quiet_mode_i == ModeQuiet)
                   && !(quiet_flags_i.clip || quiet_flags_i.impulse);
      quiet_line_q <= {quiet_line_q[LineDepth-2:0], quiet_seen_q};
      adj_line_q   <= {adj_line_q[LineDepth-2:0], adj_valid_i && !adj_flag_i};
    end
  end

  // ==========================================================================
  // Fed run and block ages
  // ==========================================================================

  logic [LineDepth-1:0]                source_line;
  logic [LineDepth-1:0]                window_mask;
  logic                                fed;
  logic [AgeWidth-1:0]                 run_q;
  logic [AgeWidth-1:0]                 run_now;
  logic [CancBlocks-1:0][AgeWidth-1:0] age_q;
  logic [CancBlocks-1:0][AgeWidth-1:0] age_now;
  logic [CancBlocks-1:0]               age_ok;

  // bit d - 1 of a line is an arrival d clocks ago, written d = 2 .. S + 1
  assign window_mask = LineDepth'(((1 << (1 << strobe_shift(rate_i, ApBuild))) - 1) << 1);
  assign source_line = quiet_sel_i ? quiet_line_q : adj_line_q;
  assign fed         = enable_i && !flush_i && (sel_q == {2{quiet_sel_i}})
                    && (|(source_line & window_mask));
  assign run_now     = !fed ? '0 : (run_q == '1) ? run_q : run_q + 1'b1;

  for (genvar b = 0; b < CancBlocks; b++) begin : g_age
    assign age_now[b] = (upd_apply_i && (upd_block_i == b)) ? '0
                      : (age_q[b] == '1)                   ? age_q[b]
                      :                                      age_q[b] + 1'b1;
    assign age_ok[b]  = (age_now[b] < AgeWidth'(CancBlocks));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      age_q <= '1;
    end else begin
      run_q <= run_now;
      age_q <= age_now;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_blocks_within_eight, run_now >= AgeWidth'(CancBlocks) |-> &age_ok, clk_i, rst_ni)

endmodule
