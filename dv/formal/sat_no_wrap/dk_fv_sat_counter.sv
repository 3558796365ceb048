// ============================================================================
// dk_fv_sat_counter.sv : statistics counter saturation harness
// ============================================================================

module dk_fv_sat_counter #(
  parameter int unsigned Width = 3
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic clear_i,
  input  logic event_i
);

  localparam int unsigned ExactWidth = Width + 2;

  localparam logic [Width-1:0]      CountMax = '1;
  localparam logic [ExactWidth-1:0] ExactMax = '1;

  logic [Width-1:0] count;

  dk_counter #(
    .Width (Width)
  ) u_counter (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .clear_i (clear_i),
    .event_i (event_i),
    .count_o (count)
  );

  // ==========================================================================
  // Exact count since the last clear, two bits wider
  // ==========================================================================

  logic [ExactWidth-1:0] exact_q;
  logic [Width-1:0]      expected;
  logic                  at_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_q <= '0;
    end else if (clear_i) begin
      exact_q <= ExactWidth'(event_i);
    end else if (event_i && (exact_q != ExactMax)) begin
      exact_q <= exact_q + 1'b1;
    end
  end

  assign at_max   = (exact_q >= ExactWidth'(CountMax));
  assign expected = at_max ? CountMax : exact_q[Width-1:0];

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni && !init_q) begin
      assert (count == expected);
    end
  end
`endif

endmodule
