// ============================================================================
// dk_ckpt_arb.sv : coefficient bus arbiter and read data return
// ============================================================================

`include "dk_assert.svh"

module dk_ckpt_arb
  import dk_pkg::*;
(
  input logic clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // requesters in priority order
  input  cbus_req_t apb_req_i,
  input  cbus_req_t rb_req_i,
  input  cbus_req_t snap_req_i,
  output logic      rb_grant_o,
  output logic      snap_grant_o,

  // bus to the holders
  output cbus_req_t                   cbus_req_o,
  input  cbus_rsp_t [CbusHolders-1:0] cbus_rsp_i,

  // read data: the APB window's own, the combined word for the others
  output cbus_rsp_t                     apb_rsp_o,
  output logic      [CbusDataWidth-1:0] rdata_o
);

  logic      [CbusLatency-1:0] apb_q;
  cbus_rsp_t                   combined;

  // ==========================================================================
  // Grant
  // ==========================================================================

  assign rb_grant_o   = rb_req_i.valid && !apb_req_i.valid;
  assign snap_grant_o = snap_req_i.valid && !apb_req_i.valid && !rb_req_i.valid;

  always_comb begin
    if (apb_req_i.valid) begin
      cbus_req_o = apb_req_i;
    end else if (rb_req_i.valid) begin
      cbus_req_o = rb_req_i;
    end else if (snap_req_i.valid) begin
      cbus_req_o = snap_req_i;
    end else begin
      cbus_req_o = '0;
    end
  end

  // ==========================================================================
  // Read data of the holders
  // ==========================================================================

  always_comb begin
    combined = '0;
    for (int unsigned h = 0; h < CbusHolders; h++) begin
      if (cbus_rsp_i[h].hit) begin
        combined.hit   = 1'b1;
        combined.rdata = combined.rdata | cbus_rsp_i[h].rdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_q <= '0;
    end else begin
      apb_q <= {apb_q[CbusLatency-2:0], apb_req_i.valid};
    end
  end

  assign apb_rsp_o = apb_q[CbusLatency-1] ? combined : '0;
  assign rdata_o   = combined.rdata;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_one_request, $onehot0({apb_req_i.valid, rb_grant_o, snap_grant_o}), clk_i, rst_ni)
  `DK_ASSERT(a_apb_passes, apb_req_i.valid |-> (cbus_req_o == apb_req_i), clk_i, rst_ni)
  `DK_ASSERT(a_idle_bus_clear, !cbus_req_o.valid |-> (cbus_req_o == '0), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_req_valid_known, cbus_req_o.valid, clk_i, rst_ni)

endmodule
