// ============================================================================
// dk_cov_recov.sv : recovery state cover points
// ============================================================================

module dk_cov_recov
  import dk_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input rec_state_e state_i
);

  c_rec_idle:     cover property (@(posedge clk_i) rst_ni && state_i == RecIdle);
  c_rec_watch:    cover property (@(posedge clk_i) rst_ni && state_i == RecWatch);
  c_rec_rollback: cover property (@(posedge clk_i) rst_ni && state_i == RecRollback);
  c_rec_verify:   cover property (@(posedge clk_i) rst_ni && state_i == RecVerify);
  c_rec_fr_req:   cover property (@(posedge clk_i) rst_ni && state_i == RecFrReq);
  c_rec_readapt:  cover property (@(posedge clk_i) rst_ni && state_i == RecReadapt);
  c_rec_full:     cover property (@(posedge clk_i) rst_ni && state_i == RecFull);

endmodule

bind dk_recov dk_cov_recov u_cov_recov (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .state_i (state_q)
);
