// ============================================================================
// dk_export.sv : export stream of the DFE taps to the partner
// ============================================================================

`include "dk_assert.svh"

module dk_export
  import dk_pkg::*;
(
  input logic                                                clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic                                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic                                                strobe_i,
  input logic                                                flush_i,
  input mode_e                                               mode_i,
  input logic                                                start_i,
  input logic  [NumPairs-1:0][DfeTaps-1:0][DfeFiltWidth-1:0] dfe_taps_i,

  output logic                    ex_valid_o,
  input  logic                    ex_ready_i,
  output logic [             1:0] ex_pair_o,
  output logic [             5:0] ex_tap_o,
  output logic [ThpCoefWidth-1:0] ex_coef_o,
  output logic                    ex_last_o,

  output exp_evt_t evt_o,
  output logic     active_o,
  output logic     done_o,
  output logic     aborted_o,
  output logic     limited_o
);

  localparam int unsigned PairWidth = 2;
  localparam int unsigned TapWidth = 6;
  localparam int unsigned IndexWidth = $clog2(DfeTaps);
  localparam int unsigned LastPair = NumPairs - 1;
  localparam int unsigned LastIndex = DfeTaps - 1;
  localparam int unsigned Words = NumPairs * DfeTaps;

  // tap 1 is limited to |b1| < 2 in Q3.13
  localparam logic signed [ThpCoefWidth-1:0] Tap1Max = 16'sd16383;
  localparam logic signed [ThpCoefWidth-1:0] Tap1Min = -16'sd16383;

  // ==========================================================================
  // Word sequence
  // ==========================================================================

  logic                           valid_q;
  logic        [   PairWidth-1:0] pair_q;
  logic        [    TapWidth-1:0] tap_q;
  logic signed [ThpCoefWidth-1:0] coef_q;
  logic                           last_q;

  // the word loaded next, pair 0 tap 1 while idle
  logic        [   PairWidth-1:0] next_pair_q;
  logic        [  IndexWidth-1:0] next_index_q;

  logic                           transfer;
  logic                           finish;
  logic                           abort;
  logic                           advance;
  logic                           load;
  logic                           next_last;
  logic                           start_drop;
  logic                           leave;

  // A flush ends the export like a strobe leaving TRAIN, because the next
  // attempt initializes the taps and a set of the old rate is of no use.
  assign leave = (strobe_i && (mode_i != ModeTrain)) || flush_i;

  assign transfer = valid_q && ex_ready_i;
  assign finish = transfer && last_q;
  // a start in a leaving cycle aborts before its first word
  assign start_drop = start_i && leave;
  assign abort = (valid_q && leave && !finish) || start_drop;
  assign advance = transfer && !last_q && !abort;
  assign load = (start_i && !start_drop) || advance;
  assign next_last = (next_pair_q == PairWidth'(LastPair))
                  && (next_index_q == IndexWidth'(LastIndex));

  // ==========================================================================
  // Coefficient select and tap 1 limit
  // ==========================================================================

  logic signed [ThpCoefWidth-1:0] tap_value;
  logic signed [ThpCoefWidth-1:0] word_coef;
  logic                           word_limited;

  assign tap_value = dfe_taps_i[next_pair_q][next_index_q];

  always_comb begin
    word_coef    = tap_value;
    word_limited = 1'b0;
    if (next_index_q == '0) begin
      if (tap_value > Tap1Max) begin
        word_coef    = Tap1Max;
        word_limited = 1'b1;
      end else if (tap_value < Tap1Min) begin
        word_coef    = Tap1Min;
        word_limited = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Port registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      pair_q       <= '0;
      tap_q        <= '0;
      coef_q       <= '0;
      last_q       <= 1'b0;
      next_pair_q  <= '0;
      next_index_q <= '0;
    end else begin
      if (load) begin
        valid_q <= 1'b1;
        pair_q  <= next_pair_q;
        tap_q   <= TapWidth'(next_index_q) + TapWidth'(1);
        coef_q  <= word_coef;
        last_q  <= next_last;
        if (next_index_q == IndexWidth'(LastIndex)) begin
          next_pair_q  <= next_pair_q + PairWidth'(1);
          next_index_q <= '0;
        end else begin
          next_index_q <= next_index_q + IndexWidth'(1);
        end
      end else if (finish || abort) begin
        valid_q      <= 1'b0;
        pair_q       <= '0;
        tap_q        <= '0;
        coef_q       <= '0;
        last_q       <= 1'b0;
        next_pair_q  <= '0;
        next_index_q <= '0;
      end
    end
  end

  assign ex_valid_o = valid_q;
  assign ex_pair_o  = pair_q;
  assign ex_tap_o   = tap_q;
  assign ex_coef_o  = coef_q;
  assign ex_last_o  = last_q;

  logic [PairWidth+TapWidth+ThpCoefWidth:0] word_q;
  assign word_q = {pair_q, tap_q, coef_q, last_q};

  // ==========================================================================
  // Events and status
  // ==========================================================================

  // A limited word raises its event in the cycle after it first appears on
  // the port, so the flag waits one cycle beside the word.
  logic     limit_word_q;
  exp_evt_t evt_q;
  logic     done_q;
  logic     aborted_q;
  logic     limited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_word_q <= 1'b0;
      evt_q        <= '0;
      done_q       <= 1'b0;
      aborted_q    <= 1'b0;
      limited_q    <= 1'b0;
    end else begin
      limit_word_q  <= load && word_limited;
      evt_q         <= '0;
      evt_q.done    <= finish;
      evt_q.aborted <= abort;
      evt_q.limit   <= limit_word_q;

      if (start_i) begin
        done_q    <= 1'b0;
        aborted_q <= 1'b0;
      end else begin
        done_q    <= done_q || evt_q.done;
        aborted_q <= aborted_q || evt_q.aborted;
      end
      limited_q <= limited_q || evt_q.limit;
    end
  end

  assign evt_o     = evt_q;
  assign active_o  = valid_q;
  assign done_o    = done_q;
  assign aborted_o = aborted_q;
  assign limited_o = limited_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Transfers counted since the start give the word that must be on the
  // port, so a lost or repeated word fails here.
  logic [$clog2(Words+1)-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (start_i) begin
      sent_q <= '0;
    end else if (transfer) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  `DK_ASSERT(a_word_in_order, transfer |-> (32'(pair_q) * DfeTaps + 32'(tap_q) - 1 == 32'(sent_q)),
             clk_i, rst_ni)
  `DK_ASSERT(a_finish_after_all, finish |-> (32'(sent_q) == Words - 1), clk_i, rst_ni)
`endif

  `DK_ASSERT(a_word_held, (valid_q && !ex_ready_i && !abort) |=> valid_q && $stable(word_q), clk_i,
             rst_ni)
  `DK_ASSERT(a_start_when_idle, start_i |-> !valid_q, clk_i, rst_ni)
  `DK_ASSERT(
      a_last_is_final_word,
      valid_q |-> (last_q == ((pair_q == PairWidth'(LastPair)) && (tap_q == TapWidth'(DfeTaps)))),
      clk_i, rst_ni)
  `DK_ASSERT(a_tap_in_range, valid_q |-> (tap_q >= 1) && (tap_q <= TapWidth'(DfeTaps)), clk_i,
             rst_ni)
  `DK_ASSERT(a_tap1_limited,
             (valid_q && (tap_q == 1)) |-> (coef_q >= Tap1Min) && (coef_q <= Tap1Max), clk_i,
             rst_ni)
  `DK_ASSERT(a_one_outcome, !(evt_q.done && evt_q.aborted), clk_i, rst_ni)
  `DK_ASSERT(a_flush_ends_export, flush_i |=> !valid_q, clk_i, rst_ni)
  `DK_ASSERT(a_flush_not_strobe, !(flush_i && strobe_i), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_port_known, {ex_valid_o, ex_pair_o, ex_tap_o, ex_coef_o, ex_last_o}, clk_i,
                   rst_ni)

endmodule
