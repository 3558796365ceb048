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

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             strobe;
  logic                             xfer;
  logic                             done;
  logic                             error;
  logic                             write;
  logic                             sel_addr;
  logic                             sel_wdata;
  logic                             sel_cmd;
  logic                             sel_commit;
  logic         [             31:0] wdata;
  logic         [              3:0] strb;
  logic                             coef_wait;
  logic                             coef_error;
  logic         [             31:0] coef_rdata;
  cbus_req_t                        rb_req;
  cbus_req_t                        snap_req;
  logic                             rb_grant;
  logic                             snap_grant;
  cbus_rd_req_t                     diag_req;
  logic                             diag_flush;
  logic                             diag_ready;
  logic                             diag_grant;
  cbus_rd_rsp_t                     diag_rsp;
  logic         [CbusDataWidth-1:0] key;
  cbus_req_t                        apb_req;
  cbus_req_t                        cbus_req;
  cbus_rsp_t                        cbus_rsp;
  logic                             model_take;
  logic         [CbusDataWidth-1:0] model_expect;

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
    .diag_req_i  (diag_req),
    .diag_flush_i(diag_flush),
    .diag_ready_o(diag_ready),
    .diag_grant_o(diag_grant),
    .diag_rsp_o  (diag_rsp),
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
  // Diagnostic side
  // ==========================================================================

  // Behaves as the request register of dk_diag: in one phase of each 500
  // cycles a request is held until taken, in the other it changes freely.
  // The rollback and snapshot requests leave the bus free often enough for
  // the buffer to drain and fill.
  logic diag_taken_q;

  always_ff @(posedge clk) begin
    diag_taken_q <= rst_n && diag_req.valid && diag_ready && !diag_flush;
  end

  task automatic step_diag(input int unsigned cycle);
    if (((cycle / 500) % 2 == 0) && diag_req.valid && !diag_taken_q) begin
      diag_flush = ($urandom % 100) < 2;
      return;
    end
    diag_req       = '0;
    diag_req.valid = ($urandom % 100) < 70;
    if (diag_req.valid) begin
      diag_req.addr = CbusAddrWidth'($urandom);
    end
    diag_flush = ($urandom % 100) < 2;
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
    rst_n      = 1'b0;
    strobe     = 1'b0;
    done       = 1'b0;
    error      = 1'b0;
    xfer       = 1'b0;
    wdata      = '0;
    strb       = '0;
    key        = '0;
    rb_req     = '0;
    snap_req   = '0;
    diag_req   = '0;
    diag_flush = 1'b0;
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
        step_diag(cycle);
      end else begin
        done       = 1'b0;
        error      = 1'b0;
        xfer       = 1'b0;
        rb_req     = '0;
        snap_req   = '0;
        diag_req   = '0;
        diag_flush = 1'b0;
        end_access();
      end
    end
    @(negedge clk);
    report();
  end

  // ==========================================================================
  // Diagnostic reference
  // ==========================================================================

  // requests taken, oldest first
  logic [CbusAddrWidth-1:0]                    diag_front;
  logic [              1:0]                    diag_waiting;
  logic                                        diag_first;
  logic                                        diag_take;
  logic [              3:0]                    flush_q;
  logic [              3:0][CbusAddrWidth-1:0] diag_addr_q;
  logic                                        out_q;
  logic [CbusAddrWidth-1:0]                    diag_queue   [$];

  assign diag_take = diag_req.valid && diag_ready && !diag_flush;
  assign diag_front = (diag_queue.size() != 0) ? diag_queue[0] : '0;
  assign diag_waiting = 2'(diag_queue.size());
  assign diag_first = (diag_waiting != '0) && !diag_flush && !apb_req.valid && !rb_req.valid
                   && !snap_req.valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      diag_queue.delete();
      out_q <= 1'b0;
    end else begin
      out_q <= 1'b1;
      if (diag_flush) begin
        diag_queue.delete();
      end else begin
        if (diag_grant && (diag_queue.size() != 0)) void'(diag_queue.pop_front());
        if (diag_take) diag_queue.push_back(diag_req.addr);
      end
    end
    flush_q     <= {flush_q[2:0], rst_n && diag_flush};
    diag_addr_q <= {diag_addr_q[2:0], diag_front};
  end

  function automatic logic [CbusDataWidth-1:0] diag_word(input logic [CbusAddrWidth-1:0] addr,
                                                         input logic [CbusDataWidth-1:0] key_value);
    logic hit;
    hit = !addr[CbusAddrWidth-1] || (addr[CbusAddrWidth-2:1] == '0);
    return hit ? word_of(addr, key_value) : '0;
  endfunction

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
  logic [CbusDataWidth-1:0]                    key_q2;
  logic [CbusDataWidth-1:0]                    apb_expect;

  assign any_req    = apb_req.valid || rb_req.valid || snap_req.valid || diag_first;
  assign apb_read   = apb_req.valid && !apb_req.write;
  assign rb_first   = rb_req.valid && !apb_req.valid;
  assign snap_first = snap_req.valid && !apb_req.valid && !rb_req.valid;
  assign any_grant  = rb_grant || snap_grant || diag_grant;

  // word of the window read three cycles back, sampled one cycle back
  always_ff @(posedge clk) begin
    apb_addr_q <= {apb_addr_q[ReadAnswer-2:0], apb_req.addr};
    key_q      <= key;
    key_q2     <= key_q;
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
  `DK_ASSERT(a_one_owner, $onehot0({apb_req.valid, rb_grant, snap_grant, diag_grant}), clk, rst_n)

  // diagnostic reads in order, read-only, each answered once or dropped by a flush
  `DK_ASSERT(a_diag_owner, diag_first |-> diag_grant ##1 (cbus_req.valid && !cbus_req.write
             && (cbus_req.addr == $past(diag_front)) && (cbus_req.wdata == '0)), clk, rst_n)
  `DK_ASSERT(a_diag_waits, !diag_first |-> !diag_grant, clk, rst_n)
  `DK_ASSERT(a_diag_never_writes, diag_grant |=> cbus_req.valid && !cbus_req.write, clk, rst_n)
  `DK_ASSERT(a_diag_room, diag_ready |-> (diag_waiting < 2'd2), clk, rst_n)
  `DK_ASSERT(a_diag_ready, (out_q && (diag_waiting < 2'd2)) |-> diag_ready, clk, rst_n)
  `DK_ASSERT(a_diag_answer,
             diag_grant |-> ##4 ((flush_q[2:0] != '0) ? !diag_rsp.valid : (diag_rsp.valid
             && (diag_rsp.rdata == diag_word(diag_addr_q[3], key_q2)))), clk, rst_n)
  `DK_ASSERT(a_diag_no_extra, !diag_grant |-> ##4 !diag_rsp.valid, clk, rst_n)
  `DK_ASSERT(a_diag_flush_quiet, diag_flush |=> !diag_rsp.valid ##1 !diag_rsp.valid ##1
             !diag_rsp.valid ##1 !diag_rsp.valid, clk, rst_n)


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
  int unsigned diag_grants;
  int unsigned diag_waits;
  int unsigned diag_answers;
  int unsigned diag_full;
  int unsigned diag_dropped;
  int unsigned diag_streak;
  int unsigned diag_run;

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
    if (rst_n && diag_grant) diag_grants++;
    if (rst_n && (diag_waiting != '0) && !diag_grant) diag_waits++;
    if (rst_n && diag_rsp.valid) diag_answers++;
    if (rst_n && out_q && !diag_ready) diag_full++;
    if (rst_n && $past(diag_grant, 4) && !diag_rsp.valid) diag_dropped++;
    diag_run = (rst_n && diag_grant) ? diag_run + 1 : 0;
    if (diag_run > diag_streak) diag_streak = diag_run;
  end

  task automatic report();
    $display("ckpt_arb sim: seed %0d, %0d cycles, %0d reset cycles", seed, Cycles, resets);
    $display("ckpt_arb sim: window %0d reads answered, %0d writes", window_reads, window_writes);
    $display("ckpt_arb sim: %0d window answers next to a foreign read answer", foreign_next);
    $display("ckpt_arb sim: %0d bus requests without a hit", misses);
    $display("ckpt_arb sim: rollback %0d grants, %0d waits, snapshot %0d grants, %0d waits",
             rb_grants, rb_waits, snap_grants, snap_waits);
    $display("ckpt_arb sim: diagnostic %0d grants, %0d waits, %0d answers, %0d dropped by a flush",
             diag_grants, diag_waits, diag_answers, diag_dropped);
    $display("ckpt_arb sim: diagnostic buffer full in %0d cycles, longest run of grants %0d",
             diag_full, diag_streak);
    if ((window_reads == 0) || (window_writes == 0) || (foreign_next == 0) || (misses == 0)
        || (rb_grants == 0) || (rb_waits == 0) || (snap_grants == 0) || (snap_waits == 0)
        || (diag_grants == 0) || (diag_waits == 0) || (diag_answers == 0) || (diag_full == 0)
        || (diag_dropped == 0) || (diag_streak < 3)) begin
      $fatal(1, "ckpt_arb sim: FAIL");
    end
    $finish;
  endtask

endmodule
