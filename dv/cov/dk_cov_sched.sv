// ============================================================================
// dk_cov_sched.sv : schedule phase cover points
// ============================================================================

module dk_cov_sched
  import dk_pkg::*;
(
  input logic   clk_i,
  input logic   rst_ni,
  input phase_e phase_i
);

  c_phase_off:  cover property (@(posedge clk_i) rst_ni && phase_i == PhaseOff);
  c_phase_hold: cover property (@(posedge clk_i) rst_ni && phase_i == PhaseHold);
  c_phase_qset: cover property (@(posedge clk_i) rst_ni && phase_i == PhaseQset);
  c_phase_qcan: cover property (@(posedge clk_i) rst_ni && phase_i == PhaseQcan);
  c_phase_tset: cover property (@(posedge clk_i) rst_ni && phase_i == PhaseTset);
  c_phase_tadp: cover property (@(posedge clk_i) rst_ni && phase_i == PhaseTadp);
  c_phase_dtrk: cover property (@(posedge clk_i) rst_ni && phase_i == PhaseDtrk);

endmodule

bind dk_sched dk_cov_sched u_cov_sched (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .phase_i (phase_q)
);
