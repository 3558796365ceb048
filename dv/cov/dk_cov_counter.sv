// ============================================================================
// dk_cov_counter.sv : counter clear and event cover point
// ============================================================================

module dk_cov_counter (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_event_i
);

  c_counter_clear_event: cover property (@(posedge clk_i) rst_ni && clear_event_i);

endmodule

bind dk_counter dk_cov_counter u_cov_counter (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .clear_event_i (clear_i && event_i)
);
