// ============================================================================
// dk_cov_arb.sv : coefficient bus arbitration cover points
// ============================================================================

module dk_cov_arb (
  input logic clk_i,
  input logic rst_ni,
  input logic apb_i,
  input logic rb_i,
  input logic snap_i,
  input logic diag_i
);

  // A rollback and a snapshot never request together, because dk_ckpt never
  // runs both (a_snap_rb_exclusive), so that pair has no cover point.
  c_arb_apb_rb:    cover property (@(posedge clk_i) rst_ni && apb_i && rb_i);
  c_arb_apb_snap:  cover property (@(posedge clk_i) rst_ni && apb_i && snap_i);
  c_arb_apb_diag:  cover property (@(posedge clk_i) rst_ni && apb_i && diag_i);
  c_arb_rb_diag:   cover property (@(posedge clk_i) rst_ni && rb_i && diag_i);
  c_arb_snap_diag: cover property (@(posedge clk_i) rst_ni && snap_i && diag_i);

endmodule

bind dk_ckpt_arb dk_cov_arb u_cov_arb (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .apb_i  (apb_req_i.valid),
  .rb_i   (rb_req_i.valid),
  .snap_i (snap_req_i.valid),
  .diag_i (diag_req_i.valid)
);

// ============================================================================
// Diagnostic read buffer
// ============================================================================

module dk_cov_ckpt_diag (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [1:0] count_i,
  input logic       flush_i,
  input logic [2:0] read_i
);

  c_ckpt_diag_full: cover property (@(posedge clk_i) rst_ni && (count_i == 2'd2));
  c_ckpt_diag_drop: cover property (@(posedge clk_i) rst_ni && flush_i && (read_i != '0));

endmodule

bind dk_ckpt_diag dk_cov_ckpt_diag u_cov_ckpt_diag (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .count_i(count_q),
  .flush_i(flush_i),
  .read_i (read_q)
);
