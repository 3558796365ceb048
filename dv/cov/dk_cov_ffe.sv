// ============================================================================
// dk_cov_ffe.sv : FFE coefficient collision and training cover points
// ============================================================================

module dk_cov_ffe (
  input logic clk_i,
  input logic rst_ni,
  input logic bus_i,
  input logic init_i,
  input logic preset_i,
  input logic update_i,
  input logic precond_i
);

  c_ffe_bus_update:     cover property (@(posedge clk_i) rst_ni && bus_i && update_i);
  c_ffe_bus_init:       cover property (@(posedge clk_i) rst_ni && bus_i && init_i);
  c_ffe_preset_init:    cover property (@(posedge clk_i) rst_ni && init_i && preset_i);
  c_ffe_precond_update: cover property (@(posedge clk_i) rst_ni && update_i && precond_i);

endmodule

bind dk_ffe dk_cov_ffe u_cov_ffe (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .bus_i     (u_coef.bus_write),
  .init_i    (adapt_i.ffe_init),
  .preset_i  (train_i.preset),
  .update_i  (u_coef.upd_write),
  .precond_i (u_lms.tag_q[u_lms.WriteStage].precond)
);
