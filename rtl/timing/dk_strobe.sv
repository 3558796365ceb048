// ============================================================================
// dk_strobe.sv : symbol strobe, rate change and mode
// ============================================================================

`include "dk_assert.svh"

module dk_strobe
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  run_i,
  input  rate_e rate_i,
  input  mode_e mode_i,
  output ctrl_t ctrl_o,
  output logic  rate_refused_o
);

  localparam rate_e ResetRate = ApBuild ? Rate5G : Rate10G;

  logic [1:0] count_d;
  logic [1:0] count_q;
  logic [1:0] count_mask;
  logic       flush_q;
  logic       strobe_q;
  rate_e      rate_q;
  rate_e      rate_seen_q;
  mode_e      mode_q;
  logic       refused_q;

  logic       strobe;
  logic       supported;
  logic       change;
  logic       refuse;

  // ==========================================================================
  // Strobe counter
  // ==========================================================================

  assign count_mask = 2'((3'd1 << strobe_shift(rate_q, ApBuild)) - 3'd1);

  // The strobe register holds 1 in reset, so the first cycle out of reset is
  // a strobe cycle. It leaves ungated, and every flop it reaches is in reset
  // with it.
  assign strobe    = run_i && strobe_q;
  assign supported = rate_supported(rate_i, ApBuild);
  assign change    = strobe && supported && (rate_i != rate_q);
  assign refuse    = strobe && !supported && (rate_i != rate_seen_q);

  always_comb begin
    if (flush_q || change) begin
      count_d = '0;
    end else begin
      count_d = (count_q + 2'd1) & count_mask;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  // The flush cycle still runs at the old rate. The new one waits in the
  // last sampled value and is taken over at the end of the flush cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      flush_q     <= 1'b0;
      strobe_q    <= 1'b1;
      rate_q      <= ResetRate;
      rate_seen_q <= ResetRate;
      mode_q      <= ModeOff;
      refused_q   <= 1'b0;
    end else begin
      count_q   <= count_d;
      flush_q   <= change;
      strobe_q  <= (count_d == '0) && !change;
      refused_q <= refuse;
      if (strobe) begin
        rate_seen_q <= rate_i;
        mode_q      <= mode_i;
      end
      if (flush_q) begin
        rate_q <= rate_seen_q;
      end
    end
  end

  assign ctrl_o.strobe  = strobe_q;
  assign ctrl_o.flush   = flush_q;
  assign ctrl_o.rate    = rate_q;
  assign ctrl_o.mode    = mode_q;
  assign rate_refused_o = refused_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_flush_not_strobe, flush_q |-> !strobe, clk_i, rst_ni)
  `DK_ASSERT(a_strobe_after_flush, flush_q |=> strobe, clk_i, rst_ni)
  `DK_ASSERT(a_rate_supported, rate_supported(rate_q, ApBuild), clk_i, rst_ni)
  `DK_ASSERT(a_count_in_period, (count_q & ~count_mask) == '0, clk_i, rst_ni)
  `DK_ASSERT(a_strobe_on_zero, strobe == ((count_q == '0) && !flush_q), clk_i, rst_ni)

endmodule
