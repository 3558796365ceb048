// ============================================================================
// dk_ckpt_enc.sv : (39,32) SECDED encoder
// ============================================================================

module dk_ckpt_enc
  import dk_pkg::*;
  import dk_ckpt_pkg::*;
(
  input  logic [CkptDataWidth-1:0] data_i,
  output logic [CkptCodeWidth-1:0] code_o
);

  localparam int unsigned LastPosition = CkptCodeWidth - 1;
  localparam masks_t CheckMasks = check_masks();

  logic [SyndromeWidth-1:0] check;

  for (genvar j = 0; j < SyndromeWidth; j++) begin : g_check
    assign check[j] = ^(data_i & CheckMasks[j]);
  end

  assign code_o[CkptDataWidth-1:0]            = data_i;
  assign code_o[LastPosition-1:CkptDataWidth] = check;
  assign code_o[LastPosition]                 = ^{check, data_i};

endmodule
