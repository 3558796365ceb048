// ============================================================================
// dk_ckpt_addr.sv : bus address of the next checkpointed word
// ============================================================================

`include "dk_assert.svh"

module dk_ckpt_addr
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic                     clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                     init_i,
  input  logic                     step_i,
  output logic [CbusAddrWidth-1:0] addr_o,
  output logic                     last_o
);

  localparam int unsigned OffsetWidth = 10;
  localparam int unsigned PairWidth = 2;
  localparam int unsigned EchoTaps = echo_taps_of(ApBuild);
  localparam int unsigned NextTaps = next_taps_of(ApBuild);

  // last offset of each run of the list and the first offset after it
  localparam logic [OffsetWidth-1:0] EchoLast = OffsetWidth'(EchoTaps - 1);
  localparam logic [OffsetWidth-1:0] Next0Last = CbusNextBase + OffsetWidth'(NextTaps - 1);
  localparam logic [OffsetWidth-1:0] Next1Base = CbusNextBase + CbusNextStride;
  localparam logic [OffsetWidth-1:0] Next1Last = Next1Base + OffsetWidth'(NextTaps - 1);
  localparam logic [OffsetWidth-1:0] Next2Base = Next1Base + CbusNextStride;
  localparam logic [OffsetWidth-1:0] Next2Last = Next2Base + OffsetWidth'(NextTaps - 1);
  localparam logic [OffsetWidth-1:0] FfeLast = CbusFfeBase + OffsetWidth'(FfeTaps - 1);

  localparam logic [PairWidth-1:0] LastPair = PairWidth'(NumPairs - 1);

  logic                   integ_q;
  logic [  PairWidth-1:0] pair_q;
  logic [OffsetWidth-1:0] offset_q;

  logic                   integ_d;
  logic [  PairWidth-1:0] pair_d;
  logic [OffsetWidth-1:0] offset_d;
  logic [OffsetWidth-1:0] offset_inc;

  assign offset_inc = offset_q + OffsetWidth'(1);

  // ==========================================================================
  // Next word
  // ==========================================================================

  always_comb begin
    integ_d  = integ_q;
    pair_d   = pair_q;
    offset_d = offset_q;

    if (init_i) begin
      integ_d  = 1'b0;
      pair_d   = '0;
      offset_d = CbusEchoBase;
    end else if (step_i && !integ_q) begin
      unique case (offset_q)
        EchoLast:   offset_d = CbusNextBase;
        Next0Last:  offset_d = Next1Base;
        Next1Last:  offset_d = Next2Base;
        Next2Last:  offset_d = CbusFfeBase;
        FfeLast:    offset_d = CbusAgcGain;
        CbusBlwAcc: offset_d = CbusTimOffset;
        CbusTimOffset: begin
          offset_d = CbusEchoBase;
          pair_d   = pair_q + PairWidth'(1);
          integ_d  = pair_q == LastPair;
        end
        default:    offset_d = offset_inc;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q  <= 1'b0;
      pair_q   <= '0;
      offset_q <= '0;
    end else begin
      integ_q  <= integ_d;
      pair_q   <= pair_d;
      offset_q <= offset_d;
    end
  end

  assign addr_o = integ_q ? CbusTimInteg : {1'b0, pair_q, offset_q};
  assign last_o = integ_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_integ_from_base, integ_q |-> (pair_q == '0) && (offset_q == CbusEchoBase), clk_i,
             rst_ni)

endmodule
