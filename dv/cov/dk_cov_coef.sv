// ============================================================================
// dk_cov_coef.sv : canceller coefficient collision cover points
// ============================================================================

module dk_cov_coef (
  input logic clk_i,
  input logic rst_ni,
  input logic echo_i,
  input logic bus_update_i
);

  c_echo_bus_update: cover property (@(posedge clk_i) rst_ni && echo_i && bus_update_i);
  c_next_bus_update: cover property (@(posedge clk_i) rst_ni && !echo_i && bus_update_i);

endmodule

// the word of a bus write within the block being updated
bind dk_canc_coef dk_cov_coef u_cov_coef (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .echo_i       (Sets == 1),
  .bus_update_i (bus_write && upd_valid_i && ((bus_index % Taps) / BlockTaps == upd_block_i))
);
