// ============================================================================
// dk_flag_window.sv : hang-over of a flagged vector over a window
// ============================================================================

`include "dk_assert.svh"

module dk_flag_window #(
  parameter int unsigned Window = 12
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic flush_i,
  input  logic valid_i,
  input  logic flagged_i,
  output logic window_o
);

  localparam int unsigned CountWidth = $clog2(Window + 1);

  // vectors still inside the window of the last flagged vector
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else if (valid_i) begin
      if (flagged_i) begin
        count_q <= CountWidth'(Window);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign window_o = flagged_i || (count_q != '0);

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_count_in_window, count_q <= CountWidth'(Window), clk_i, rst_ni)
  `DK_ASSERT(a_flag_opens_window, valid_i && flagged_i && !flush_i |=> window_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
