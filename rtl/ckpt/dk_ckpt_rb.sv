// ============================================================================
// dk_ckpt_rb.sv : rollback reads, decoding and bus writes
// ============================================================================

`include "dk_assert.svh"

module dk_ckpt_rb
  import dk_pkg::*;
  import dk_ckpt_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // control: start taken in this cycle, stop or flush in this cycle
  input  logic start_i,
  input  logic stop_i,
  output logic busy_o,

  // bank read port of the selected bank
  output logic                     ram_re_o,
  output logic [CkptAddrWidth-1:0] ram_addr_o,
  input  logic [CkptCodeWidth-1:0] ram_rdata_i,

  // bus writes in list order, in cycles without an APB request
  input  logic      [CbusAddrWidth-1:0] addr_i,
  input  logic                          last_i,
  output logic                          step_o,
  output cbus_req_t                     req_o,
  input  logic                          grant_i,
  input  logic                          free_i,

  // events
  output logic corrected_o,
  output logic uncorrectable_o,
  output logic done_o
);

  localparam int unsigned Words = ckpt_words_of(ApBuild);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PtrWidth = $clog2(QueueDepth);
  localparam int unsigned CountWidth = PtrWidth + 1;
  localparam int unsigned LeadCycles = 2;
  localparam int unsigned LeadWidth = 2;

  localparam logic [CkptAddrWidth-1:0] LastWord = CkptAddrWidth'(Words - 1);
  localparam logic [CountWidth-1:0] Credits = CountWidth'(QueueDepth);

  logic                           busy_q;
  logic                           done_q;
  logic       [    LeadWidth-1:0] lead_q;

  logic                           issue_q;
  logic       [CkptAddrWidth-1:0] read_addr_q;
  logic                           more_q;
  logic                           read_valid_q;
  logic       [   CountWidth-1:0] credit_q;

  ckpt_word_t                     queue_q      [QueueDepth];
  logic       [     PtrWidth-1:0] push_ptr_q;
  logic       [     PtrWidth-1:0] pop_ptr_q;
  logic       [   CountWidth-1:0] fill_q;

  ckpt_word_t                     decoded;
  ckpt_word_t                     head;
  logic                           head_valid;
  logic       [CkptDataWidth-1:0] fixed;

  logic                           take;
  logic                           reject;
  logic                           finish;
  logic                           issue_next;

  // ==========================================================================
  // Bank reads, at most one credit per queue entry
  // ==========================================================================

  assign issue_next = busy_q && more_q && (credit_q < Credits);
  assign ram_re_o   = issue_q;
  assign ram_addr_o = read_addr_q;

  // ==========================================================================
  // Decode stage
  // ==========================================================================

  dk_ckpt_dec u_dec (
    .code_i(ram_rdata_i),
    .word_o(decoded)
  );

  // ==========================================================================
  // Correction stage and bus write
  // ==========================================================================

  assign head       = queue_q[pop_ptr_q];
  assign head_valid = fill_q != '0;

  dk_ckpt_fix u_fix (
    .word_i(head),
    .data_o(fixed)
  );

  always_comb begin
    req_o       = '0;
    req_o.valid = busy_q && head_valid && !head.uncorrectable && !stop_i;
    req_o.write = 1'b1;
    req_o.addr  = addr_i;
    req_o.wdata = fixed;
  end

  // an uncorrectable word ends the rollback in the cycle its write would take
  assign take   = grant_i;
  assign reject = busy_q && head_valid && head.uncorrectable && free_i && !stop_i;
  assign finish = stop_i || reject || done_q;
  assign step_o = take;

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      lead_q       <= '0;
      issue_q      <= 1'b0;
      read_addr_q  <= '0;
      more_q       <= 1'b0;
      read_valid_q <= 1'b0;
      credit_q     <= '0;
      push_ptr_q   <= '0;
      pop_ptr_q    <= '0;
      fill_q       <= '0;
    end else if (start_i) begin
      busy_q       <= !stop_i;
      done_q       <= 1'b0;
      lead_q       <= LeadWidth'(LeadCycles);
      issue_q      <= !stop_i;
      read_addr_q  <= '0;
      more_q       <= Words > 1;
      read_valid_q <= 1'b0;
      credit_q     <= CountWidth'(1);
      push_ptr_q   <= '0;
      pop_ptr_q    <= '0;
      fill_q       <= '0;
    end else if (busy_q && finish) begin
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      issue_q      <= 1'b0;
      more_q       <= 1'b0;
      read_valid_q <= 1'b0;
      credit_q     <= '0;
      fill_q       <= '0;
    end else if (busy_q) begin
      done_q <= take && last_i;
      if (lead_q != '0) begin
        lead_q <= lead_q - LeadWidth'(1);
      end
      issue_q <= issue_next;
      if (issue_next) begin
        read_addr_q <= read_addr_q + CkptAddrWidth'(1);
        more_q      <= (read_addr_q + CkptAddrWidth'(1)) != LastWord;
      end
      read_valid_q <= issue_q;
      credit_q     <= credit_q + CountWidth'(issue_next) - CountWidth'(take);
      if (read_valid_q) begin
        push_ptr_q <= push_ptr_q + PtrWidth'(1);
      end
      if (take) begin
        pop_ptr_q <= pop_ptr_q + PtrWidth'(1);
      end
      fill_q <= fill_q + CountWidth'(read_valid_q) - CountWidth'(take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      queue_q[push_ptr_q] <= decoded;
    end
  end

  assign busy_o          = busy_q;
  assign corrected_o     = take && head.corrected;
  assign uncorrectable_o = reject;
  assign done_o          = done_q && !stop_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `DK_ASSERT(a_grant_requested, grant_i |-> req_o.valid && free_i, clk_i, rst_ni)
  `DK_ASSERT(a_clean_write, req_o.valid |-> !head.uncorrectable, clk_i, rst_ni)
  `DK_ASSERT(a_queue_room, read_valid_q |-> (fill_q < Credits) || take, clk_i, rst_ni)
  `DK_ASSERT(a_head_ready, (busy_q && (lead_q == '0) && !done_q && free_i) |-> head_valid, clk_i,
             rst_ni)
  `DK_ASSERT(a_last_write_last_read, (take && last_i) |-> !more_q && !issue_q && !read_valid_q,
             clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_req_known, req_o.valid, clk_i, rst_ni)

`ifndef SYNTHESIS
  // a word passed as correctable lies within one bit of the code of its fix
  logic [CkptDataWidth-1:0] check_data;
  logic [CkptCodeWidth-1:0] check_code;

  dk_ckpt_fix u_check_fix (
    .word_i(decoded),
    .data_o(check_data)
  );

  dk_ckpt_enc u_check_enc (
    .data_i(check_data),
    .code_o(check_code)
  );

  `DK_ASSERT(a_correctable_near_code, (read_valid_q && !decoded.uncorrectable) |-> ($countones
                                      (check_code ^ ram_rdata_i) <= 1), clk_i, rst_ni)
  `DK_ASSERT(
      a_clean_exact,
      (read_valid_q && !decoded.uncorrectable && !decoded.corrected) |-> (check_code == ram_rdata_i),
      clk_i, rst_ni)
`endif

endmodule
