// ============================================================================
// dk_cbus_port.sv : coefficient bus port of a holder
// ============================================================================

`include "dk_assert.svh"

module dk_cbus_port
  import dk_pkg::*;
#(
  parameter int unsigned Words     = 256,
  parameter int unsigned DataWidth = 26,
  parameter bit          Signed    = 1'b1,
  localparam int unsigned IndexWidth = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic                  clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // request cycle, decoded by the holder
  input  cbus_req_t             req_i,
  input  logic                  hit_i,
  input  logic [IndexWidth-1:0] index_i,

  // access cycle: a write lands at its end, a read samples the word
  output logic                  write_o,
  output logic [IndexWidth-1:0] index_o,
  output logic [DataWidth-1:0]  wdata_o,
  input  logic [DataWidth-1:0]  rword_i,

  output cbus_rsp_t             rsp_o
);

  // ==========================================================================
  // Request register
  // ==========================================================================

  logic                  hit_q;
  logic                  write_q;
  logic [IndexWidth-1:0] index_q;
  logic [DataWidth-1:0]  wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q   <= 1'b0;
      write_q <= 1'b0;
      index_q <= '0;
      wdata_q <= '0;
    end else begin
      hit_q <= req_i.valid && hit_i;
      if (req_i.valid && hit_i) begin
        write_q <= req_i.write;
        index_q <= index_i;
        wdata_q <= req_i.wdata[DataWidth-1:0];
      end
    end
  end

  assign write_o = hit_q && write_q;
  assign index_o = index_q;
  assign wdata_o = wdata_q;

  // ==========================================================================
  // Response, two cycles after the request
  // ==========================================================================

  logic [CbusDataWidth-1:0] rword_ext;
  cbus_rsp_t                rsp_d;
  cbus_rsp_t                rsp_q;

  if (DataWidth < CbusDataWidth) begin : g_extend
    logic fill_bit;
    assign fill_bit  = Signed && rword_i[DataWidth-1];
    assign rword_ext = {{(CbusDataWidth-DataWidth){fill_bit}}, rword_i};
  end else begin : g_full
    assign rword_ext = rword_i;
  end

  always_comb begin
    rsp_d = '0;
    if (hit_q) begin
      rsp_d.hit = 1'b1;
      if (!write_q) begin
        rsp_d.rdata = rword_ext;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

  // the holder decodes the address
  logic unused_addr;
  assign unused_addr = ^req_i.addr;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_rsp_known, rsp_o, clk_i, rst_ni)
  `DK_ASSERT(a_rsp_after_req, rsp_o.hit |-> $past(req_i.valid, CbusLatency), clk_i, rst_ni)
  `DK_ASSERT(a_rdata_only_on_hit, !rsp_o.hit |-> (rsp_o.rdata == '0), clk_i, rst_ni)
  `DK_ASSERT(a_index_in_range, (req_i.valid && hit_i) |-> (32'(index_i) < Words), clk_i, rst_ni)

endmodule
