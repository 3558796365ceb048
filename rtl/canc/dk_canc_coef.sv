// ============================================================================
// dk_canc_coef.sv : canceller coefficient store and bus port
// ============================================================================

`include "dk_assert.svh"

module dk_canc_coef
  import dk_pkg::*;
#(
  parameter int unsigned Sets      = 1,
  parameter int unsigned Taps      = 256,
  parameter int unsigned SetStride = 256,
  parameter logic [9:0]  Base      = CbusEchoBase,
  localparam int unsigned TapBits  = $clog2(Taps),
  localparam int unsigned SetBits  = (Sets > 1) ? $clog2(Sets) : 1
) (
  input  logic                                          clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [1:0]                                    pair_i,
  input  cbus_req_t                                     cbus_req_i,
  output cbus_rsp_t                                     cbus_rsp_o,
  output logic [Sets-1:0][Taps-1:0][CancFiltWidth-1:0]  filt_o
);

  localparam int unsigned LocalWidth  = 10;
  localparam int unsigned StrideBits  = $clog2(SetStride);
  localparam int unsigned SelectWidth = LocalWidth - StrideBits;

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
  logic                   req_hit;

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

  assign req_hit = cbus_req_i.valid && pair_hit && set_hit && tap_hit;

  logic                      hit_q;
  logic                      write_q;
  logic [SetBits-1:0]        set_q;
  logic [TapBits-1:0]        tap_q;
  logic [CancCoefWidth-1:0]  wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q   <= 1'b0;
      write_q <= 1'b0;
      set_q   <= '0;
      tap_q   <= '0;
      wdata_q <= '0;
    end else begin
      hit_q <= req_hit;
      if (req_hit) begin
        write_q <= cbus_req_i.write;
        set_q   <= SetBits'(set_field);
        tap_q   <= tap_field[TapBits-1:0];
        wdata_q <= cbus_req_i.wdata[CancCoefWidth-1:0];
      end
    end
  end

  // ==========================================================================
  // Coefficient words
  // ==========================================================================

  logic [Sets-1:0][Taps-1:0][CancCoefWidth-1:0] coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (hit_q && write_q) begin
      coef_q[set_q][tap_q] <= wdata_q;
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : g_set
    for (genvar k = 0; k < Taps; k++) begin : g_tap
      assign filt_o[s][k] = coef_q[s][k][CancCoefWidth-1:CancGuardWidth];
    end
  end

  // ==========================================================================
  // Response, two cycles after the request
  // ==========================================================================

  // Writes answer with the hit and no data, reads with the word as it stood
  // before any write landing in the same cycle.
  logic [CancCoefWidth-1:0] read_word;
  cbus_rsp_t                rsp_d;
  cbus_rsp_t                rsp_q;

  assign read_word = coef_q[set_q][tap_q];

  always_comb begin
    rsp_d = '0;
    if (hit_q) begin
      rsp_d.hit = 1'b1;
      if (!write_q) begin
        rsp_d.rdata = {{(CbusDataWidth-CancCoefWidth){read_word[CancCoefWidth-1]}}, read_word};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign cbus_rsp_o = rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_rsp_known, cbus_rsp_o, clk_i, rst_ni)
  `DK_ASSERT(a_rsp_after_req, cbus_rsp_o.hit |-> $past(cbus_req_i.valid, CbusLatency),
             clk_i, rst_ni)
  `DK_ASSERT(a_rdata_only_on_hit, !cbus_rsp_o.hit |-> (cbus_rsp_o.rdata == '0), clk_i, rst_ni)

endmodule
