// ============================================================================
// dk_fv_secded.sv : SECDED encode, bit errors and decode harness
// ============================================================================

`include "dk_fv.svh"

module dk_fv_secded
  import dk_pkg::*;
  import dk_ckpt_pkg::*;
(
  input  logic       [CkptDataWidth-1:0] data_i,
  input  logic       [ CkptBitWidth-1:0] bit_a_i,
  input  logic       [ CkptBitWidth-1:0] bit_b_i,
  output logic       [CkptCodeWidth-1:0] code_o,
  output logic       [CkptCodeWidth-1:0] error_o,
  output ckpt_word_t                     word_o,
  output logic       [CkptDataWidth-1:0] data_o,
  output logic                           clean_o,
  output logic                           single_o,
  output logic                           double_o
);

  localparam int unsigned LastPosition = CkptCodeWidth - 1;

  typedef logic [CkptDataWidth-1:0][SyndromeWidth-1:0] table_t;

  // ==========================================================================
  // Code of the specification
  // ==========================================================================

  // q(i): the i-th integer from 3 up that is not a power of two
  function automatic table_t spec_positions();
    table_t      positions;
    int unsigned value;
    value = 3;
    for (int unsigned i = 0; i < CkptDataWidth; i++) begin
      while ($countones(value) == 1) value++;
      positions[i] = SyndromeWidth'(value);
      value++;
    end
    return positions;
  endfunction

  localparam table_t Positions = spec_positions();

  logic [CkptCodeWidth-1:0] spec_code;

  always_comb begin
    spec_code                    = '0;
    spec_code[CkptDataWidth-1:0] = data_i;
    for (int unsigned i = 0; i < CkptDataWidth; i++) begin
      for (int unsigned j = 0; j < SyndromeWidth; j++) begin
        if (Positions[i][j]) spec_code[CkptDataWidth+j] ^= data_i[i];
      end
    end
    spec_code[LastPosition] = ^spec_code[LastPosition-1:0];
  end

  // ==========================================================================
  // Encoder, bit errors, decoder and correction
  // ==========================================================================

  logic [CkptCodeWidth-1:0] received;
  logic                     hit_a;
  logic                     hit_b;

  dk_ckpt_enc u_enc (
    .data_i(data_i),
    .code_o(code_o)
  );

  // a position above 38 inverts nothing, and equal positions cancel
  assign hit_a = bit_a_i <= CkptBitWidth'(LastPosition);
  assign hit_b = bit_b_i <= CkptBitWidth'(LastPosition);
  assign error_o = (hit_a ? CkptCodeWidth'(1) << bit_a_i : '0)
                 ^ (hit_b ? CkptCodeWidth'(1) << bit_b_i : '0);
  assign received = code_o ^ error_o;

  dk_ckpt_dec u_dec (
    .code_i(received),
    .word_o(word_o)
  );

  dk_ckpt_fix u_fix (
    .word_i(word_o),
    .data_o(data_o)
  );

  assign clean_o  = error_o == '0;
  assign single_o = $countones(error_o) == 1;
  assign double_o = $countones(error_o) == 2;

  // ==========================================================================
  // Syndrome of a single error
  // ==========================================================================

  // 0 for the overall parity bit, 2^j for check bit j, q(i) for data bit i
  logic [SyndromeWidth-1:0] single_syndrome;

  always_comb begin
    single_syndrome = '0;
    for (int unsigned i = 0; i < CkptDataWidth; i++) begin
      if (error_o[i]) single_syndrome = Positions[i];
    end
    for (int unsigned j = 0; j < SyndromeWidth; j++) begin
      if (error_o[CkptDataWidth+j]) single_syndrome = SyndromeWidth'(1) << j;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign clean_ok  = (data_o == data_i) && !word_o.corrected && !word_o.uncorrectable
                  && (word_o.syndrome == '0);
  assign single_ok = (data_o == data_i) && word_o.corrected && !word_o.uncorrectable
                  && (word_o.syndrome == single_syndrome);
  assign double_ok = word_o.uncorrectable && !word_o.corrected;

  `DK_FV_CHECK(p_codeword, code_o == spec_code)
  `DK_FV_CHECK(p_clean, !clean_o || clean_ok)
  `DK_FV_CHECK(p_single, !single_o || single_ok)
  `DK_FV_CHECK(p_double, !double_o || double_ok)

endmodule
