// ============================================================================
// dk_cov_irq.sv : interrupt clear and event cover point
// ============================================================================

module dk_cov_irq (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_event_i
);

  c_irq_clear_event: cover property (@(posedge clk_i) rst_ni && clear_event_i);

endmodule

bind dk_stats dk_cov_irq u_cov_irq (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .clear_event_i (|(irq_clear & irq_event))
);
