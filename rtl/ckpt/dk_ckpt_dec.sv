// ============================================================================
// dk_ckpt_dec.sv : SECDED syndrome and error class of a RAM word
// ============================================================================

module dk_ckpt_dec
  import dk_pkg::*;
  import dk_ckpt_pkg::*;
(
  input  logic       [CkptCodeWidth-1:0] code_i,
  output ckpt_word_t                     word_o
);

  localparam int unsigned LastPosition = CkptCodeWidth - 1;
  localparam masks_t CheckMasks = check_masks();

  // every syndrome from 1 to 38 names one codeword bit
  localparam logic [SyndromeWidth-1:0] MaxSyndrome = SyndromeWidth'(LastPosition);

  logic [SyndromeWidth-1:0] syndrome;
  logic                     parity;

  for (genvar j = 0; j < SyndromeWidth; j++) begin : g_syndrome
    assign syndrome[j] = code_i[CkptDataWidth+j] ^ (^(code_i[CkptDataWidth-1:0] & CheckMasks[j]));
  end

  assign parity               = ^code_i;

  assign word_o.data          = code_i[CkptDataWidth-1:0];
  assign word_o.syndrome      = syndrome;
  assign word_o.corrected     = parity && (syndrome <= MaxSyndrome);
  assign word_o.uncorrectable = parity ? (syndrome > MaxSyndrome) : (syndrome != '0);

endmodule
