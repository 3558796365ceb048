// ============================================================================
// dk_diag_regs.sv : cable diagnostic registers
// ============================================================================

`include "dk_assert.svh"

module dk_diag_regs
  import dk_pkg::*;
  import dk_regs_pkg::*;
  import dk_diag_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // decoded access and completing write
  input  logic [11:0] addr_i,
  input  logic        write_i,
  input  logic [31:0] wdata_i,
  input  logic [ 3:0] strb_i,
  output logic        hit_o,
  output logic        mapped_o,
  output logic        read_only_o,
  output logic [31:0] rdata_o,

  // dk_diag
  output diag_cfg_t                   cfg_o,
  input  diag_result_t [NumPairs-1:0] result_i,
  input  diag_status_t                status_i
);

  localparam logic [31:0] CtrlMask = 32'h0000_01F0;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic       in_result;
  logic       in_rate;
  logic       at_ctrl;
  logic       at_status;
  logic [1:0] pair_index;
  logic [2:0] result_word;
  logic [1:0] rate_index;
  logic [3:0] rate_word;

  assign in_result = (addr_i >= AddrDiagResultBase) && (addr_i < AddrDiagResultEnd);
  assign in_rate = (addr_i >= AddrDiagRateBase) && (addr_i < AddrDiagRateEnd);
  assign at_ctrl = addr_i == AddrDiagCtrl;
  assign at_status = addr_i == AddrDiagStatus;
  assign pair_index = addr_i[6:5];
  assign result_word = addr_i[4:2];
  assign rate_index = addr_i[7:6];
  assign rate_word = addr_i[5:2];

  assign hit_o = in_result || in_rate || at_ctrl || at_status;
  assign mapped_o    = at_ctrl || at_status || (in_result && result_word <= 3'd4) ||
                       (in_rate && diag_word_mapped(
    rate_word
  ));
  assign read_only_o = at_status || in_result;

  function automatic logic [31:0] merge(input logic [31:0] value, input logic [31:0] mask);
    logic [31:0] byte_mask;
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb_i[b]}};
    end
    return ((value & ~byte_mask) | (wdata_i & byte_mask)) & mask;
  endfunction

  // ==========================================================================
  // Control and rate sets
  // ==========================================================================

  logic [         31:0]                          ctrl_q;
  logic                                          start_q;
  logic [DiagRates-1:0][DiagRateWords-1:0][31:0] rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q  <= '0;
      start_q <= 1'b0;
      for (int r = 0; r < DiagRates; r++) begin
        for (int w = 0; w < DiagRateWords; w++) begin
          rate_q[r][w] <= diag_reset_word(ApBuild, r, w) & diag_word_mask(4'(w));
        end
      end
    end else begin
      start_q <= write_i && at_ctrl && strb_i[0] && wdata_i[0];
      if (write_i && at_ctrl) begin
        ctrl_q <= merge(ctrl_q, CtrlMask);
      end
      if (write_i && in_rate && diag_word_mapped(rate_word)) begin
        rate_q[rate_index][rate_word] <=
          merge(rate_q[rate_index][rate_word], diag_word_mask(rate_word));
      end
    end
  end

  always_comb begin
    cfg_o          = '0;
    cfg_o.start    = start_q;
    cfg_o.pairs    = ctrl_q[7:4];
    cfg_o.polarity = ctrl_q[8];
    for (int r = 0; r < DiagRates; r++) begin
      cfg_o.rate[r].hyb_first = rate_q[r][DiagWordWindow][5:0];
      cfg_o.rate[r].hyb_last  = rate_q[r][DiagWordWindow][13:8];
      cfg_o.rate[r].skip      = rate_q[r][DiagWordWindow][23:16];
      cfg_o.rate[r].cal       = rate_q[r][DiagWordWindow][31:24];
      cfg_o.rate[r].scale     = rate_q[r][DiagWordScale][15:0];
      cfg_o.rate[r].seg_shift = rate_q[r][DiagWordScale][18:16];
      for (int s = 0; s < DiagSegments; s++) begin
        cfg_o.rate[r].mismatch[s] = rate_q[r][DiagWordTh+s][15:0];
        cfg_o.rate[r].fault[s]    = rate_q[r][DiagWordTh+s][31:16];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  diag_result_t result;

  assign result = result_i[pair_index];

  always_comb begin
    rdata_o = '0;
    if (at_ctrl) begin
      rdata_o = ctrl_q;
    end else if (at_status) begin
      rdata_o = {23'd0, status_i.aborted, 2'd0, status_i.pair, 3'd0, status_i.busy};
    end else if (in_result) begin
      case (result_word)
        3'd0:
        rdata_o = {
          8'd0, 2'd0, result.hyb_tap, result.tap, 2'd0, result.tail, result.cut, 1'b0, result.cls
        };
        3'd1: rdata_o = 32'(result.distance);
        3'd2: rdata_o = 32'($signed(result.peak));
        3'd3: rdata_o = 32'($signed(result.hyb));
        3'd4: rdata_o = 32'(result.ga);
        default: rdata_o = '0;
      endcase
    end else if (in_rate && rate_index != 2'd3) begin
      rdata_o = rate_q[rate_index][rate_word];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_start_from_write, start_q |-> $past(write_i && at_ctrl), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_start_known, start_q, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
