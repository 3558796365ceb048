// ============================================================================
// dk_ckpt_fix.sv : SECDED correction of a decoded word
// ============================================================================

module dk_ckpt_fix
  import dk_pkg::*;
  import dk_ckpt_pkg::*;
(
  input  ckpt_word_t                     word_i,
  output logic       [CkptDataWidth-1:0] data_o
);

  localparam positions_t DataPositions = data_positions();

  // a syndrome of a check or parity bit matches no data position
  logic [CkptDataWidth-1:0] flip;

  for (genvar i = 0; i < CkptDataWidth; i++) begin : g_flip
    assign flip[i] = word_i.corrected && (word_i.syndrome == DataPositions[i]);
  end

  assign data_o = word_i.data ^ flip;

  // the class is acted on by the rollback
  logic unused_class;
  assign unused_class = word_i.uncorrectable;

endmodule
