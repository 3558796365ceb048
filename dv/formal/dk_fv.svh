// ============================================================================
// dk_fv.svh : property macros of the formal harnesses
// ============================================================================

`ifndef DK_FV_SVH
`define DK_FV_SVH

// The harnesses are read by the formal front end with SYNTHESIS defined, so
// these macros stay visible there. Each takes one expression, the form the
// front end accepts.

// property holds on every clock
`define DK_FV_ASSERT(name, prop, clk) \
  name : assert property (@(posedge clk) (prop));

// environment constraint on every clock
`define DK_FV_ASSUME(name, prop, clk) \
  name : assume property (@(posedge clk) (prop));

// property of combinational logic, checked on every input
`define DK_FV_CHECK(name, prop) \
  always_comb name : assert (prop);

`endif
