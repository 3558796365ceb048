// ============================================================================
// dk_fv_ckpt_arb.sv : bus arbiter and window answer with modeled holders
// ============================================================================

`include "dk_fv.svh"

module dk_fv_ckpt_arb
  import dk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB side of the coefficient window
  input  logic        strobe_i,
  input  logic        xfer_i,
  input  logic        done_i,
  input  logic        error_i,
  input  logic        write_i,
  input  logic        sel_addr_i,
  input  logic        sel_wdata_i,
  input  logic        sel_cmd_i,
  input  logic        sel_commit_i,
  input  logic [31:0] wdata_i,
  input  logic [ 3:0] strb_i,
  output logic        wait_o,
  output logic        error_o,
  output logic [31:0] coef_rdata_o,

  // rollback, snapshot and diagnostic requesters
  input  cbus_req_t    rb_req_i,
  input  cbus_req_t    snap_req_i,
  output logic         rb_grant_o,
  output logic         snap_grant_o,
  input  cbus_rd_req_t diag_req_i,
  input  logic         diag_flush_i,
  output logic         diag_ready_o,
  output logic         diag_grant_o,
  output cbus_rd_rsp_t diag_rsp_o,

  // bus, the word the holders sample and their ORed answer
  input  logic      [CbusDataWidth-1:0] key_i,
  output cbus_req_t                     apb_req_o,
  output cbus_req_t                     cbus_req_o,
  output cbus_rsp_t                     cbus_rsp_o,
  output logic                          take_o,
  output logic      [CbusDataWidth-1:0] expect_o
);

  localparam int unsigned HolderWidth = $clog2(CbusHolders);

  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [HolderWidth-1:0]   holder;
    logic [CbusAddrWidth-1:0] addr;
  } sample_t;

  typedef struct packed {
    logic                     valid;
    logic [HolderWidth-1:0]   holder;
    logic [CbusDataWidth-1:0] rdata;
  } answer_t;

  // ==========================================================================
  // Holders
  // ==========================================================================

  // Every address below 0x1000 and the two timing words hit, the rest of the
  // timing range misses. The word read is the address XOR a key that is free
  // in every cycle, so an answer taken from another request or another cycle
  // differs.
  function automatic logic holder_hit(input logic [CbusAddrWidth-1:0] addr);
    return !addr[CbusAddrWidth-1] || (addr[CbusAddrWidth-2:1] == '0);
  endfunction

  function automatic logic [HolderWidth-1:0] holder_of(input logic [CbusAddrWidth-1:0] addr);
    if (addr[CbusAddrWidth-1]) begin
      return HolderWidth'(CbusIdxTim);
    end
    return HolderWidth'(addr[CbusAddrWidth-2:0] % (CbusHolders - 1));
  endfunction

  function automatic logic [CbusDataWidth-1:0] word_of(input logic [CbusAddrWidth-1:0] addr,
                                                       input logic [CbusDataWidth-1:0] key);
    return key ^ {addr[CbusAddrWidth-1:4], 10'd0, addr};
  endfunction

  sample_t                     sample_q;
  answer_t                     answer_q;
  cbus_rsp_t [CbusHolders-1:0] holder_rsp;

  // request cycle decoded, word sampled in the cycle after, answer registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      answer_q <= '0;
    end else begin
      sample_q.valid  <= cbus_req_o.valid && holder_hit(cbus_req_o.addr);
      sample_q.write  <= cbus_req_o.write;
      sample_q.holder <= holder_of(cbus_req_o.addr);
      sample_q.addr   <= cbus_req_o.addr;
      answer_q.valid  <= sample_q.valid;
      answer_q.holder <= sample_q.holder;
      answer_q.rdata  <= (sample_q.valid && !sample_q.write) ? word_of(sample_q.addr, key_i) : '0;
    end
  end

  for (genvar h = 0; h < CbusHolders; h++) begin : g_holder
    logic hit;
    assign hit                 = answer_q.valid && (answer_q.holder == HolderWidth'(h));
    assign holder_rsp[h].hit   = hit;
    assign holder_rsp[h].rdata = hit ? answer_q.rdata : '0;
  end

  // top level OR of the answers
  always_comb begin
    cbus_rsp_o = '0;
    for (int h = 0; h < CbusHolders; h++) begin
      cbus_rsp_o.hit |= holder_rsp[h].hit;
      cbus_rsp_o.rdata |= holder_rsp[h].rdata;
    end
  end

  // ==========================================================================
  // Window, arbiter and diagnostic buffer
  // ==========================================================================

  cbus_rd_req_t diag_head;

  dk_coef_window u_window (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .strobe_i    (strobe_i),
    .xfer_i      (xfer_i),
    .done_i      (done_i),
    .error_i     (error_i),
    .write_i     (write_i),
    .sel_addr_i  (sel_addr_i),
    .sel_wdata_i (sel_wdata_i),
    .sel_cmd_i   (sel_cmd_i),
    .sel_commit_i(sel_commit_i),
    .wdata_i     (wdata_i),
    .strb_i      (strb_i),
    .wait_o      (wait_o),
    .error_o     (error_o),
    .coef_addr_o (),
    .coef_wdata_o(),
    .coef_rdata_o(coef_rdata_o),
    .commit_o    (),
    .cbus_req_o  (apb_req_o),
    .cbus_rsp_i  (cbus_rsp_o)
  );

  dk_ckpt_arb u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req_o),
    .rb_req_i    (rb_req_i),
    .snap_req_i  (snap_req_i),
    .diag_req_i  (diag_head),
    .rb_grant_o  (rb_grant_o),
    .snap_grant_o(snap_grant_o),
    .diag_grant_o(diag_grant_o),
    .cbus_req_o  (cbus_req_o)
  );

  dk_ckpt_diag u_diag (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (diag_req_i),
    .flush_i   (diag_flush_i),
    .ready_o   (diag_ready_o),
    .head_o    (diag_head),
    .grant_i   (diag_grant_o),
    .cbus_rsp_i(cbus_rsp_o),
    .rsp_o     (diag_rsp_o)
  );

  // ==========================================================================
  // Expected diagnostic reads and answers
  // ==========================================================================

  // The requests taken wait in a ring of two in the order taken, and the
  // oldest is owed the first cycle free of the other three requesters. A read
  // granted in g is owed one answer in g + 4, the word of its address as it
  // stands in g + 2, unless a flush falls in g + 1 to g + 3. The diagnostic's
  // own grant is checked against the write bit of the bus in the next cycle.
  logic                                        diag_take;
  logic                                        diag_first;
  logic [              1:0]                    wait_count_q;
  logic [              1:0][CbusAddrWidth-1:0] wait_addr_q;
  logic                                        wait_read_q;
  logic                                        wait_write_q;
  logic [              1:0]                    flight_q;
  logic [              1:0][CbusAddrWidth-1:0] flight_addr_q;
  logic                                        word_valid_q;
  logic [CbusDataWidth-1:0]                    word_q;
  logic                                        answer_valid_q;
  logic [CbusDataWidth-1:0]                    answer_rdata_q;
  logic                                        diag_bus_q;
  logic                                        out_q;

  assign diag_take = diag_req_i.valid && diag_ready_o && !diag_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q   <= '0;
      wait_addr_q    <= '0;
      wait_read_q    <= 1'b0;
      wait_write_q   <= 1'b0;
      flight_q       <= '0;
      flight_addr_q  <= '0;
      word_valid_q   <= 1'b0;
      word_q         <= '0;
      answer_valid_q <= 1'b0;
      answer_rdata_q <= '0;
      diag_bus_q     <= 1'b0;
      out_q          <= 1'b0;
    end else begin
      out_q      <= 1'b1;
      diag_bus_q <= diag_grant_o;
      if (diag_flush_i) begin
        wait_count_q   <= '0;
        wait_read_q    <= wait_write_q;
        flight_q       <= '0;
        word_valid_q   <= 1'b0;
        answer_valid_q <= 1'b0;
      end else begin
        if (diag_take) begin
          wait_addr_q[wait_write_q] <= diag_req_i.addr;
          wait_write_q              <= !wait_write_q;
        end
        if (diag_first) begin
          wait_read_q <= !wait_read_q;
        end
        wait_count_q   <= wait_count_q + 2'(diag_take) - 2'(diag_first);
        flight_q       <= {flight_q[0], diag_first};
        flight_addr_q  <= {flight_addr_q[0], wait_addr_q[wait_read_q]};
        word_valid_q   <= flight_q[1];
        word_q         <= holder_hit(flight_addr_q[1]) ? word_of(flight_addr_q[1], key_i) : '0;
        answer_valid_q <= word_valid_q;
      end
      answer_rdata_q <= word_q;
    end
  end

  // ==========================================================================
  // Expected bus and window answer
  // ==========================================================================

  // The owner is the first valid request in priority order. The answer of a
  // window read raised in cycle g is the word of its address as it stands in
  // g + 2, on the ORed answer in g + 3 and in COEF_RDATA from g + 4. Both
  // are taken from the window's own requests, not from the bus.
  cbus_req_t                                        owner;
  cbus_req_t                                        owner_q;
  logic                                             rb_first;
  logic                                             snap_first;
  logic      [              1:0]                    read_q;
  logic      [              1:0][CbusAddrWidth-1:0] read_addr_q;
  logic                                             take_q;
  logic      [CbusDataWidth-1:0]                    want_q;
  logic      [CbusDataWidth-1:0]                    kept_q;

  always_comb begin
    owner = '0;
    if (apb_req_o.valid) begin
      owner = apb_req_o;
    end else if (rb_req_i.valid) begin
      owner = rb_req_i;
    end else if (snap_req_i.valid) begin
      owner = snap_req_i;
    end else if (diag_first) begin
      owner.valid = 1'b1;
      owner.addr  = wait_addr_q[wait_read_q];
    end
  end

  assign rb_first   = rb_req_i.valid && !apb_req_o.valid;
  assign snap_first = snap_req_i.valid && !apb_req_o.valid && !rb_req_i.valid;
  assign diag_first = (wait_count_q != '0) && !diag_flush_i && !apb_req_o.valid && !rb_req_i.valid
                   && !snap_req_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q     <= '0;
      read_q      <= '0;
      read_addr_q <= '0;
      take_q      <= 1'b0;
      want_q      <= '0;
      kept_q      <= '0;
    end else begin
      owner_q     <= owner;
      read_q      <= {read_q[0], apb_req_o.valid && !apb_req_o.write};
      read_addr_q <= {read_addr_q[0], apb_req_o.addr};
      take_q      <= read_q[1];
      want_q      <= word_of(read_addr_q[1], key_i);
      kept_q      <= take_q ? want_q : coef_rdata_o;
    end
  end

  assign take_o   = take_q;
  assign expect_o = want_q;

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The run begins in reset. Every other input is free in every cycle.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  `DK_FV_ASSUME(m_first_reset, !first_q || !rst_ni, clk_i)

  // ==========================================================================
  // Properties
  // ==========================================================================

  // one owner per cycle, on the bus in the cycle after its grant
  `DK_FV_ASSERT(p_grants, !rst_ni || ((rb_grant_o == rb_first) && (snap_grant_o == snap_first)),
                clk_i)
  `DK_FV_ASSERT(p_one_owner,
                !rst_ni || ((32'(apb_req_o.valid) + 32'(rb_grant_o) + 32'(snap_grant_o)
                             + 32'(diag_grant_o)) <= 1), clk_i)
  `DK_FV_ASSERT(p_bus, !rst_ni || (cbus_req_o == owner_q), clk_i)

  // the diagnostic is granted exactly the cycles free of the other three
  `DK_FV_ASSERT(p_diag_grant, !rst_ni || (diag_grant_o == diag_first), clk_i)

  // a bus cycle granted to the diagnostic is never a write
  `DK_FV_ASSERT(p_diag_never_writes,
                !rst_ni || !diag_bus_q || (cbus_req_o.valid && !cbus_req_o.write), clk_i)

  // ready only with room, and with room after the first cycle out of reset
  `DK_FV_ASSERT(p_diag_ready, !rst_ni || (diag_ready_o == (out_q && (wait_count_q != 2'd2))), clk_i)
  `DK_FV_ASSERT(p_diag_room, !rst_ni || (wait_count_q <= 2'd2), clk_i)

  // each read answered once, in order, with its own word, and nothing else
  `DK_FV_ASSERT(p_diag_answer,
                !rst_ni || ((diag_rsp_o.valid == answer_valid_q)
                            && (!answer_valid_q || (diag_rsp_o.rdata == answer_rdata_q))), clk_i)

  // the window read reaches a holder and its answer is on the OR
  `DK_FV_ASSERT(p_own_answer,
                !rst_ni || !take_q || (cbus_rsp_o.hit && (cbus_rsp_o.rdata == want_q)), clk_i)

  // COEF_RDATA takes exactly that answer, once, and holds otherwise
  `DK_FV_ASSERT(p_rdata, !rst_ni || (coef_rdata_o == kept_q), clk_i)

endmodule
