// ============================================================================
// dk_ram_sp.sv : single-port 2048x39 RAM wrapper
// ============================================================================

// One port, registered read data and no write mask, as the fakeram7_2048x39
// macro. Synthesis places the macro; simulation uses the model below, whose
// read data holds in cycles without a read.
module dk_ram_sp #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 39,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  if (Depth != 2048 || Width != 39) begin : g_no_macro
    $error("dk_ram_sp: no macro of %0d x %0d", Depth, Width);
  end

  fakeram7_2048x39 u_macro (
    .clk    (clk_i),
    .ce_in  (ce_i),
    .we_in  (we_i),
    .addr_in(addr_i),
    .wd_in  (wdata_i),
    .rd_out (rdata_o)
  );

`else

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

endmodule
