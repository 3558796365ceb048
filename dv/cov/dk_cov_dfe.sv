// ============================================================================
// dk_cov_dfe.sv : DFE coefficient collision and training cover points
// ============================================================================

module dk_cov_dfe (
  input logic clk_i,
  input logic rst_ni,
  input logic bus_i,
  input logic init_i,
  input logic preset_i,
  input logic update_i,
  input logic block_i
);

  c_dfe_bus_update:  cover property (@(posedge clk_i) rst_ni && bus_i && update_i);
  c_dfe_bus_init:    cover property (@(posedge clk_i) rst_ni && bus_i && init_i);
  c_dfe_preset_init: cover property (@(posedge clk_i) rst_ni && init_i && preset_i);
  c_dfe_gain_block:  cover property (@(posedge clk_i) rst_ni && block_i);

endmodule

// a gain block completes on an unflagged TRAIN vector
bind dk_dfe dk_cov_dfe u_cov_dfe (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .bus_i    (bus_write),
  .init_i   (init),
  .preset_i (train_i.preset),
  .update_i (upd),
  .block_i  (term_valid_q && term_train_q && term_clean_q && block_done && !ctrl_i.flush)
);
