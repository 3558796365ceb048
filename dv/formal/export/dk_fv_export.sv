// ============================================================================
// dk_fv_export.sv : export stream harness with a word order model
// ============================================================================

`include "dk_fv.svh"

module dk_fv_export
  import dk_pkg::*;
(
  input logic  clk_i,
  input logic  rst_ni,
  input logic  strobe_i,
  input logic  flush_i,
  input mode_e mode_i,
  input logic  start_i,
  input logic  ex_ready_i,

  // DFE taps: each tap holds its own place XOR a free key, so a tap read
  // from a wrong place or a wrong cycle shows
  input  logic [DfeFiltWidth-1:0]                                key_i,
  output logic [    NumPairs-1:0][DfeTaps-1:0][DfeFiltWidth-1:0] dfe_taps_o,

  output logic                        ex_valid_o,
  output logic     [             1:0] ex_pair_o,
  output logic     [             5:0] ex_tap_o,
  output logic     [ThpCoefWidth-1:0] ex_coef_o,
  output logic                        ex_last_o,
  output exp_evt_t                    evt_o,
  output logic                        active_o,

  // model state for the testbench
  output logic run_o,
  output logic abort_o,
  output logic finish_o
);

  localparam int unsigned LastPair = NumPairs - 1;

  localparam logic signed [ThpCoefWidth-1:0] Tap1Max = 16'sd16383;
  localparam logic signed [ThpCoefWidth-1:0] Tap1Min = -16'sd16383;

  // ==========================================================================
  // Export under test
  // ==========================================================================

  // status bits are not part of this proof
  logic done_unused;
  logic aborted_unused;
  logic limited_unused;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    for (genvar k = 0; k < DfeTaps; k++) begin : g_tap
      assign dfe_taps_o[p][k] = key_i ^ DfeFiltWidth'({2'(p), 6'(k)});
    end
  end

  dk_export u_export (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .strobe_i  (strobe_i),
    .flush_i   (flush_i),
    .mode_i    (mode_i),
    .start_i   (start_i),
    .dfe_taps_i(dfe_taps_o),
    .ex_valid_o(ex_valid_o),
    .ex_ready_i(ex_ready_i),
    .ex_pair_o (ex_pair_o),
    .ex_tap_o  (ex_tap_o),
    .ex_coef_o (ex_coef_o),
    .ex_last_o (ex_last_o),
    .evt_o     (evt_o),
    .active_o  (active_o),
    .done_o    (done_unused),
    .aborted_o (aborted_unused),
    .limited_o (limited_unused)
  );

  // ==========================================================================
  // Word order model
  // ==========================================================================

  // run_q: a word is due on the port, pair_q and tap_q: which word
  logic       run_q;
  logic [1:0] pair_q;
  logic [5:0] tap_q;
  logic       leave;
  logic       start_taken;
  logic       transfer;
  logic       last_word;
  logic       finish;
  logic       abort;

  assign leave       = (strobe_i && (mode_i != ModeTrain)) || flush_i;
  assign start_taken = start_i && !leave;
  assign transfer    = run_q && ex_ready_i;
  assign last_word   = (pair_q == 2'(LastPair)) && (tap_q == 6'(DfeTaps));
  assign finish      = transfer && last_word;
  assign abort       = (run_q && leave && !finish) || (start_i && leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      pair_q <= '0;
      tap_q  <= 6'd1;
    end else if (start_taken) begin
      run_q  <= 1'b1;
      pair_q <= '0;
      tap_q  <= 6'd1;
    end else if (finish || abort) begin
      run_q  <= 1'b0;
      pair_q <= '0;
      tap_q  <= 6'd1;
    end else if (transfer) begin
      if (tap_q == 6'(DfeTaps)) begin
        pair_q <= pair_q + 2'd1;
        tap_q  <= 6'd1;
      end else begin
        tap_q <= tap_q + 6'd1;
      end
    end
  end

  assign run_o    = run_q;
  assign abort_o  = abort;
  assign finish_o = finish;

  // ==========================================================================
  // Held word and expected coefficient
  // ==========================================================================

  logic        [            24:0] word;
  logic        [            24:0] word_q;
  logic                           hold_q;
  logic                           finish_q;
  logic                           abort_q;
  logic        [DfeFiltWidth-1:0] key_q;
  logic signed [ThpCoefWidth-1:0] tap_value;
  logic signed [ThpCoefWidth-1:0] expect_coef;

  assign word = {ex_pair_o, ex_tap_o, ex_coef_o, ex_last_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q   <= '0;
      hold_q   <= 1'b0;
      finish_q <= 1'b0;
      abort_q  <= 1'b0;
      key_q    <= '0;
    end else begin
      word_q   <= word;
      hold_q   <= run_q && !ex_ready_i && !abort;
      finish_q <= finish;
      abort_q  <= abort;
      key_q    <= key_i;
    end
  end

  // tap value one cycle back, tap 1 limited to |b1| < 2
  always_comb begin
    tap_value   = key_q ^ DfeFiltWidth'({ex_pair_o, ex_tap_o - 6'd1});
    expect_coef = tap_value;
    if ((ex_tap_o == 6'd1) && (tap_value > Tap1Max)) expect_coef = Tap1Max;
    if ((ex_tap_o == 6'd1) && (tap_value < Tap1Min)) expect_coef = Tap1Min;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // the run begins in reset, no export is started while one runs, and a
  // flush cycle is never a strobe cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  `DK_FV_ASSUME(m_first_reset, !first_q || !rst_ni, clk_i)
  `DK_FV_ASSUME(m_start_idle, !start_i || !run_q, clk_i)
  `DK_FV_ASSUME(m_flush_no_strobe, !(flush_i && strobe_i), clk_i)

  // ==========================================================================
  // Properties
  // ==========================================================================

  // valid from the cycle after a start up to the last transfer or an abort,
  // with no gap between words
  `DK_FV_ASSERT(p_valid, ex_valid_o == run_q, clk_i)

  // every word in pair then tap order, none lost or repeated
  `DK_FV_ASSERT(
      p_order,
      !run_q || ((ex_pair_o == pair_q) && (ex_tap_o == tap_q) && (ex_last_o == last_word)), clk_i)

  `DK_FV_ASSERT(p_idle_zero, run_q || (word == '0), clk_i)

  `DK_FV_ASSERT(p_held, !hold_q || (word == word_q), clk_i)

  // the coefficient of a word is the tap value in the cycle before it first
  // appears, and it is held with the word
  `DK_FV_ASSERT(p_coef, !run_q || hold_q || (ex_coef_o == expect_coef), clk_i)

  `DK_FV_ASSERT(p_events, (evt_o.done == finish_q) && (evt_o.aborted == abort_q), clk_i)

  `DK_FV_ASSERT(p_active, active_o == ex_valid_o, clk_i)

endmodule
