// ============================================================================
// tb_fv_ckpt_arb.sv : random window accesses and bus requests with SVA
// ============================================================================

`include "dk_assert.svh"

module tb_fv_ckpt_arb;
  import dk_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetPeriod = 4000;
  localparam int unsigned ReadAnswer = CbusLatency + 1;

  typedef enum logic [1:0] {
    Idle,
    Setup,
    Waiting,
    Done
  } phase_e;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          strobe;
  logic                          xfer;
  logic                          done;
  logic                          error;
  logic                          write;
  logic                          sel_addr;
  logic                          sel_wdata;
  logic                          sel_cmd;
  logic                          sel_commit;
  logic      [             31:0] wdata;
  logic      [              3:0] strb;
  logic                          coef_wait;
  logic                          coef_error;
  logic      [             31:0] coef_rdata;
  cbus_req_t                     rb_req;
  cbus_req_t                     snap_req;
  logic                          rb_grant;
  logic                          snap_grant;
  logic      [CbusDataWidth-1:0] key;
  cbus_req_t                     apb_req;
  cbus_req_t                     cbus_req;
  cbus_rsp_t                     cbus_rsp;
  logic                          model_take;
  logic      [CbusDataWidth-1:0] model_expect;

  dk_fv_ckpt_arb u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .strobe_i    (strobe),
    .xfer_i      (xfer),
    .done_i      (done),
    .error_i     (error),
    .write_i     (write),
    .sel_addr_i  (sel_addr),
    .sel_wdata_i (sel_wdata),
    .sel_cmd_i   (sel_cmd),
    .sel_commit_i(sel_commit),
    .wdata_i     (wdata),
    .strb_i      (strb),
    .wait_o      (coef_wait),
    .error_o     (coef_error),
    .coef_rdata_o(coef_rdata),
    .rb_req_i    (rb_req),
    .snap_req_i  (snap_req),
    .rb_grant_o  (rb_grant),
    .snap_grant_o(snap_grant),
    .key_i       (key),
    .apb_req_o   (apb_req),
    .cbus_req_o  (cbus_req),
    .cbus_rsp_o  (cbus_rsp),
    .take_o      (model_take),
    .expect_o    (model_expect)
  );

  always #1 clk = !clk;

  // same word as the harness holders
  function automatic logic [CbusDataWidth-1:0] word_of(input logic [CbusAddrWidth-1:0] addr,
                                                       input logic [CbusDataWidth-1:0] key_value);
    return key_value ^ {addr[CbusAddrWidth-1:4], 10'd0, addr};
  endfunction

  // ==========================================================================
  // APB side
  // ==========================================================================

  // The window sees the handshake of dk_regs: the access completes in the
  // cycle after the last transfer cycle without wait, with the error of that
  // cycle registered.
  phase_e phase;
  logic   ready_q;
  logic   slverr_q;

  always_ff @(posedge clk) begin
    ready_q  <= rst_n && xfer && !coef_wait;
    slverr_q <= rst_n && xfer && !coef_wait && coef_error;
  end

  task automatic start_access();
    int unsigned pick;
    pick       = $urandom % 100;
    sel_addr   = pick < 30;
    sel_wdata  = (pick >= 30) && (pick < 50);
    sel_cmd    = (pick >= 50) && (pick < 85);
    sel_commit = (pick >= 85) && (pick < 97);
    write      = ($urandom % 100) < 95;
    strb       = (($urandom % 100) < 90) ? 4'hf : 4'($urandom);
    wdata      = $urandom;
    if (sel_addr) begin
      wdata[CbusAddrWidth-1] = ($urandom % 100) < 10;
    end
    if (sel_cmd || sel_commit) begin
      wdata[0] = ($urandom % 100) < 85;
    end
    xfer  = 1'b1;
    phase = Setup;
  endtask

  task automatic end_access();
    sel_addr   = 1'b0;
    sel_wdata  = 1'b0;
    sel_cmd    = 1'b0;
    sel_commit = 1'b0;
    write      = 1'b0;
    phase      = Idle;
  endtask

  task automatic step_apb();
    done  = 1'b0;
    error = 1'b0;
    xfer  = 1'b0;
    case (phase)
      Setup, Waiting: begin
        if (ready_q) begin
          done  = 1'b1;
          error = slverr_q;
          phase = Done;
        end else begin
          xfer  = 1'b1;
          phase = Waiting;
        end
      end
      default: begin
        end_access();
        if (($urandom % 100) < 60) start_access();
      end
    endcase
  endtask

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
    rst_n    = 1'b0;
    strobe   = 1'b0;
    done     = 1'b0;
    error    = 1'b0;
    xfer     = 1'b0;
    wdata    = '0;
    strb     = '0;
    key      = '0;
    rb_req   = '0;
    snap_req = '0;
    end_access();
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n  = (cycle % ResetPeriod) >= 2;
      key    = $urandom;
      strobe = ($urandom % 4) == 0;
      if (rst_n) begin
        step_apb();
        rb_req   = random_req(40);
        snap_req = random_req(50);
      end else begin
        done     = 1'b0;
        error    = 1'b0;
        xfer     = 1'b0;
        rb_req   = '0;
        snap_req = '0;
        end_access();
      end
    end
    @(negedge clk);
    report();
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic                                        any_req;
  logic                                        apb_read;
  logic                                        rb_first;
  logic                                        snap_first;
  logic                                        any_grant;
  logic [   ReadAnswer-1:0][CbusAddrWidth-1:0] apb_addr_q;
  logic [CbusDataWidth-1:0]                    key_q;
  logic [CbusDataWidth-1:0]                    apb_expect;

  assign any_req = apb_req.valid || rb_req.valid || snap_req.valid;
  assign apb_read = apb_req.valid && !apb_req.write;
  assign rb_first = rb_req.valid && !apb_req.valid;
  assign snap_first = snap_req.valid && !apb_req.valid && !rb_req.valid;
  assign any_grant = rb_grant || snap_grant;

  // word of the window read three cycles back, sampled one cycle back
  always_ff @(posedge clk) begin
    apb_addr_q <= {apb_addr_q[ReadAnswer-2:0], apb_req.addr};
    key_q      <= key;
  end

  assign apb_expect = word_of(apb_addr_q[ReadAnswer-1], key_q);

  `DK_ASSERT(a_apb_owner, apb_req.valid |-> !any_grant ##1 (cbus_req == $past(apb_req)), clk, rst_n)
  `DK_ASSERT(a_rb_owner, rb_first |-> rb_grant && !snap_grant ##1 (cbus_req == $past(rb_req)), clk,
             rst_n)
  `DK_ASSERT(a_snap_owner, snap_first |-> snap_grant ##1 (cbus_req == $past(snap_req)), clk, rst_n)
  `DK_ASSERT(a_rb_waits, (rb_req.valid && apb_req.valid) |-> !rb_grant, clk, rst_n)
  `DK_ASSERT(a_snap_waits, (snap_req.valid && (apb_req.valid || rb_req.valid)) |-> !snap_grant,
             clk, rst_n)
  `DK_ASSERT(a_idle_bus, !any_req |-> !any_grant ##1 (cbus_req == '0), clk, rst_n)
  `DK_ASSERT(a_one_owner, $onehot0({apb_req.valid, rb_grant, snap_grant}), clk, rst_n)

  // the window read answered on the OR, then taken once into COEF_RDATA
  `DK_ASSERT(a_apb_answer,
             apb_read |-> ##ReadAnswer(cbus_rsp.hit && (cbus_rsp.rdata == apb_expect)), clk, rst_n)
  `DK_ASSERT(a_rdata_taken, apb_read |-> ##(ReadAnswer+1) (coef_rdata == $past(apb_expect)), clk,
             rst_n)
  `DK_ASSERT(a_rdata_held, !apb_read |-> ##(ReadAnswer+1) $stable(coef_rdata), clk, rst_n)
  `DK_ASSERT(a_model_take, apb_read |-> ##ReadAnswer model_take, clk, rst_n)
  `DK_ASSERT(a_model_idle, !apb_read |-> ##ReadAnswer !model_take, clk, rst_n)

  // ==========================================================================
  // Exercise counts
  // ==========================================================================

  logic        foreign_read;
  logic        foreign_q;
  logic        take_q;
  int unsigned window_reads;
  int unsigned window_writes;
  int unsigned foreign_next;
  int unsigned misses;
  int unsigned rb_grants;
  int unsigned rb_waits;
  int unsigned snap_grants;
  int unsigned snap_waits;
  int unsigned resets;

  // a rollback or snapshot read answered on the OR
  assign foreign_read = cbus_rsp.hit && !model_take && (cbus_rsp.rdata != '0);

  always_ff @(posedge clk) begin
    foreign_q <= foreign_read;
    take_q    <= model_take;
  end

  always @(posedge clk) begin
    if (!rst_n) resets++;
    if (rst_n && model_take) window_reads++;
    if (rst_n && apb_req.valid && apb_req.write) window_writes++;
    if (rst_n && model_take && (foreign_q || $past(foreign_read, 2))) foreign_next++;
    if (rst_n && $past(cbus_req.valid, CbusLatency) && !cbus_rsp.hit) misses++;
    if (rst_n && rb_grant) rb_grants++;
    if (rst_n && rb_req.valid && apb_req.valid) rb_waits++;
    if (rst_n && snap_grant) snap_grants++;
    if (rst_n && snap_req.valid && (apb_req.valid || rb_req.valid)) snap_waits++;
  end

  task automatic report();
    $display("ckpt_arb sim: seed %0d, %0d cycles, %0d reset cycles", seed, Cycles, resets);
    $display("ckpt_arb sim: window %0d reads answered, %0d writes", window_reads, window_writes);
    $display("ckpt_arb sim: %0d window answers next to a foreign read answer", foreign_next);
    $display("ckpt_arb sim: %0d bus requests without a hit", misses);
    $display("ckpt_arb sim: rollback %0d grants, %0d waits, snapshot %0d grants, %0d waits",
             rb_grants, rb_waits, snap_grants, snap_waits);
    if ((window_reads == 0) || (window_writes == 0) || (foreign_next == 0) || (misses == 0)
        || (rb_grants == 0) || (rb_waits == 0) || (snap_grants == 0) || (snap_waits == 0)) begin
      $fatal(1, "ckpt_arb sim: FAIL");
    end
    $finish;
  endtask

endmodule
