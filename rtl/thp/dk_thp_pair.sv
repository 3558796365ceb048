// ============================================================================
// dk_thp_pair.sv : precoder recursion and output stages of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_thp_pair
  import dk_pkg::*;
#(
  parameter int unsigned Lanes     = 2,
  parameter int unsigned LookFrac  = 16,
  parameter int unsigned CWidth    = 21,
  parameter int unsigned N2Width   = 13,
  parameter int unsigned Taps      = ThpTaps,
  localparam int unsigned LookTaps = Taps + 2,
  localparam int unsigned AccTaps  = LookTaps - Lanes
) (
  input  logic                                   clk_i,
  // the assertion macros also sample the reset, in disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                   flush_i,

  // live set load at a DATA entry
  input  logic                                   load_i,
  input  logic                                   load_ready_i,
  input  logic [ThpCoefWidth-1:0]                prep_b1_i,
  input  logic [N2Width-1:0]                     prep_n2_i,
  input  logic [LookTaps:2][CWidth-1:0]          prep_c_i,

  // mapped vector, one clock before the recursion
  input  logic                                   valid_i,
  input  logic                                   data_i,
  input  logic [Lanes-1:0][4:0]                  level_i,
  input  logic [Lanes-1:0][DacWidth-1:0]         bypass_i,

  // output stages
  input  logic                                   dac_load_i,
  input  logic                                   dac_late_i,
  output logic [Lanes-1:0][DacWidth-1:0]         hist_code_o,
  output logic [Lanes-1:0][DacWidth-1:0]         dac_code_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  // every precoder sum is taken modulo 2^36, units of 2^-27 level
  localparam int unsigned LevelShift = LookFrac + 11;
  localparam int unsigned DacShift  = LevelShift - 5;
  localparam int unsigned SumWidth  = DacShift + 14;
  localparam int unsigned FineShift = LookFrac;
  localparam int unsigned FineBits  = DacShift - FineShift;
  localparam int unsigned OffShift  = DacShift - 3;
  localparam int unsigned CoefShift = LevelShift - ThpCoefFrac;
  localparam int unsigned OffWidth  = SumWidth - OffShift;
  localparam int unsigned FoldCount = 16;
  localparam int unsigned IdxCount  = 32;
  localparam int unsigned LateDepth = 3;

  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [OffWidth-1:0] off_t;
  typedef logic [4:0]          fold_idx_t;  // R[13:9], W = idx[4:1] + idx[0]

  // fed-back value Xf = 64 X + frac + half, kept unadded
  typedef struct packed {
    logic [DacWidth-1:0] code;
    logic [FineBits-1:0] frac;   // U[21:16] - 32, signed
    logic                half;   // U[15]
  } fine_t;

  // Xf from the low bits of the biased sum, whose top bits give X
  function automatic fine_t fine_of(input logic [DacWidth-1:0] code,
                                    input logic [DacShift-1:FineShift-1] low);
    fine_t fine;
    fine.code = code;
    fine.frac = {~low[DacShift-1], low[DacShift-2:FineShift]};
    fine.half = low[FineShift-1];
    return fine;
  endfunction

  function automatic sum_t level_product(input logic [ThpCoefWidth-1:0] coef,
                                         input logic [5:0] level);
    return sum_t'($signed(coef) * $signed(level)) << CoefShift;
  endfunction

  function automatic sum_t n2_product(input logic [N2Width-1:0] n2,
                                      input logic [4:0] level);
    return sum_t'($signed({1'b0, n2}) * $signed(level)) << CoefShift;
  endfunction

  function automatic logic [3:0] fold_of(input fold_idx_t idx);
    return idx[4:1] + 4'(idx[0]);
  endfunction

  // ==========================================================================
  // Live set
  // ==========================================================================

  // Every Ck product is subtracted, so the live set holds -Ck and the
  // products are added.
  logic [ThpCoefWidth-1:0]       b1_q;
  logic [N2Width-1:0]            n2_q;
  logic [LookTaps:2][CWidth-1:0] c_q;
  logic [LookTaps:2][CWidth-1:0] c_neg;

  for (genvar k = 2; k <= LookTaps; k++) begin : g_neg
    assign c_neg[k] = -prep_c_i[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_q <= '0;
      n2_q <= '0;
      c_q  <= '0;
    end else if (load_i) begin
      b1_q <= load_ready_i ? prep_b1_i : '0;
      n2_q <= load_ready_i ? prep_n2_i : '0;
      c_q  <= load_ready_i ? c_neg : '0;
    end
  end

  // fold-count multiples of B1 and -N2, placed at OffShift
  off_t [FoldCount-1:0] off_b1;
  off_t [FoldCount-1:0] off_n2;

  for (genvar w = 0; w < FoldCount; w++) begin : g_off
    localparam int FoldValue = (w >= FoldCount / 2) ? w - FoldCount : w;
    localparam logic signed [5:0] Fold    = 6'(FoldValue);
    localparam logic signed [5:0] NegFold = 6'(-FoldValue);
    assign off_b1[w] = off_t'($signed(b1_q) * Fold);
    assign off_n2[w] = off_t'($signed({1'b0, n2_q}) * NegFold);
  end

  function automatic sum_t off_of(input off_t off);
    return {off, OffShift'(0)};
  endfunction

  // ==========================================================================
  // Recursion state
  // ==========================================================================

  // E = a - 32 W, so the B1 and N2 terms split into level products, formed a
  // clock ahead, and fold-count multiples picked by the registered fold
  // index. The only products left in the loop are C2 and C3 with the newest
  // fed-back values. The sums carry the DAC rounding bias, so R is their top
  // bits and the fine rounding of Xf moves into its frac and half fields.
  //
  // Older outputs reach the loop through two registers per tap. prod_q holds
  // the products of the previous vector's outputs, formed while the loop runs,
  // and acc_q everything older. A vector's sum acc_q + prod_q is one clock
  // late against the direct form, so no multiplier feeds an adder in the same
  // clock. For the newest vector acc_q is folded into the level terms, and the
  // loop adds prod_q itself.

  // Xf and fold index of the last two symbols, newest first
  fine_t [1:0]        x_q;
  fold_idx_t [1:0]    idx_q;

  // contributions of older outputs to the next symbols
  sum_t [AccTaps-1:0] acc_q;
  sum_t [AccTaps-1:0] acc_d;
  sum_t [AccTaps-1:0] prod_q;
  sum_t [AccTaps-1:0] prod_d;

  logic               s3_valid_q;
  logic               s3_data_q;

  // ==========================================================================
  // Level terms, one clock ahead
  // ==========================================================================

  // levels of the last two symbols before the vector, newest first, zero
  // outside DATA
  logic [1:0][4:0] prev_q;
  logic [1:0][4:0] prev_d;

  sum_t [Lanes-1:0] pre_d;

  for (genvar l = 0; l < Lanes; l++) begin : g_pre
    logic [4:0]          level_m1;
    logic [4:0]          level_m2;
    logic [5:0]          level_neg;
    sum_t                older;
    sum_t                older_prod;
    logic [SumWidth-1:0] pre_ops [5];
    logic [SumWidth-1:0] pre_sum;
    logic [SumWidth-1:0] pre_carry;

    if (l == 0) begin : g_first
      assign level_m1 = prev_q[0];
      assign level_m2 = prev_q[1];
    end else begin : g_second
      assign level_m1 = level_i[0];
      assign level_m2 = prev_q[0];
    end

    // the accumulator as it stands after this clock's step, if any
    always_comb begin
      older      = acc_q[l];
      older_prod = '0;
      if (s3_valid_q) begin
        older      = s3_data_q ? acc_q[l+Lanes] : '0;
        older_prod = s3_data_q ? prod_q[l+Lanes] : '0;
      end
    end

    // level and DAC rounding bias share a word, they never overlap
    assign level_neg  = -{level_m1[4], level_m1};
    assign pre_ops[0] = (sum_t'($signed(level_i[l])) << LevelShift) | (sum_t'(1) << (DacShift - 1));
    assign pre_ops[1] = level_product(b1_q, level_neg);
    assign pre_ops[2] = n2_product(n2_q, level_m2);
    assign pre_ops[3] = older;
    assign pre_ops[4] = older_prod;

    dk_csa_comb #(
      .Operands (5),
      .Width    (SumWidth)
    ) u_pre (
      .operand_i (pre_ops),
      .sum_o     (pre_sum),
      .carry_o   (pre_carry)
    );

    assign pre_d[l] = pre_sum + pre_carry;
  end

  if (Lanes == 2) begin : g_prev_two
    assign prev_d = {level_i[0], level_i[1]};
  end else begin : g_prev_one
    assign prev_d = {prev_q[0], level_i[0]};
  end

  sum_t [Lanes-1:0]               s3_pre_q;
  logic [Lanes-1:0][DacWidth-1:0] s3_bypass_q;
  logic [Lanes-1:0][4:0]          s3_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q      <= '0;
      s3_valid_q  <= 1'b0;
      s3_data_q   <= 1'b0;
      s3_pre_q    <= '0;
      s3_bypass_q <= '0;
      s3_level_q  <= '0;
    end else if (flush_i) begin
      prev_q      <= '0;
      s3_valid_q  <= 1'b0;
      s3_data_q   <= 1'b0;
    end else begin
      s3_valid_q <= valid_i;
      if (valid_i) begin
        prev_q      <= data_i ? prev_d : '0;
        s3_data_q   <= data_i;
        s3_pre_q    <= pre_d;
        s3_bypass_q <= bypass_i;
        s3_level_q  <= level_i;
      end
    end
  end

  // ==========================================================================
  // Recursion
  // ==========================================================================

  fine_t [Lanes-1:0]     x_new;
  fold_idx_t [Lanes-1:0] idx_new;

  off_t [IdxCount-1:0] off_b1_idx;
  for (genvar t = 0; t < IdxCount; t++) begin : g_off_idx
    localparam fold_idx_t Idx = fold_idx_t'(t);
    localparam int unsigned Fold = (int'(Idx[4:1]) + int'(Idx[0])) % FoldCount;
    assign off_b1_idx[t] = off_b1[Fold];
  end

  sum_t        u0;
  logic [13:0] r0;
  fine_t       fine0;

  if (Lanes == 2) begin : g_loop_two

    localparam int unsigned HighWidth = SumWidth - OffShift;

    logic [SumWidth-1:0]                  u0_sum;
    logic [SumWidth-1:0]                  u0_carry;
    logic [SumWidth-1:0]                  base1_sum;
    logic [SumWidth-1:0]                  base1_carry;
    logic [OffShift:0]                    low1;
    off_t [IdxCount-1:0]                  cand1;
    off_t                                 sel1;
    logic [SumWidth-1:0]                  u0_ops [4];
    logic [SumWidth-1:0]                  base1_ops [3];

    // lane 0: newest history product inside the loop
    assign u0_ops[0] = s3_pre_q[0];
    assign u0_ops[1] = prod_q[0];
    assign u0_ops[2] = off_of(off_b1_idx[idx_q[0]]);
    assign u0_ops[3] = off_of(off_n2[fold_of(idx_q[1])]);

    dk_thp_macc #(
      .Products (1),
      .Addends  (4),
      .CWidth   (CWidth),
      .Width    (SumWidth)
    ) u_macc0 (
      .coef_i   (c_q[2]),
      .code_i   (x_q[1].code),
      .frac_i   (x_q[1].frac),
      .half_i   (x_q[1].half),
      .addend_i (u0_ops),
      .sum_o    (u0_sum),
      .carry_o  (u0_carry)
    );

    assign u0    = u0_sum + u0_carry;
    assign r0    = u0[SumWidth-1:DacShift];
    assign fine0 = fine_of(r0[9:0], u0[DacShift-1:FineShift-1]);

    // lane 1: one candidate per fold count of lane 0
    assign base1_ops[0] = s3_pre_q[1];
    assign base1_ops[1] = prod_q[1];
    assign base1_ops[2] = off_of(off_n2[fold_of(idx_q[0])]);

    dk_thp_macc #(
      .Products (2),
      .Addends  (3),
      .CWidth   (CWidth),
      .Width    (SumWidth)
    ) u_macc1 (
      .coef_i   ({c_q[3], c_q[2]}),
      .code_i   ({x_q[1].code, x_q[0].code}),
      .frac_i   ({x_q[1].frac, x_q[0].frac}),
      .half_i   ({x_q[1].half, x_q[0].half}),
      .addend_i (base1_ops),
      .sum_o    (base1_sum),
      .carry_o  (base1_carry)
    );

    // The candidates take the carry-save high part with the carry out of the
    // low part, so no full-width add precedes them.
    assign low1 = {1'b0, base1_sum[OffShift-1:0]} + {1'b0, base1_carry[OffShift-1:0]};

    for (genvar t = 0; t < IdxCount; t++) begin : g_cand
      off_t high_sum;
      off_t high_carry;

      assign high_sum   = base1_sum[SumWidth-1:OffShift] ^ base1_carry[SumWidth-1:OffShift]
                        ^ off_b1_idx[t];
      assign high_carry = {(base1_sum[SumWidth-2:OffShift] & base1_carry[SumWidth-2:OffShift])
                        | (base1_sum[SumWidth-2:OffShift] & off_b1_idx[t][HighWidth-2:0])
                        | (base1_carry[SumWidth-2:OffShift] & off_b1_idx[t][HighWidth-2:0]), 1'b0};
      assign cand1[t]   = high_sum + high_carry + off_t'(low1[OffShift]);
    end

    assign sel1 = cand1[r0[13:9]];

    assign x_new   = {fine_of(sel1[12:3], {sel1[2:0], low1[OffShift-1:FineShift-1]}), fine0};
    assign idx_new = {sel1[16:12], r0[13:9]};

    logic unused_low;
    assign unused_low = ^{u0[FineShift-2:0], low1[FineShift-2:0]};

  end else begin : g_loop_one

    assign u0 = s3_pre_q[0] + prod_q[0]
              + off_of(off_b1_idx[idx_q[0]])
              + off_of(off_n2[fold_of(idx_q[1])]);
    assign r0    = u0[SumWidth-1:DacShift];
    assign fine0 = fine_of(r0[9:0], u0[DacShift-1:FineShift-1]);

    assign x_new   = fine0;
    assign idx_new = r0[13:9];

    logic unused_low;
    assign unused_low = ^u0[FineShift-2:0];

  end

  // products of the previous vector's outputs, and the older sums one clock on
  for (genvar j = 0; j < AccTaps; j++) begin : g_acc
    localparam int unsigned First    = j + Lanes + 1;
    localparam int unsigned Products = (Lanes == 2 && First < LookTaps) ? 2 : 1;

    logic [Products-1:0][CWidth-1:0] coef;
    logic [Products-1:0][9:0]        code;
    logic [Products-1:0][5:0]        frac;
    logic [Products-1:0]             half;
    logic [SumWidth-1:0]             none [1];
    logic [SumWidth-1:0]             prod_sum;
    logic [SumWidth-1:0]             prod_carry;

    if (j + Lanes < AccTaps) begin : g_shift
      assign acc_d[j] = acc_q[j + Lanes] + prod_q[j + Lanes];
    end else begin : g_tail
      assign acc_d[j] = '0;
    end

    // tap First with the newest output, tap First + 1 with the one before
    for (genvar i = 0; i < Products; i++) begin : g_term
      assign coef[i] = c_q[First + i];
      assign code[i] = x_q[i].code;
      assign frac[i] = x_q[i].frac;
      assign half[i] = x_q[i].half;
    end

    assign none[0] = '0;

    dk_thp_macc #(
      .Products (Products),
      .Addends  (0),
      .CWidth   (CWidth),
      .Width    (SumWidth)
    ) u_macc (
      .coef_i   (coef),
      .code_i   (code),
      .frac_i   (frac),
      .half_i   (half),
      .addend_i (none),
      .sum_o    (prod_sum),
      .carry_o  (prod_carry)
    );

    assign prod_d[j] = prod_sum + prod_carry;
  end

  logic [Lanes-1:0][DacWidth-1:0] code_new;
  for (genvar l = 0; l < Lanes; l++) begin : g_code
    assign code_new[l] = s3_data_q ? x_new[l].code : s3_bypass_q[l];
  end

  fine_t [1:0]     x_next;
  fold_idx_t [1:0] idx_next;

  if (Lanes == 2) begin : g_state_two
    assign x_next   = {x_new[0], x_new[1]};
    assign idx_next = {idx_new[0], idx_new[1]};
  end else begin : g_state_one
    assign x_next   = {x_q[0], x_new[0]};
    assign idx_next = {idx_q[0], idx_new[0]};
  end

  logic [Lanes-1:0][DacWidth-1:0] hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q    <= '0;
      idx_q  <= '0;
      acc_q  <= '0;
      prod_q <= '0;
      hist_q <= '0;
    end else if (flush_i) begin
      x_q    <= '0;
      idx_q  <= '0;
      acc_q  <= '0;
      prod_q <= '0;
    end else if (s3_valid_q) begin
      hist_q <= code_new;
      if (s3_data_q) begin
        x_q    <= x_next;
        idx_q  <= idx_next;
        acc_q  <= acc_d;
        prod_q <= prod_d;
      end else begin
        x_q    <= '0;
        idx_q  <= '0;
        acc_q  <= '0;
        prod_q <= '0;
      end
    end
  end

  assign hist_code_o = hist_q;

  // ==========================================================================
  // DAC delay
  // ==========================================================================

  logic [LateDepth-1:0][Lanes-1:0][DacWidth-1:0] late_q;
  logic [Lanes-1:0][DacWidth-1:0]                dac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
      dac_q  <= '0;
    end else begin
      late_q <= {late_q[LateDepth-2:0], hist_q};
      if (dac_load_i) begin
        dac_q <= dac_late_i ? late_q[LateDepth-1] : code_new;
      end
    end
  end

  assign dac_code_o = dac_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // the level terms read the accumulator Lanes taps past the loop
  if (AccTaps < 2 * Lanes) begin : g_taps_check
    $error("dk_thp_pair: the tap count must be at least twice the lane count");
  end

  `DK_ASSERT(a_state_zero_outside_data,
             (s3_valid_q && !s3_data_q) |=> (x_q == '0 && idx_q == '0 && acc_q == '0
                                             && prod_q == '0),
             clk_i, rst_ni)

  // a zero live set passes 32 * a through unchanged, with no fraction
  fine_t [Lanes-1:0] scaled_level;
  for (genvar l = 0; l < Lanes; l++) begin : g_scaled
    assign scaled_level[l] = '{code: {s3_level_q[l], 5'b0}, frac: '0, half: 1'b0};
  end

  `DK_ASSERT(a_zero_set_code,
             (s3_valid_q && s3_data_q && b1_q == '0 && n2_q == '0 && c_q == '0)
               |-> (x_new == scaled_level),
             clk_i, rst_ni)

endmodule
