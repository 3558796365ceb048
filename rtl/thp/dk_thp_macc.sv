// ============================================================================
// dk_thp_macc.sv : precoder products and addends in carry-save form
// ============================================================================

`include "dk_assert.svh"

module dk_thp_macc #(
  parameter int unsigned Products = 1,
  parameter int unsigned Addends  = 1,
  parameter int unsigned CWidth   = 21,
  parameter int unsigned Width    = 36
) (
  // fed-back values as 64 code + frac + half, code and frac signed
  input  logic [Products-1:0][CWidth-1:0] coef_i,
  input  logic [Products-1:0][       9:0] code_i,
  input  logic [Products-1:0][       5:0] frac_i,
  input  logic [Products-1:0]             half_i,
  input  logic [   Width-1:0]             addend_i[Addends > 0 ? Addends : 1],
  output logic [   Width-1:0]             sum_o,
  output logic [   Width-1:0]             carry_o
);

  // ==========================================================================
  // Radix-4 Booth rows
  // ==========================================================================

  // Five digits of the code at weights 64 to 2^14 and three of the fraction
  // at weights 1 to 16 never share a bit position, so one row holds the
  // negation ones of a product. The half bit adds the coefficient once more.
  localparam int unsigned CodeDigits = 5;
  localparam int unsigned FracDigits = 3;
  localparam int unsigned Rows = CodeDigits + FracDigits + 2;
  localparam int unsigned Operands = Products * Rows + Addends;

  typedef logic [Width-1:0] row_t;

  row_t ops[Operands];

  function automatic row_t booth_row(input logic [CWidth-1:0] coef, input logic [2:0] bits,
                                     input int unsigned shift);
    logic one;
    logic two;
    row_t magnitude;
    one = bits[1] ^ bits[0];
    two = (bits[2] ^ bits[1]) && !(bits[1] ^ bits[0]);
    magnitude = '0;
    if (one) begin
      magnitude = row_t'($signed(coef));
    end else if (two) begin
      magnitude = row_t'($signed(coef)) << 1;
    end
    return (magnitude ^ {Width{bits[2]}}) << shift;
  endfunction

  for (genvar p = 0; p < Products; p++) begin : g_product
    logic [2*CodeDigits:0] code_ext;
    logic [2*FracDigits:0] frac_ext;
    row_t                  neg_row;

    assign code_ext = {code_i[p], 1'b0};
    assign frac_ext = {frac_i[p], 1'b0};

    for (genvar d = 0; d < CodeDigits; d++) begin : g_code
      assign ops[p*Rows+d] = booth_row(coef_i[p], code_ext[2*d+:3], 6 + 2 * d);
    end

    for (genvar d = 0; d < FracDigits; d++) begin : g_frac
      assign ops[p*Rows+CodeDigits+d] = booth_row(coef_i[p], frac_ext[2*d+:3], 2 * d);
    end

    always_comb begin
      neg_row = '0;
      for (int d = 0; d < CodeDigits; d++) begin
        neg_row[6+2*d] = code_ext[2*d+2];
      end
      for (int d = 0; d < FracDigits; d++) begin
        neg_row[2*d] = frac_ext[2*d+2];
      end
    end

    assign ops[p*Rows+CodeDigits+FracDigits]   = half_i[p] ? row_t'($signed(coef_i[p])) : '0;
    assign ops[p*Rows+CodeDigits+FracDigits+1] = neg_row;
  end

  for (genvar a = 0; a < Addends; a++) begin : g_addend
    assign ops[Products*Rows+a] = addend_i[a];
  end

  if (Addends == 0) begin : g_no_addend
    logic unused_addend;
    assign unused_addend = ^addend_i[0];
  end

  // ==========================================================================
  // Reduction
  // ==========================================================================

  dk_csa_comb #(
    .Operands(Operands),
    .Width   (Width)
  ) u_reduce (
    .operand_i(ops),
    .sum_o    (sum_o),
    .carry_o  (carry_o)
  );

endmodule
