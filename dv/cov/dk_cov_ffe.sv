// ============================================================================
// dk_cov_ffe.sv : FFE coefficient collision cover points
// ============================================================================

module dk_cov_ffe (
  input logic clk_i,
  input logic rst_ni,
  input logic bus_i,
  input logic init_i,
  input logic update_i
);

  c_ffe_bus_update:  cover property (@(posedge clk_i) rst_ni && bus_i && update_i);
  c_ffe_bus_init:    cover property (@(posedge clk_i) rst_ni && bus_i && init_i);

endmodule

bind dk_ffe dk_cov_ffe u_cov_ffe (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .bus_i    (bus_write),
  .init_i   (adapt_i.ffe_init),
  .update_i (upd_write)
);
