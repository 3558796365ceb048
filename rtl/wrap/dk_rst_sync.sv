// ============================================================================
// dk_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module dk_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no,
  output logic run_o
);

  logic [1:0] sync_q;
  logic       run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // A copy of the last stage for logic that must see the reset as data, so
  // that the reset net reaches asynchronous pins only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= sync_q[0];
    end
  end

  assign rst_no = sync_q[1];
  assign run_o  = run_q;

endmodule
