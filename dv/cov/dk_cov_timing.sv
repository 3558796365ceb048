// ============================================================================
// dk_cov_timing.sv : timing loop bus write collision cover points
// ============================================================================

module dk_cov_timing (
  input logic clk_i,
  input logic rst_ni,
  input logic phase_i,
  input logic integ_i
);

  c_timing_bus_phase: cover property (@(posedge clk_i) rst_ni && phase_i);
  c_timing_bus_integ: cover property (@(posedge clk_i) rst_ni && integ_i);

endmodule

bind dk_timing dk_cov_timing u_cov_timing (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .phase_i (req_phase && loop_update),
  .integ_i (req_integ && integ_update)
);
