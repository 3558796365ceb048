// ============================================================================
// tb_fv_export.sv : random ready, strobes and modes on the export with SVA
// ============================================================================

`include "dk_assert.svh"

module tb_fv_export;
  import dk_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned LastPair = NumPairs - 1;
  localparam int unsigned Words = NumPairs * DfeTaps;

  localparam logic signed [ThpCoefWidth-1:0] Tap1Max = 16'sd16383;
  localparam logic signed [ThpCoefWidth-1:0] Tap1Min = -16'sd16383;

  typedef logic [NumPairs-1:0][DfeTaps-1:0][DfeFiltWidth-1:0] taps_t;

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        strobe;
  logic                        flush;
  mode_e                       mode;
  logic                        start;
  taps_t                       taps;
  logic                        ex_ready;
  logic     [DfeFiltWidth-1:0] key;
  logic                        ex_valid;
  logic     [             1:0] ex_pair;
  logic     [             5:0] ex_tap;
  logic     [ThpCoefWidth-1:0] ex_coef;
  logic                        ex_last;
  exp_evt_t                    evt;
  logic                        active;
  logic                        run;
  logic                        model_abort;
  logic                        model_finish;

  dk_fv_export u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .strobe_i  (strobe),
    .flush_i   (flush),
    .mode_i    (mode),
    .start_i   (start),
    .ex_ready_i(ex_ready),
    .key_i     (key),
    .dfe_taps_o(taps),
    .ex_valid_o(ex_valid),
    .ex_pair_o (ex_pair),
    .ex_tap_o  (ex_tap),
    .ex_coef_o (ex_coef),
    .ex_last_o (ex_last),
    .evt_o     (evt),
    .active_o  (active),
    .run_o     (run),
    .abort_o   (model_abort),
    .finish_o  (model_finish)
  );

  always #1 clk = !clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned seed;

  // Each export draws its ready density, and an export is left by a mode
  // change at a strobe about once in three runs, so that both ends occur.
  // Flush cycles fall between strobes at random. The last word often meets
  // a strobe that leaves TRAIN or a flush cycle, a rare case with an
  // unbiased draw.
  initial begin
    int unsigned ready_percent;
    int unsigned leave_permille;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n          = 1'b0;
    strobe         = 1'b0;
    flush          = 1'b0;
    mode           = ModeTrain;
    start          = 1'b0;
    key            = '0;
    ex_ready       = 1'b0;
    ready_percent  = 100;
    leave_permille = 0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n  = (cycle >= 2) && ($urandom % 20000 != 0);
      strobe = ($urandom % 4) == 0;
      flush  = !strobe && ($urandom % 400 == 0);
      if (!ex_valid && ($urandom % 8 == 0)) begin
        ready_percent  = 20 + $urandom % 81;
        leave_permille = ($urandom % 3 == 0) ? 4 : 0;
        mode           = ($urandom % 16 == 0) ? ModeData : ModeTrain;
      end else if (strobe && ($urandom % 1000 < leave_permille)) begin
        mode = mode_e'($urandom);
      end else if (ex_valid && ex_last && ($urandom % 4 == 0)) begin
        strobe = 1'b1;
        mode   = ModeQuiet;
      end else if (ex_valid && ex_last && ($urandom % 3 == 0)) begin
        strobe = 1'b0;
        flush  = 1'b1;
      end
      start    = rst_n && !run && ($urandom % 16 == 0);
      ex_ready = ($urandom % 100) < ready_percent;
      key      = DfeFiltWidth'($urandom);
    end
    @(negedge clk);
    report();
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic        [24:0] word;
  logic               leave;
  logic               transfer;
  logic               held;
  logic               successor;
  logic        [ 1:0] pair_q;
  logic        [ 5:0] tap_q;
  taps_t              taps_q;
  int unsigned        sent_q;
  logic        [15:0] expect_coef;

  assign word        = {ex_pair, ex_tap, ex_coef, ex_last};
  assign leave       = (strobe && (mode != ModeTrain)) || flush;
  assign transfer    = ex_valid && ex_ready;
  assign held        = ex_valid && !ex_ready && !leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
      tap_q  <= '0;
      taps_q <= '0;
      sent_q <= 0;
    end else begin
      pair_q <= ex_pair;
      tap_q  <= ex_tap;
      taps_q <= taps;
      if (start) sent_q <= 0;
      else if (transfer) sent_q <= sent_q + 1;
    end
  end

  function automatic logic signed [ThpCoefWidth-1:0] limited(
      input logic [5:0] tap, input logic signed [ThpCoefWidth-1:0] value);
    if ((tap == 6'd1) && (value > Tap1Max)) return Tap1Max;
    if ((tap == 6'd1) && (value < Tap1Min)) return Tap1Min;
    return value;
  endfunction

  // the word after the one of the cycle before, and its coefficient
  assign successor   = (tap_q == 6'(DfeTaps)) ? ((ex_pair == pair_q + 2'd1) && (ex_tap == 6'd1))
                                              : ((ex_pair == pair_q) && (ex_tap == tap_q + 6'd1));
  assign expect_coef = limited(ex_tap, taps_q[ex_pair][ex_tap-6'd1]);

  `DK_ASSERT(a_start, (start && !leave) |=> ex_valid && (ex_pair == 0) && (ex_tap == 1), clk,
             rst_n)
  `DK_ASSERT(a_start_drop, (start && leave) |=> !ex_valid && evt.aborted, clk, rst_n)
  `DK_ASSERT(a_next_word, (transfer && !ex_last && !leave) |=> ex_valid && successor, clk,
             rst_n)
  `DK_ASSERT(a_held, held |=> ex_valid && $stable(word), clk, rst_n)
  `DK_ASSERT(a_finish, (transfer && ex_last) |=> !ex_valid && evt.done && !evt.aborted, clk, rst_n)
  `DK_ASSERT(
      a_abort,
      (ex_valid && leave && !(transfer && ex_last)) |=> !ex_valid && evt.aborted && !evt.done,
      clk, rst_n)
  `DK_ASSERT(a_in_order, transfer |-> (32'(ex_pair) * DfeTaps + 32'(ex_tap) - 1 == sent_q), clk,
             rst_n)
  `DK_ASSERT(a_last,
             ex_valid |-> (ex_last == ((ex_pair == 2'(LastPair)) && (ex_tap == 6'(DfeTaps)))), clk,
             rst_n)
  `DK_ASSERT(a_idle_zero, !ex_valid |-> (word == '0), clk, rst_n)
  `DK_ASSERT(a_rise, $rose(ex_valid) |-> $past(start), clk, rst_n)
  `DK_ASSERT(a_coef, (ex_valid && !$past(held)) |-> (ex_coef == expect_coef), clk, rst_n)
  `DK_ASSERT(a_active, active == ex_valid, clk, rst_n)
  `DK_ASSERT(a_model, ex_valid == run, clk, rst_n)
  `DK_ASSERT_ALWAYS(a_reset, !rst_n |-> (word == '0) && !ex_valid, clk)

  // ==========================================================================
  // Exercise counts
  // ==========================================================================

  int unsigned exports;
  int unsigned completed;
  int unsigned completed_leaving;
  int unsigned completed_flush;
  int unsigned aborted;
  int unsigned flush_aborts;
  int unsigned dropped;
  int unsigned held_cycles;
  int unsigned limited_words;
  int unsigned reset_cuts;

  always @(posedge clk) begin
    if (rst_n && start) exports++;
    if (rst_n && transfer && ex_last) completed++;
    if (rst_n && transfer && ex_last && strobe && (mode != ModeTrain)) completed_leaving++;
    if (rst_n && transfer && ex_last && flush) completed_flush++;
    if (rst_n && ex_valid && leave && !(transfer && ex_last)) aborted++;
    if (rst_n && ex_valid && flush && !(transfer && ex_last)) flush_aborts++;
    if (rst_n && start && leave) dropped++;
    if (rst_n && ex_valid && !ex_ready) held_cycles++;
    if (rst_n && ex_valid && (ex_tap == 1) && ((ex_coef == Tap1Max) || (ex_coef == Tap1Min))) begin
      limited_words++;
    end
    if (!rst_n && $past(ex_valid) && $past(rst_n)) reset_cuts++;
  end

  task automatic report();
    $display("export sim: seed %0d, %0d cycles, %0d starts, %0d completed, %0d aborted", seed,
             Cycles, exports, completed, aborted);
    $display("export sim: %0d dropped at start, %0d held cycles, %0d limited tap 1 words", dropped,
             held_cycles, limited_words);
    $display("export sim: %0d completed at a strobe leaving TRAIN, %0d exports cut by reset",
             completed_leaving, reset_cuts);
    $display("export sim: %0d aborted and %0d completed in a flush cycle", flush_aborts,
             completed_flush);
    if ((completed == 0) || (completed_leaving == 0) || (aborted == 0) || (dropped == 0)
        || (held_cycles == 0) || (limited_words == 0) || (flush_aborts == 0)
        || (completed_flush == 0)) begin
      $fatal(1, "export sim: FAIL");
    end
    $finish;
  endtask

endmodule
