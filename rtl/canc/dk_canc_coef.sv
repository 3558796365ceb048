// ============================================================================
// dk_canc_coef.sv : canceller coefficient store, updates and bus port
// ============================================================================

`include "dk_assert.svh"

module dk_canc_coef
  import dk_pkg::*;
#(
  parameter int unsigned Sets      = 1,
  parameter int unsigned Taps      = 256,
  parameter int unsigned SetStride = 256,
  parameter logic [9:0]  Base      = CbusEchoBase,
  localparam int unsigned Words      = Sets * Taps,
  localparam int unsigned IndexWidth = $clog2(Words),
  localparam int unsigned BlockTaps  = Taps / CancBlocks,
  localparam int unsigned BlockWidth = $clog2(CancBlocks)
) (
  input  logic                                                 clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [1:0]                                           pair_i,
  input  cbus_req_t                                            cbus_req_i,
  output cbus_rsp_t                                            cbus_rsp_o,
  output logic [Sets-1:0][Taps-1:0][CancFiltWidth-1:0]         filt_o,

  // update of one block, written at the end of the cycle
  input  logic                                                 upd_valid_i,
  input  logic [BlockWidth-1:0]                                upd_block_i,
  input  logic [CancShiftWidth-1:0]                            upd_shift_i,
  input  logic [Sets-1:0][BlockTaps-1:0][CancGradWidth-1:0]    upd_grad_i,
  output logic                                                 upd_sat_o
);

  localparam int unsigned LocalWidth  = 10;
  localparam int unsigned StrideBits  = $clog2(SetStride);
  localparam int unsigned SelectWidth = LocalWidth - StrideBits;
  localparam int unsigned TapBits     = $clog2(Taps);

  // ==========================================================================
  // Address decode, request cycle
  // ==========================================================================

  logic [LocalWidth-1:0]  local_addr;
  logic [LocalWidth:0]    offset;
  logic [SelectWidth-1:0] set_field;
  logic [StrideBits-1:0]  tap_field;
  logic                   pair_hit;
  logic                   set_hit;
  logic                   tap_hit;
  logic                   hit;
  logic [IndexWidth-1:0]  index;

  assign local_addr = cbus_req_i.addr[LocalWidth-1:0];
  assign pair_hit   = (cbus_req_i.addr[CbusAddrWidth-1:LocalWidth] == {1'b0, pair_i});

  // a borrow out of the subtraction marks an address below the base
  assign offset    = {1'b0, local_addr} - {1'b0, Base};
  assign set_field = offset[LocalWidth-1:StrideBits];
  assign tap_field = offset[StrideBits-1:0];
  assign set_hit   = !offset[LocalWidth] && (set_field < SelectWidth'(Sets));

  if (Taps < SetStride) begin : g_tap_range
    assign tap_hit = (tap_field < StrideBits'(Taps));
  end else begin : g_tap_full
    assign tap_hit = 1'b1;
  end

  assign hit   = pair_hit && set_hit && tap_hit;
  assign index = IndexWidth'(set_field) * IndexWidth'(Taps) + IndexWidth'(tap_field[TapBits-1:0]);

  // ==========================================================================
  // Bus port
  // ==========================================================================

  logic [Words-1:0][CancCoefWidth-1:0] coef_q;
  logic                                bus_write;
  logic [IndexWidth-1:0]               bus_index;
  logic [CancCoefWidth-1:0]            bus_wdata;

  dk_cbus_port #(
    .Words     (Words),
    .DataWidth (CancCoefWidth),
    .Signed    (1'b1)
  ) u_port (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (cbus_req_i),
    .hit_i   (hit),
    .index_i (index),
    .write_o (bus_write),
    .index_o (bus_index),
    .wdata_o (bus_wdata),
    .rword_i (coef_q[bus_index]),
    .rsp_o   (cbus_rsp_o)
  );

  // ==========================================================================
  // Update words
  // ==========================================================================

  // rnd(g, s) is taken as ((g << 1) >>> s + 1) >>> 1, so the rounding bit
  // rides in the one add as the low bit of 2 * W + 1.
  localparam int unsigned ShiftedWidth = CancGradWidth + 1;
  localparam int unsigned SumWidth     = CancGradWidth + 2;

  logic [Sets-1:0][BlockTaps-1:0][CancCoefWidth-1:0] upd_word;
  logic [Sets-1:0][BlockTaps-1:0]                    upd_over;

  for (genvar s = 0; s < Sets; s++) begin : g_upd_set
    for (genvar j = 0; j < BlockTaps; j++) begin : g_upd_slot
      logic [CancBlocks-1:0][CancCoefWidth-1:0] choice;
      logic [CancCoefWidth-1:0]                 word;
      logic signed [ShiftedWidth-1:0]           shifted;
      logic signed [SumWidth-1:0]               sum;
      logic [SumWidth-2:0]                      result;

      for (genvar b = 0; b < CancBlocks; b++) begin : g_block
        assign choice[b] = coef_q[s * Taps + b * BlockTaps + j];
      end

      assign word    = choice[upd_block_i];
      assign shifted = $signed({upd_grad_i[s][j], 1'b0}) >>> upd_shift_i;
      assign sum     = $signed({{(SumWidth-CancCoefWidth-1){word[CancCoefWidth-1]}}, word, 1'b1})
                     + SumWidth'(shifted);
      assign result  = sum[SumWidth-1:1];

      // the low bit of the sum is the rounding carry, always one
      logic unused_sum;
      assign unused_sum = sum[0];

      assign upd_over[s][j] = (result[SumWidth-2:CancCoefWidth-1] != '0)
                           && (result[SumWidth-2:CancCoefWidth-1] != '1);
      assign upd_word[s][j] = !upd_over[s][j]     ? result[CancCoefWidth-1:0]
                            : result[SumWidth-2] ? {1'b1, {(CancCoefWidth-1){1'b0}}}
                            :                      {1'b0, {(CancCoefWidth-1){1'b1}}};
    end : g_upd_slot
  end : g_upd_set

  // ==========================================================================
  // Coefficient words
  // ==========================================================================

  logic [Words-1:0][CancCoefWidth-1:0] coef_d;

  for (genvar s = 0; s < Sets; s++) begin : g_next_set
    for (genvar k = 0; k < Taps; k++) begin : g_next_tap
      localparam int unsigned Word = s * Taps + k;

      logic bus_hit;
      logic upd_hit;

      assign bus_hit = bus_write && (bus_index == IndexWidth'(Word));
      assign upd_hit = upd_valid_i && (upd_block_i == BlockWidth'(k / BlockTaps));

      assign coef_d[Word] = bus_hit ? bus_wdata
                          : upd_hit ? upd_word[s][k % BlockTaps]
                          :           coef_q[Word];
    end : g_next_tap
  end : g_next_set

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else begin
      coef_q <= coef_d;
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : g_set
    for (genvar k = 0; k < Taps; k++) begin : g_tap
      assign filt_o[s][k] = coef_q[s * Taps + k][CancCoefWidth-1:CancGuardWidth];
    end
  end

  // ==========================================================================
  // Saturation event, the cycle after the write
  // ==========================================================================

  // The update of this cycle saturates. It counts even when a bus write to
  // the same word wins, and the canceller registers it with its event.
  assign upd_sat_o = upd_valid_i && (|upd_over);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // words after this cycle's bus write alone, for the checks of the cancellers
  logic [Words-1:0][CancCoefWidth-1:0] bus_only;

  always_comb begin
    bus_only = coef_q;
    if (bus_write) begin
      bus_only[bus_index] = bus_wdata;
    end
  end
`endif

  if (BlockTaps * CancBlocks != Taps || (1 << TapBits) != Taps) begin : g_taps_check
    $error("dk_canc_coef: the tap count must be a power of two of whole blocks");
  end

  `DK_ASSERT_KNOWN(a_rsp_known, cbus_rsp_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_upd_valid_known, upd_valid_i, clk_i, rst_ni)
  `DK_ASSERT(a_upd_known, upd_valid_i |-> !$isunknown({upd_block_i, upd_shift_i, upd_grad_i}),
             clk_i, rst_ni)
  `DK_ASSERT(a_only_bus_or_update, !upd_valid_i |=> coef_q == $past(bus_only), clk_i, rst_ni)

endmodule
