// ============================================================================
// dk_cov_loop.sv : loop state bus write collision cover point
// ============================================================================

module dk_cov_loop (
  input logic clk_i,
  input logic rst_ni,
  input logic bus_update_i
);

  c_loop_bus_update: cover property (@(posedge clk_i) rst_ni && bus_update_i);

endmodule

bind dk_loop_reg dk_cov_loop u_cov_loop (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .bus_update_i (write_i && update_i)
);
