// ============================================================================
// dk_fv_canc_tb.sv : random simulation of the tap update harness
// ============================================================================

module dk_fv_canc_tb;

  localparam int unsigned Cycles = 200000;

  logic        clk;
  logic        rst_n;
  logic        run;
  int unsigned full_failures;
  int unsigned full_fed_runs;
  int unsigned ap_failures;
  int unsigned ap_fed_runs;

  dk_fv_canc_bench #(
    .ApBuild (1'b0),
    .Seed    (32'd7211)
  ) u_full (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .run_i      (run),
    .failures_o (full_failures),
    .fed_runs_o (full_fed_runs)
  );

  dk_fv_canc_bench #(
    .ApBuild (1'b1),
    .Seed    (32'd5903)
  ) u_ap (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .run_i      (run),
    .failures_o (ap_failures),
    .fed_runs_o (ap_fed_runs)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
    repeat (Cycles) @(negedge clk);

    $display("dk_fv_canc_tb: %0d cycles, runs of eight fed clocks and failures: %s",
             Cycles, $sformatf("full %0d %0d, ap %0d %0d", full_fed_runs, full_failures,
                               ap_fed_runs, ap_failures));
    if (full_failures != 0 || ap_failures != 0) begin
      $fatal(1, "dk_fv_canc_tb: assertion failures");
    end
    if (full_fed_runs == 0 || ap_fed_runs == 0) begin
      $fatal(1, "dk_fv_canc_tb: the tap update property was not exercised");
    end
    $finish;
  end

endmodule
