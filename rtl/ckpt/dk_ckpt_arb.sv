// ============================================================================
// dk_ckpt_arb.sv : coefficient bus arbiter and bus register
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
  input  cbus_req_t    apb_req_i,
  input  cbus_req_t    rb_req_i,
  input  cbus_req_t    snap_req_i,
  input  cbus_rd_req_t diag_req_i,
  output logic         rb_grant_o,
  output logic         snap_grant_o,
  output logic         diag_grant_o,

  // bus to the holders, one cycle after the grant
  output cbus_req_t cbus_req_o
);

  cbus_req_t req_d;
  cbus_req_t req_q;

  // ==========================================================================
  // Grant
  // ==========================================================================

  assign rb_grant_o   = rb_req_i.valid && !apb_req_i.valid;
  assign snap_grant_o = snap_req_i.valid && !apb_req_i.valid && !rb_req_i.valid;
  assign diag_grant_o = diag_req_i.valid && !apb_req_i.valid && !rb_req_i.valid
                     && !snap_req_i.valid;

  // The diagnostic port carries no write bit or data, so its bus cycles are
  // reads by construction.
  always_comb begin
    if (apb_req_i.valid) begin
      req_d = apb_req_i;
    end else if (rb_req_i.valid) begin
      req_d = rb_req_i;
    end else if (snap_req_i.valid) begin
      req_d = snap_req_i;
    end else if (diag_req_i.valid) begin
      req_d       = '0;
      req_d.valid = 1'b1;
      req_d.addr  = diag_req_i.addr;
    end else begin
      req_d = '0;
    end
  end

  // ==========================================================================
  // Bus register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  assign cbus_req_o = req_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_one_request, $onehot0({apb_req_i.valid, rb_grant_o, snap_grant_o, diag_grant_o}),
             clk_i, rst_ni)
  `DK_ASSERT(a_diag_reads, diag_grant_o |=> cbus_req_o.valid && !cbus_req_o.write, clk_i, rst_ni)
  `DK_ASSERT(a_apb_passes, apb_req_i.valid |=> (cbus_req_o == $past(apb_req_i)), clk_i, rst_ni)
  `DK_ASSERT(a_idle_bus_clear, !cbus_req_o.valid |-> (cbus_req_o == '0), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_req_valid_known, cbus_req_o.valid, clk_i, rst_ni)

endmodule
