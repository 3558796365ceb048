// ============================================================================
// dk_ckpt_snap.sv : snapshot reads, encoding and bank writes
// ============================================================================

`include "dk_assert.svh"

module dk_ckpt_snap
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // control: start taken in this cycle, abandon condition of this cycle
  input  logic start_i,
  input  logic abandon_i,
  output logic busy_o,
  output logic done_o,
  output logic abandoned_o,

  // bus reads in list order
  input  logic      [CbusAddrWidth-1:0] addr_i,
  input  logic                          last_i,
  output logic                          step_o,
  output cbus_req_t                     req_o,
  input  logic                          grant_i,
  input  logic      [CbusDataWidth-1:0] rdata_i,

  // bank write port
  input  ckpt_inject_t                     inject_i,
  output logic                             ram_we_o,
  output logic         [CkptAddrWidth-1:0] ram_addr_o,
  output logic         [CkptCodeWidth-1:0] ram_wdata_o
);

  localparam int unsigned Words = ckpt_words_of(ApBuild);
  localparam logic [CkptAddrWidth-1:0] LastWord = CkptAddrWidth'(Words - 1);

  // the arbiter's bus register, then the holder's two cycles
  localparam int unsigned ReadDepth = CbusLatency + 1;

  logic                     busy_q;
  logic                     issue_q;
  logic [    ReadDepth-1:0] read_q;
  logic                     write_q;
  logic [CkptAddrWidth-1:0] word_q;
  logic [CkptCodeWidth-1:0] code_q;

  logic                     running;
  logic                     abandon;
  logic                     write_last;
  logic [CkptCodeWidth-1:0] code;
  logic [CkptCodeWidth-1:0] inject_mask;

  // A snapshot runs from the cycle its start is taken, so the abandon
  // conditions of that cycle already apply to it.
  assign running    = busy_q || start_i;
  assign abandon    = running && abandon_i;
  assign write_last = word_q == LastWord;

  // ==========================================================================
  // Read requests
  // ==========================================================================

  always_comb begin
    req_o       = '0;
    req_o.valid = busy_q && issue_q && !abandon_i;
    req_o.addr  = addr_i;
  end

  assign step_o = grant_i;

  // ==========================================================================
  // Encoding of the returned word
  // ==========================================================================

  dk_ckpt_enc u_enc (
    .data_i(rdata_i),
    .code_o(code)
  );

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      issue_q <= 1'b0;
      read_q  <= '0;
      write_q <= 1'b0;
      word_q  <= '0;
    end else begin
      if (abandon || (write_q && write_last)) begin
        busy_q  <= 1'b0;
        issue_q <= 1'b0;
        read_q  <= '0;
        write_q <= 1'b0;
      end else begin
        if (start_i) begin
          busy_q  <= 1'b1;
          issue_q <= 1'b1;
          word_q  <= '0;
        end else if (grant_i && last_i) begin
          issue_q <= 1'b0;
        end
        read_q  <= {read_q[ReadDepth-2:0], grant_i};
        write_q <= read_q[ReadDepth-1];
        if (write_q) begin
          word_q <= word_q + CkptAddrWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q[ReadDepth-1]) begin
      code_q <= code;
    end
  end

  // ==========================================================================
  // Bank write with error injection
  // ==========================================================================

  always_comb begin
    inject_mask = '0;
    if (inject_i.en && (inject_i.index == word_q)) begin
      for (int unsigned j = 0; j < CkptCodeWidth; j++) begin
        inject_mask[j] = (inject_i.bit_a == CkptBitWidth'(j))
                      || (inject_i.double_bit && (inject_i.bit_b == CkptBitWidth'(j)));
      end
    end
  end

  assign ram_we_o    = write_q && !abandon_i;
  assign ram_addr_o  = word_q;
  assign ram_wdata_o = code_q ^ inject_mask;

  assign busy_o      = busy_q;
  assign done_o      = write_q && write_last && !abandon_i;
  assign abandoned_o = abandon;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `DK_ASSERT(a_grant_requested, grant_i |-> req_o.valid, clk_i, rst_ni)
  `DK_ASSERT(a_last_read_is_last_word,
             (grant_i && last_i) |-> ##(ReadDepth+1) (!write_q || write_last), clk_i, rst_ni)
  `DK_ASSERT(a_no_write_idle, write_q |-> busy_q, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_ram_we_known, ram_we_o, clk_i, rst_ni)

endmodule
