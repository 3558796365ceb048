// ============================================================================
// dk_assert.svh : concurrent assertion macros
// ============================================================================

`ifndef DK_ASSERT_SVH
`define DK_ASSERT_SVH

// Assertions are compiled for simulation only. Synthesis and the formal
// front end define SYNTHESIS and see nothing.
`ifndef SYNTHESIS

// property holds on every clock out of reset
`define DK_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// property holds on every clock, reset or not
`define DK_ASSERT_ALWAYS(name, prop, clk) \
  name : assert property (@(posedge clk) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// signal is never unknown out of reset
`define DK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: assertion %s failed", `"name`");

`define DK_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define DK_ASSERT(name, prop, clk, rst_n)
`define DK_ASSERT_ALWAYS(name, prop, clk)
`define DK_ASSERT_KNOWN(name, sig, clk, rst_n)
`define DK_COVER(name, prop, clk, rst_n)

`endif

`endif
