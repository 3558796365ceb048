// ============================================================================
// dk_fv_canc_bench.sv : random stimulus and assertions of one canceller build
// ============================================================================

module dk_fv_canc_bench
  import dk_pkg::*;
#(
  parameter bit          ApBuild  = 1'b0,
  parameter int unsigned Seed     = 1,
  parameter int unsigned EchoTaps = 16,
  parameter int unsigned NextTaps = 8,
  localparam int unsigned Lanes         = lanes_of(ApBuild),
  localparam int unsigned EchoBlockTaps = EchoTaps / CancBlocks,
  localparam int unsigned NextBlockTaps = NextTaps / CancBlocks
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic run_i,
  output int unsigned failures_o,
  output int unsigned fed_runs_o
);

  ctrl_t                                                          ctrl;
  adapt_t                                                         adapt;
  logic                                                           quiet_valid;
  mode_e                                                          quiet_mode;
  flags_t                                                         quiet_flags;
  logic [Lanes-1:0][CancWidth-1:0]                                quiet_data;
  adj_err_t                                                       adj;
  logic [0:0][EchoBlockTaps-1:0][CancGradWidth-1:0]               echo_grad;
  logic [NumAggressor-1:0][NextBlockTaps-1:0][CancGradWidth-1:0]  next_grad;

  dk_fv_canc #(
    .ApBuild  (ApBuild),
    .EchoTaps (EchoTaps),
    .NextTaps (NextTaps)
  ) u_wrap (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl),
    .adapt_i       (adapt),
    .quiet_valid_i (quiet_valid),
    .quiet_mode_i  (quiet_mode),
    .quiet_flags_i (quiet_flags),
    .quiet_data_i  (quiet_data),
    .adj_i         (adj),
    .echo_grad_i   (echo_grad),
    .next_grad_i   (next_grad)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  int unsigned failures;
  int unsigned fed_runs;

  assign failures_o = failures;
  assign fed_runs_o = fed_runs;

  for (genvar k = 0; k < EchoTaps; k++) begin : g_echo_tap
    a_echo_tap_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_wrap.echo_fed && !u_wrap.echo_hit[k]) [*7] |=> !(u_wrap.echo_fed && !u_wrap.echo_hit[k]))
      else begin failures++; $error("a_echo_tap_written failed, tap %0d", k); end

    a_echo_age : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_wrap.echo_fed |-> u_wrap.echo_age_d[k] < CancBlocks)
      else begin failures++; $error("a_echo_age failed, tap %0d", k); end
  end

  for (genvar s = 0; s < NumAggressor; s++) begin : g_next_set
    for (genvar k = 0; k < NextTaps; k++) begin : g_next_tap
      a_next_tap_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (u_wrap.next_fed && !u_wrap.next_hit[s][k]) [*7]
        |=> !(u_wrap.next_fed && !u_wrap.next_hit[s][k]))
        else begin failures++; $error("a_next_tap_written failed, set %0d tap %0d", s, k); end

      a_next_age : assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_wrap.next_fed |-> u_wrap.next_age_d[s][k] < CancBlocks)
        else begin failures++; $error("a_next_age failed, set %0d tap %0d", s, k); end
    end
  end

  // environment of the proof, checked on the stimulus
  a_quiet_spacing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_valid |-> u_wrap.quiet_gap_q >= u_wrap.period_gap)
    else begin failures++; $error("a_quiet_spacing failed"); end

  a_adj_spacing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    adj.valid |-> u_wrap.adj_gap_q >= u_wrap.period_gap)
    else begin failures++; $error("a_adj_spacing failed"); end

  // eight fed clocks in a row with both cancellers enabled
  logic [3:0] fed_len_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(u_wrap.echo_fed && u_wrap.next_fed)) begin
      fed_len_q <= '0;
    end else if (fed_len_q == 4'd7) begin
      fed_len_q <= '0;
      fed_runs  <= fed_runs + 1;
    end else begin
      fed_len_q <= fed_len_q + 1'b1;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic rate_e draw_rate();
    rate_e rate;
    do begin
      rate = rate_e'($urandom % 3);
    end while (!rate_supported(rate, ApBuild));
    return rate;
  endfunction

  int unsigned period;
  int unsigned count;
  int unsigned adj_lag;
  logic [3:0]  strobe_line;

  initial begin
    void'($urandom(Seed));
    failures    = 0;
    fed_runs    = 0;
    ctrl        = '0;
    ctrl.rate   = draw_rate();
    adapt       = '0;
    quiet_valid = 1'b0;
    quiet_mode  = ModeQuiet;
    quiet_flags = '0;
    quiet_data  = '0;
    adj         = '0;
    echo_grad   = '0;
    next_grad   = '0;
    period      = 1 << strobe_shift(ctrl.rate, ApBuild);
    count       = 0;
    adj_lag     = 0;
    strobe_line = '0;

    @(posedge run_i);
    forever begin
      @(negedge clk_i);

      // rate and adjoint lag change only with a flush
      ctrl.flush = chance(1);
      if (ctrl.flush) begin
        ctrl.rate   = draw_rate();
        period      = 1 << strobe_shift(ctrl.rate, ApBuild);
        count       = 0;
        adj_lag     = $urandom % 4;
        strobe_line = '0;
      end
      count       = (count + 1) % period;
      ctrl.strobe = (count == 0);
      strobe_line = {strobe_line[2:0], ctrl.strobe};

      // supervisor controls, mostly held
      if (chance(4)) begin
        adapt.canc_quiet = !adapt.canc_quiet;
      end
      if (chance(3)) begin
        adapt.echo_en = !chance(150);
        adapt.next_en = !chance(150);
      end
      if (chance(2)) begin
        quiet_mode = chance(700) ? ModeQuiet : mode_e'($urandom % 4);
      end
      adapt.canc_shift = CancShiftWidth'($urandom);

      // one canceller output and one adjoint error per strobe, a few missing
      quiet_valid = ctrl.strobe && !chance(10);
      quiet_flags = chance(20) ? flags_t'($urandom % 4) : '0;
      quiet_data  = {Lanes{CancWidth'($urandom)}};
      adj.valid   = strobe_line[adj_lag % period] && !chance(10);
      adj.flag    = chance(20);
      adj.err     = {MaxLanes{AdjWidth'($urandom)}};
      echo_grad   = {EchoBlockTaps{CancGradWidth'($urandom)}};
      next_grad   = {(NumAggressor * NextBlockTaps){CancGradWidth'($urandom)}};
    end
  end

endmodule
