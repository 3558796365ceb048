// ============================================================================
// tb_fv_secded.sv : random SECDED words and bit errors with SVA
// ============================================================================

`include "dk_assert.svh"

module tb_fv_secded;
  import dk_pkg::*;
  import dk_ckpt_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic                           clk = 1'b0;
  logic       [CkptDataWidth-1:0] data;
  logic       [ CkptBitWidth-1:0] bit_a;
  logic       [ CkptBitWidth-1:0] bit_b;
  logic       [CkptCodeWidth-1:0] code;
  logic       [CkptCodeWidth-1:0] error;
  ckpt_word_t                     word;
  logic       [CkptDataWidth-1:0] data_out;
  logic                           clean;
  logic                           single;
  logic                           double;

  dk_fv_secded u_dut (
    .data_i  (data),
    .bit_a_i (bit_a),
    .bit_b_i (bit_b),
    .code_o  (code),
    .error_o (error),
    .word_o  (word),
    .data_o  (data_out),
    .clean_o (clean),
    .single_o(single),
    .double_o(double)
  );

  always #1 clk = !clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    data  = '0;
    bit_a = '1;
    bit_b = '1;
    repeat (Cycles) begin
      @(negedge clk);
      data  = $urandom;
      bit_a = CkptBitWidth'($urandom);
      bit_b = CkptBitWidth'($urandom);
    end
    @(negedge clk);
    report();
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // code of section 14.3 and the syndrome of a single error
  logic [CkptCodeWidth-1:0] expect_code;
  logic [SyndromeWidth-1:0] expect_syndrome;
  logic                     kept;

  assign kept = data_out == data;

  always_comb begin
    int unsigned position;
    expect_code     = CkptCodeWidth'(data);
    expect_syndrome = '0;
    position        = 2;
    for (int unsigned i = 0; i < CkptDataWidth; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < SyndromeWidth; j++) begin
        if (position[j]) expect_code[CkptDataWidth+j] ^= data[i];
      end
      if (error[i]) expect_syndrome = SyndromeWidth'(position);
    end
    for (int unsigned j = 0; j < SyndromeWidth; j++) begin
      if (error[CkptDataWidth+j]) expect_syndrome = SyndromeWidth'(1) << j;
    end
    expect_code[CkptCodeWidth-1] = ^expect_code[CkptCodeWidth-2:0];
  end

  `DK_ASSERT_ALWAYS(a_codeword, code == expect_code, clk)
  `DK_ASSERT_ALWAYS(
      a_clean, clean |-> kept && !word.corrected && !word.uncorrectable && (word.syndrome == '0),
      clk)
  `DK_ASSERT_ALWAYS(
      a_single,
      single |-> kept && word.corrected && !word.uncorrectable && (word.syndrome == expect_syndrome),
      clk)
  `DK_ASSERT_ALWAYS(a_double, double |-> word.uncorrectable && !word.corrected, clk)
  `DK_ASSERT_ALWAYS(a_weight, $onehot({clean, single, double}), clk)

  // ==========================================================================
  // Exercise counts
  // ==========================================================================

  int unsigned clean_hits;
  int unsigned double_hits;
  int unsigned single_hits [CkptCodeWidth];

  always @(posedge clk) begin
    if (clean) clean_hits++;
    if (double) double_hits++;
    for (int unsigned b = 0; b < CkptCodeWidth; b++) begin
      if (single && error[b]) single_hits[b]++;
    end
  end

  task automatic report();
    int unsigned missed;
    missed = 0;
    for (int unsigned b = 0; b < CkptCodeWidth; b++) begin
      if (single_hits[b] == 0) missed++;
    end
    $display("secded sim: seed %0d, %0d cycles, %0d clean, %0d double", seed, Cycles, clean_hits,
             double_hits);
    $display("secded sim: single errors hit %0d of %0d positions", CkptCodeWidth - missed,
             CkptCodeWidth);
    if ((clean_hits == 0) || (double_hits == 0) || (missed != 0)) $fatal(1, "secded sim: FAIL");
    $finish;
  endtask

endmodule
