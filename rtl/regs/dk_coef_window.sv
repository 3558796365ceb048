// ============================================================================
// dk_coef_window.sv : coefficient window, commit and bus master
// ============================================================================

`include "dk_assert.svh"

module dk_coef_window
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          strobe_i,

  // APB side
  input  logic                          xfer_i,
  input  logic                          done_i,
  input  logic                          error_i,
  input  logic                          write_i,
  input  logic                          sel_addr_i,
  input  logic                          sel_wdata_i,
  input  logic                          sel_cmd_i,
  input  logic                          sel_commit_i,
  input  logic [31:0]                   wdata_i,
  input  logic [3:0]                    strb_i,
  output logic                          wait_o,
  output logic                          error_o,
  output logic [31:0]                   coef_addr_o,
  output logic [31:0]                   coef_wdata_o,
  output logic [31:0]                   coef_rdata_o,
  output logic                          commit_o,

  // coefficient bus request to the arbiter, the ORed answers of the holders
  output cbus_req_t                     cbus_req_o,
  input  cbus_rsp_t                     cbus_rsp_i
);

  localparam int unsigned EchoTaps   = echo_taps_of(ApBuild);
  localparam int unsigned NextTaps   = next_taps_of(ApBuild);
  localparam int unsigned AutoIncBit = 31;
  localparam logic [31:0] AddrMask   = 32'h8000_1FFF;

  // preset words of the FFE and DFE taps
  localparam logic [9:0] FfePresetBase = 10'h1e0;
  localparam logic [9:0] DfePresetBase = 10'h340;

  // request register, arbiter register, then the holder's two cycles
  localparam int unsigned ReadDepth = CbusLatency + 2;

  // ==========================================================================
  // Address map
  // ==========================================================================

  function automatic logic coef_mapped(input logic [CbusAddrWidth-1:0] addr);
    logic [9:0] offset;
    offset = addr[9:0];
    if (addr[CbusAddrWidth-1]) begin
      return (addr == CbusTimPhase) || (addr == CbusTimInteg);
    end
    if (offset < CbusNextBase) begin
      return 32'(offset) < EchoTaps;
    end
    if (offset < CbusFfeBase) begin
      return 32'(offset[5:0]) < NextTaps;
    end
    if (offset < CbusFfeBase + 10'(FfeTaps)) begin
      return 1'b1;
    end
    if ((offset >= FfePresetBase) && (offset < FfePresetBase + 10'(FfeTaps))) begin
      return 1'b1;
    end
    if ((offset > DfePresetBase) && (offset <= DfePresetBase + 10'(DfeTaps))) begin
      return 1'b1;
    end
    if ((offset > CbusThpBase) && (offset <= CbusThpBase + 10'(ThpTaps))) begin
      return 1'b1;
    end
    if ((offset > CbusDfeBase) && (offset <= CbusDfeBase + 10'(DfeTaps))) begin
      return 1'b1;
    end
    return (offset == CbusAgcGain) || (offset == CbusDcAcc) || (offset == CbusBlwAcc)
        || (offset == CbusTimOffset);
  endfunction

  // ==========================================================================
  // Window registers
  // ==========================================================================

  logic [31:0]              addr_q;
  logic [31:0]              addr_d;
  logic [31:0]              wdata_q;
  logic [31:0]              rdata_q;
  logic                     armed_q;
  logic                     commit_q;
  logic [31:0]              byte_mask;

  logic                     pending;
  logic                     issue;
  logic                     read_cmd;
  logic                     launch;
  logic                     next_mapped;

  logic                     read_busy_q;
  logic [ReadDepth-1:0]     read_q;
  logic                     read_rsp;
  cbus_req_t                req_d;
  cbus_req_t                req_q;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b +: 8] = {8{strb_i[b]}};
    end
  end

  // The armed write is issued in the commit strobe and its request leaves
  // from a register in the cycle after. Window accesses wait through the
  // commit strobe and decide in the cycle after it, so a read command is
  // never launched together with the write and its request follows it.
  assign pending  = commit_q && armed_q;
  assign issue    = strobe_i && pending;
  assign read_cmd = sel_cmd_i && write_i && strb_i[0] && wdata_i[0];

  always_comb begin
    addr_d = addr_q;
    if ((issue || launch) && addr_q[AutoIncBit]) begin
      addr_d[CbusAddrWidth-1:0] = addr_q[CbusAddrWidth-1:0] + CbusAddrWidth'(1);
    end
  end

  assign next_mapped = coef_mapped(addr_q[CbusAddrWidth-1:0]);
  assign launch      = xfer_i && read_cmd && !read_busy_q && !pending && next_mapped;

  // ==========================================================================
  // Wait and error
  // ==========================================================================

  always_comb begin
    wait_o  = 1'b0;
    error_o = 1'b0;
    if (read_cmd) begin
      if (pending) begin
        wait_o = 1'b1;
      end else if (read_busy_q) begin
        wait_o = !read_rsp;
      end else begin
        wait_o  = next_mapped;
        error_o = !next_mapped;
      end
    end else if (pending && (sel_addr_i || sel_wdata_i || sel_cmd_i)) begin
      wait_o = 1'b1;
    end else if (sel_wdata_i && write_i) begin
      error_o = !next_mapped;
    end
  end

  // ==========================================================================
  // Read command
  // ==========================================================================

  assign read_rsp = read_q[ReadDepth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_q      <= '0;
      rdata_q     <= '0;
    end else begin
      read_q <= {read_q[ReadDepth-2:0], launch};
      if (launch) begin
        read_busy_q <= 1'b1;
      end else if (done_i && sel_cmd_i) begin
        read_busy_q <= 1'b0;
      end
      if (read_rsp) begin
        rdata_q <= cbus_rsp_i.rdata;
      end
    end
  end

  // ==========================================================================
  // Shadow, arm and commit
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q   <= '0;
      wdata_q  <= '0;
      armed_q  <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      addr_q <= addr_d;
      if (done_i && write_i && !error_i && sel_addr_i) begin
        addr_q <= ((addr_q & ~byte_mask) | (wdata_i & byte_mask)) & AddrMask;
      end

      if (done_i && write_i && !error_i && sel_wdata_i) begin
        wdata_q <= (wdata_q & ~byte_mask) | (wdata_i & byte_mask);
        armed_q <= 1'b1;
      end else if (issue) begin
        armed_q <= 1'b0;
      end

      if (done_i && write_i && !error_i && sel_commit_i && strb_i[0] && wdata_i[0]) begin
        commit_q <= 1'b1;
      end else if (strobe_i) begin
        commit_q <= 1'b0;
      end
    end
  end

  assign commit_o     = strobe_i && commit_q;
  assign coef_addr_o  = addr_q;
  assign coef_wdata_o = wdata_q;
  assign coef_rdata_o = rdata_q;

  // ==========================================================================
  // Bus request register
  // ==========================================================================

  always_comb begin
    req_d = '0;
    if (issue || launch) begin
      req_d.valid = 1'b1;
      req_d.write = issue;
      req_d.addr  = addr_q[CbusAddrWidth-1:0];
    end
    if (issue) begin
      req_d.wdata = wdata_q;
    end
  end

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

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_one_request, !(issue && launch), clk_i, rst_ni)
  `DK_ASSERT(a_read_hit, read_rsp |-> cbus_rsp_i.hit, clk_i, rst_ni)
  `DK_ASSERT(a_no_done_while_pending,
             !(pending && done_i && (sel_addr_i || sel_wdata_i || sel_cmd_i)), clk_i, rst_ni)
  `DK_ASSERT(a_read_busy_one, !(launch && read_busy_q), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
