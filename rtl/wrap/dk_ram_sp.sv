// ============================================================================
// dk_ram_sp.sv : single-port 2048x39 RAM, simulation model
// ============================================================================

// Behaviour of the fakeram7_2048x39 macro: one port, registered read data,
// no write mask. Layout replaces this body with the macro.
module dk_ram_sp #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 39,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
