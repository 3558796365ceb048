// ============================================================================
// dk_cov_dfe.sv : DFE coefficient collision cover points
// ============================================================================

module dk_cov_dfe (
  input logic clk_i,
  input logic rst_ni,
  input logic bus_i,
  input logic init_i,
  input logic update_i
);

  c_dfe_bus_update:  cover property (@(posedge clk_i) rst_ni && bus_i && update_i);
  c_dfe_bus_init:    cover property (@(posedge clk_i) rst_ni && bus_i && init_i);

endmodule

bind dk_dfe dk_cov_dfe u_cov_dfe (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .bus_i    (bus_write),
  .init_i   (init),
  .update_i (upd)
);
