// ============================================================================
// dk_cov_arb.sv : coefficient bus arbitration cover points
// ============================================================================

module dk_cov_arb (
  input logic clk_i,
  input logic rst_ni,
  input logic apb_i,
  input logic rb_i,
  input logic snap_i
);

  // A rollback and a snapshot never request together, because dk_ckpt never
  // runs both (a_snap_rb_exclusive), so that pair has no cover point.
  c_arb_apb_rb:   cover property (@(posedge clk_i) rst_ni && apb_i && rb_i);
  c_arb_apb_snap: cover property (@(posedge clk_i) rst_ni && apb_i && snap_i);

endmodule

bind dk_ckpt_arb dk_cov_arb u_cov_arb (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .apb_i  (apb_req_i.valid),
  .rb_i   (rb_req_i.valid),
  .snap_i (snap_req_i.valid)
);
