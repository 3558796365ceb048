// ============================================================================
// dk_canc_lms.sv : canceller update gradients of one block
// ============================================================================

`include "dk_assert.svh"

module dk_canc_lms
  import dk_pkg::*;
#(
  parameter bit          ApBuild = 1'b0,
  parameter int unsigned Taps    = echo_taps_of(ApBuild),
  parameter int unsigned HistLen = hist_len_of(ApBuild),
  localparam int unsigned Lanes       = lanes_of(ApBuild),
  localparam int unsigned BlockTaps   = Taps / CancBlocks,
  localparam int unsigned BlockWidth  = $clog2(CancBlocks),
  localparam int unsigned OffsetCount = canc_offset_count(ApBuild),
  localparam int unsigned OffsetBits  = (OffsetCount > 1) ? $clog2(OffsetCount) : 1
) (
  input  logic                                  clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // regressor read
  input  logic [HistLen-1:0][DacWidth-1:0]      hist_i,
  input  logic [BlockWidth-1:0]                 rd_block_i,
  input  logic [OffsetBits-1:0]                 rd_offset_i,

  // products
  input  logic [Lanes-1:0][CancWidth-1:0]       mul_err_i,

  // coefficient write
  output logic [BlockTaps-1:0][CancGradWidth-1:0] grad_o
);

  localparam canc_offsets_t Offsets   = canc_offset_list(ApBuild);
  localparam int unsigned   OffsetMax = canc_offset_max(ApBuild);
  localparam int unsigned   SlabLen   = BlockTaps + OffsetMax + Lanes - 1;

  // ==========================================================================
  // Regressor read
  // ==========================================================================

  // The block is selected first, then the offset of the rate, source and
  // window step. Both muxes have few inputs, so the read fits one clock.
  logic [SlabLen-1:0][DacWidth-1:0] slab;

  for (genvar y = 0; y < SlabLen; y++) begin : g_slab
    logic [CancBlocks-1:0][DacWidth-1:0] choice;

    for (genvar b = 0; b < CancBlocks; b++) begin : g_block
      assign choice[b] = hist_i[b * BlockTaps + y];
    end

    assign slab[y] = choice[rd_block_i];
  end : g_slab

  logic [BlockTaps-1:0][Lanes-1:0][DacWidth-1:0] code_q;

  for (genvar j = 0; j < BlockTaps; j++) begin : g_slot
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      localparam int unsigned LaneLag = Lanes - 1 - l;

      logic [OffsetCount-1:0][DacWidth-1:0] choice;

      for (genvar o = 0; o < OffsetCount; o++) begin : g_offset
        assign choice[o] = slab[int'(Offsets[o]) + j + LaneLag];
      end

      always_ff @(posedge clk_i) begin
        code_q[j][l] <= choice[rd_offset_i];
      end
    end : g_lane
  end : g_slot

  // ==========================================================================
  // Products and lane sums
  // ==========================================================================

  // The lane products and their sum form one expression, so synthesis can
  // reduce all partial products in one carry-save tree before the final add.
  logic [BlockTaps-1:0][CancGradWidth-1:0] grad_q;

  for (genvar j = 0; j < BlockTaps; j++) begin : g_grad
    logic [CancGradWidth-1:0] sum;

    if (Lanes == 1) begin : g_one
      assign sum = CancGradWidth'($signed(code_q[j][0])) * CancGradWidth'($signed(mul_err_i[0]));
    end else begin : g_two
      assign sum = CancGradWidth'($signed(code_q[j][0])) * CancGradWidth'($signed(mul_err_i[0]))
                 + CancGradWidth'($signed(code_q[j][1])) * CancGradWidth'($signed(mul_err_i[1]));
    end

    always_ff @(posedge clk_i) begin
      grad_q[j] <= sum;
    end
  end : g_grad

  assign grad_o = grad_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (BlockTaps * CancBlocks != Taps) begin : g_taps_check
    $error("dk_canc_lms: the tap count must split into whole blocks");
  end

  if (CancBlocks * BlockTaps + SlabLen - BlockTaps > HistLen) begin : g_hist_check
    $error("dk_canc_lms: the history is shorter than the largest update window");
  end

  `DK_ASSERT(a_offset_in_range, 32'(rd_offset_i) < OffsetCount, clk_i, rst_ni)

endmodule
