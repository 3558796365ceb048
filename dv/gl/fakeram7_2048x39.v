// ============================================================================
// fakeram7_2048x39.v : checkpoint RAM macro model for gate-level runs
// ============================================================================

// The platform's model ORs write data into the word and has a specify path
// that Icarus rejects, so the gate-level runs use this one. It behaves as
// the simulation branch of dk_ram_sp: contents start unknown, and read data
// holds in cycles without a read.
module fakeram7_2048x39 (
  input             clk,
  input             ce_in,
  input             we_in,
  input      [10:0] addr_in,
  input      [38:0] wd_in,
  output reg [38:0] rd_out
);

  reg [38:0] mem [0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
