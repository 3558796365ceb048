// ============================================================================
// gl_reset_tb.v : gate-level unit leaves reset with known controls
// ============================================================================

`timescale 1ps / 1ps

module gl_reset_tb;

  localparam integer ResetCycles = 8;
  localparam integer CheckCycles = 64;

  integer errors = 0;
  integer cycle;

  `include "gl_ports.vh"

  // clock
  initial clk_i = 1'b0;
  always #1250 clk_i = ~clk_i;

  // Every flop starts at X. Reset is asserted after the first edge, so the
  // clock alone clears nothing, and inputs change on the falling edge.
  initial begin
    rst_ni = 1'b1;
    drive_inputs;
    @(posedge clk_i);
    #1 rst_ni = 1'b0;

    for (cycle = -ResetCycles; cycle < 0; cycle = cycle + 1) begin
      @(negedge clk_i);
      drive_inputs;
      check_outputs(cycle);
    end

    rst_ni = 1'b1;
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      drive_inputs;
      check_outputs(cycle);
    end

    if (errors == 0) begin
      $display("PASS gl-reset: control outputs known over %0d cycles in reset and %0d after",
               ResetCycles, CheckCycles);
    end else begin
      $display("FAIL gl-reset: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
