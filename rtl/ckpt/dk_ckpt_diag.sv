// ============================================================================
// dk_ckpt_diag.sv : diagnostic read buffer and answer return
// ============================================================================

`include "dk_assert.svh"

module dk_ckpt_diag
  import dk_pkg::*;
(
  input logic clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // reads of dk_diag
  input  cbus_rd_req_t req_i,
  input  logic         flush_i,
  output logic         ready_o,

  // oldest buffered read towards the arbiter
  output cbus_rd_req_t head_o,
  input  logic         grant_i,

  // ORed answers of the holders, answers to dk_diag
  input  cbus_rsp_t    cbus_rsp_i,
  output cbus_rd_rsp_t rsp_o
);

  localparam int unsigned Entries = 2;
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Entries);

  // the arbiter's bus register, then the holder's two cycles
  localparam int unsigned ReadDepth = CbusLatency + 1;

  cbus_rd_req_t [      Entries-1:0] slot_q;
  logic         [   CountWidth-1:0] count_q;
  logic         [   CountWidth-1:0] count_d;
  logic                             ready_q;
  logic         [    ReadDepth-1:0] read_q;
  logic                             rsp_valid_q;
  logic         [CbusDataWidth-1:0] rsp_rdata_q;

  logic                             push;
  logic                             pop;

  // ==========================================================================
  // Request buffer
  // ==========================================================================

  // A flush drops the buffer, the read offered with it and the grant of its
  // cycle, so nothing asked before the flush reaches the bus afterwards.
  assign push = req_i.valid && ready_q && !flush_i;
  assign pop  = grant_i;

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else begin
      count_d = count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d != Full;
    end
  end

  // entry 0 is the head
  always_ff @(posedge clk_i) begin
    if (pop) begin
      slot_q[0] <= (count_q == CountWidth'(1)) ? req_i : slot_q[1];
      slot_q[1] <= req_i;
    end else if (push) begin
      slot_q[count_q[0]] <= req_i;
    end
  end

  always_comb begin
    head_o       = slot_q[0];
    head_o.valid = (count_q != '0) && !flush_i;
  end

  assign ready_o = ready_q;

  // ==========================================================================
  // Answer return
  // ==========================================================================

  // The answer to a read granted in cycle g is on the ORed answers in g + 3
  // and leaves here in g + 4. A flush clears the reads in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      rsp_valid_q <= 1'b0;
    end else if (flush_i) begin
      read_q      <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      read_q      <= {read_q[ReadDepth-2:0], grant_i};
      rsp_valid_q <= read_q[ReadDepth-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_rdata_q <= '0;
    end else if (read_q[ReadDepth-1]) begin
      rsp_rdata_q <= cbus_rsp_i.rdata;
    end
  end

  assign rsp_o.valid = rsp_valid_q;
  assign rsp_o.rdata = rsp_rdata_q;

  logic unused_hit;
  assign unused_hit = cbus_rsp_i.hit;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_count_legal, count_q <= Full, clk_i, rst_ni)
  `DK_ASSERT(a_full_not_ready, (count_q == Full) |-> !ready_q, clk_i, rst_ni)
  `DK_ASSERT(a_grant_head, grant_i |-> head_o.valid, clk_i, rst_ni)
  `DK_ASSERT(a_no_push_full, push |-> (count_q != Full), clk_i, rst_ni)
  `DK_ASSERT(a_flush_quiet, flush_i |=> (read_q == '0) && !rsp_valid_q && (count_q == '0), clk_i,
             rst_ni)
  `DK_ASSERT_KNOWN(a_ready_known, ready_q, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_q, clk_i, rst_ni)

endmodule
