// ============================================================================
// dk_fv_ckpt_arb.sv : coefficient bus arbiter with modeled holders
// ============================================================================

`include "dk_fv.svh"

module dk_fv_ckpt_arb
  import dk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // requesters
  input  cbus_req_t                     apb_req_i,
  input  cbus_req_t                     rb_req_i,
  input  cbus_req_t                     snap_req_i,
  output logic                          rb_grant_o,
  output logic                          snap_grant_o,
  output cbus_req_t                     cbus_req_o,
  output cbus_rsp_t                     apb_rsp_o,
  output logic      [CbusDataWidth-1:0] rdata_o,

  // holder contents and the read data of holders that do not hit
  input  logic      [CbusDataWidth-1:0]                    key_i,
  input  logic      [  CbusHolders-1:0][CbusDataWidth-1:0] idle_rdata_i,
  output cbus_rsp_t                                        expect_o
);

  localparam int unsigned HolderWidth = $clog2(CbusHolders);

  // ==========================================================================
  // Holders
  // ==========================================================================

  // The low address bits pick the holder, and the word is a function of the
  // address and a free key, so the answer to one request differs from the
  // answer to another.
  function automatic cbus_rsp_t answer(input logic [CbusAddrWidth-1:0] addr,
                                       input logic [CbusDataWidth-1:0] key);
    answer.hit   = addr[HolderWidth-1:0] < HolderWidth'(CbusHolders);
    answer.rdata = answer.hit ? (key ^ {addr[CbusAddrWidth-1:4], 10'd0, addr}) : '0;
  endfunction

  cbus_req_t [CbusLatency-1:0] bus_q;
  cbus_req_t [CbusLatency-1:0] apb_q;
  cbus_rsp_t [CbusHolders-1:0] cbus_rsp;
  cbus_rsp_t                   bus_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q <= '0;
      apb_q <= '0;
    end else begin
      bus_q <= {bus_q[CbusLatency-2:0], cbus_req_o};
      apb_q <= {apb_q[CbusLatency-2:0], apb_req_i};
    end
  end

  assign bus_answer = bus_q[CbusLatency-1].valid ? answer(bus_q[CbusLatency-1].addr, key_i) : '0;

  for (genvar h = 0; h < CbusHolders; h++) begin : g_holder
    logic hit;
    assign hit = bus_answer.hit && (bus_q[CbusLatency-1].addr[HolderWidth-1:0] == HolderWidth'(h));
    assign cbus_rsp[h].hit = hit;
    assign cbus_rsp[h].rdata = hit ? bus_answer.rdata : idle_rdata_i[h];
  end

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  dk_ckpt_arb u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req_i),
    .rb_req_i    (rb_req_i),
    .snap_req_i  (snap_req_i),
    .rb_grant_o  (rb_grant_o),
    .snap_grant_o(snap_grant_o),
    .cbus_req_o  (cbus_req_o),
    .cbus_rsp_i  (cbus_rsp),
    .apb_rsp_o   (apb_rsp_o),
    .rdata_o     (rdata_o)
  );

  // ==========================================================================
  // Expected answer to the APB window
  // ==========================================================================

  // taken from the window's own request two cycles back, not from the bus
  assign expect_o = apb_q[CbusLatency-1].valid ? answer(apb_q[CbusLatency-1].addr, key_i) : '0;

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The run begins in reset. dk_ckpt passes no request in reset, and the
  // holder contents are fixed.
  logic                     first_q = 1'b1;
  logic [CbusDataWidth-1:0] key_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    key_q   <= key_i;
  end

  `DK_FV_ASSUME(m_first_reset, !first_q || !rst_ni, clk_i)
  `DK_FV_ASSUME(m_quiet_reset, rst_ni || !(apb_req_i.valid || rb_req_i.valid || snap_req_i.valid),
                clk_i)
  `DK_FV_ASSUME(m_key_fixed, !rst_ni || (key_i == key_q), clk_i)

  // ==========================================================================
  // Properties
  // ==========================================================================

  // one owner per cycle, the first requester in priority order
  cbus_req_t owner;
  logic      rb_first;
  logic      snap_first;

  always_comb begin
    if (apb_req_i.valid) owner = apb_req_i;
    else if (rb_req_i.valid) owner = rb_req_i;
    else if (snap_req_i.valid) owner = snap_req_i;
    else owner = '0;
  end

  assign rb_first   = rb_req_i.valid && !apb_req_i.valid;
  assign snap_first = snap_req_i.valid && !apb_req_i.valid && !rb_req_i.valid;

  `DK_FV_ASSERT(p_owner, !rst_ni || (cbus_req_o == owner), clk_i)
  `DK_FV_ASSERT(p_grants, !rst_ni || ((rb_grant_o == rb_first) && (snap_grant_o == snap_first)),
                clk_i)

  // every window request answered once, two cycles later, and nothing else
  `DK_FV_ASSERT(p_apb_answer, !rst_ni || (apb_rsp_o == expect_o), clk_i)

  // the combined word of the request two cycles back
  `DK_FV_ASSERT(p_rdata, !rst_ni || (rdata_o == bus_answer.rdata), clk_i)

endmodule
