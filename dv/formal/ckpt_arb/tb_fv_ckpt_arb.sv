// ============================================================================
// tb_fv_ckpt_arb.sv : random bus requests to the arbiter with SVA
// ============================================================================

`include "dk_assert.svh"

module tb_fv_ckpt_arb;
  import dk_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetPeriod = 4000;
  localparam int unsigned HolderWidth = $clog2(CbusHolders);

  logic                                             clk = 1'b0;
  logic                                             rst_n;
  cbus_req_t                                        apb_req;
  cbus_req_t                                        rb_req;
  cbus_req_t                                        snap_req;
  logic                                             rb_grant;
  logic                                             snap_grant;
  cbus_req_t                                        cbus_req;
  cbus_rsp_t                                        apb_rsp;
  logic      [CbusDataWidth-1:0]                    rdata;
  logic      [CbusDataWidth-1:0]                    key;
  logic      [  CbusHolders-1:0][CbusDataWidth-1:0] idle_rdata;
  cbus_rsp_t                                        expect_rsp;

  dk_fv_ckpt_arb u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .apb_req_i   (apb_req),
    .rb_req_i    (rb_req),
    .snap_req_i  (snap_req),
    .rb_grant_o  (rb_grant),
    .snap_grant_o(snap_grant),
    .cbus_req_o  (cbus_req),
    .apb_rsp_o   (apb_rsp),
    .rdata_o     (rdata),
    .key_i       (key),
    .idle_rdata_i(idle_rdata),
    .expect_o    (expect_rsp)
  );

  always #1 clk = !clk;

  // same holder contents as the harness
  function automatic cbus_rsp_t answer(input logic [CbusAddrWidth-1:0] addr);
    answer.hit   = addr[HolderWidth-1:0] < HolderWidth'(CbusHolders);
    answer.rdata = answer.hit ? (key ^ {addr[CbusAddrWidth-1:4], 10'd0, addr}) : '0;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned seed;

  function automatic cbus_req_t random_req(input int unsigned percent);
    random_req       = '0;
    random_req.valid = ($urandom % 100) < percent;
    if (random_req.valid) begin
      random_req.write = 1'($urandom);
      random_req.addr  = CbusAddrWidth'($urandom);
      random_req.wdata = $urandom;
    end
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    key        = $urandom;
    rst_n      = 1'b0;
    apb_req    = '0;
    rb_req     = '0;
    snap_req   = '0;
    idle_rdata = '0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % ResetPeriod) >= 2;
      for (int unsigned h = 0; h < CbusHolders; h++) idle_rdata[h] = $urandom;
      if (rst_n) begin
        apb_req  = random_req(30);
        rb_req   = random_req(50);
        snap_req = random_req(50);
      end else begin
        apb_req  = '0;
        rb_req   = '0;
        snap_req = '0;
      end
    end
    @(negedge clk);
    report();
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic                                           any_req;
  logic      [CbusLatency-1:0][CbusAddrWidth-1:0] apb_addr_q;
  logic      [CbusLatency-1:0][CbusAddrWidth-1:0] bus_addr_q;
  cbus_rsp_t                                      apb_expect;
  cbus_rsp_t                                      bus_expect;

  assign any_req = apb_req.valid || rb_req.valid || snap_req.valid;

  always_ff @(posedge clk) begin
    apb_addr_q <= {apb_addr_q[CbusLatency-2:0], apb_req.addr};
    bus_addr_q <= {bus_addr_q[CbusLatency-2:0], cbus_req.addr};
  end

  assign apb_expect = answer(apb_addr_q[CbusLatency-1]);
  assign bus_expect = answer(bus_addr_q[CbusLatency-1]);

  `DK_ASSERT(a_apb_owner, apb_req.valid |-> (cbus_req == apb_req) && !rb_grant && !snap_grant, clk,
             rst_n)
  `DK_ASSERT(a_rb_owner,
             (rb_req.valid && !apb_req.valid) |-> (cbus_req == rb_req) && rb_grant && !snap_grant,
             clk, rst_n)
  `DK_ASSERT(
      a_snap_owner,
      (snap_req.valid && !apb_req.valid && !rb_req.valid) |-> (cbus_req == snap_req) && snap_grant,
      clk, rst_n)
  `DK_ASSERT(a_rb_waits, (rb_req.valid && apb_req.valid) |-> !rb_grant, clk, rst_n)
  `DK_ASSERT(a_snap_waits, (snap_req.valid && (apb_req.valid || rb_req.valid)) |-> !snap_grant,
             clk, rst_n)
  `DK_ASSERT(a_idle_bus, !any_req |-> (cbus_req == '0) && !rb_grant && !snap_grant, clk, rst_n)
  `DK_ASSERT(a_one_owner, $onehot0({apb_req.valid, rb_grant, snap_grant}), clk, rst_n)

  // answers two cycles after the request, an attempt across a reset is dropped
  `DK_ASSERT(a_apb_answer, apb_req.valid |-> ##CbusLatency(apb_rsp == apb_expect), clk, rst_n)
  `DK_ASSERT(a_apb_silent, !apb_req.valid |-> ##CbusLatency(apb_rsp == '0), clk, rst_n)
  `DK_ASSERT(a_rdata, cbus_req.valid |-> ##CbusLatency(rdata == bus_expect.rdata), clk, rst_n)
  `DK_ASSERT(a_model, apb_rsp == expect_rsp, clk, rst_n)

  // ==========================================================================
  // Exercise counts
  // ==========================================================================

  int unsigned apb_hits;
  int unsigned apb_misses;
  int unsigned rb_grants;
  int unsigned rb_waits;
  int unsigned snap_grants;
  int unsigned snap_waits;
  int unsigned resets;

  always @(posedge clk) begin
    if (!rst_n) resets++;
    if (rst_n && apb_rsp.hit) apb_hits++;
    if (rst_n && $past(apb_req.valid, CbusLatency) && !apb_rsp.hit) apb_misses++;
    if (rst_n && rb_grant) rb_grants++;
    if (rst_n && rb_req.valid && apb_req.valid) rb_waits++;
    if (rst_n && snap_grant) snap_grants++;
    if (rst_n && snap_req.valid && (apb_req.valid || rb_req.valid)) snap_waits++;
  end

  task automatic report();
    $display("ckpt_arb sim: seed %0d, %0d cycles, %0d reset cycles", seed, Cycles, resets);
    $display("ckpt_arb sim: APB answers %0d hit, %0d missed", apb_hits, apb_misses);
    $display("ckpt_arb sim: rollback %0d grants, %0d waits, snapshot %0d grants, %0d waits",
             rb_grants, rb_waits, snap_grants, snap_waits);
    if ((apb_hits == 0) || (apb_misses == 0) || (rb_grants == 0) || (rb_waits == 0)
        || (snap_grants == 0) || (snap_waits == 0)) begin
      $fatal(1, "ckpt_arb sim: FAIL");
    end
    $finish;
  endtask

endmodule
