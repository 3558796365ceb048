// ============================================================================
// dk_cov_shadow.sv : precoder shadow set collision cover point
// ============================================================================

module dk_cov_shadow (
  input logic clk_i,
  input logic rst_ni,
  input logic bus_load_i
);

  c_thp_bus_load: cover property (@(posedge clk_i) rst_ni && bus_load_i);

endmodule

bind dk_thp_shadow dk_cov_shadow u_cov_shadow (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .bus_load_i (bus_write && ld_write && (bus_pair == ld_pair_i) && (bus_tap == ld_tap_i))
);
