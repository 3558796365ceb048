// ============================================================================
// dk_fv_canc.sv : canceller tap update interval harness
// ============================================================================

`include "dk_assert.svh"

module dk_fv_canc
  import dk_pkg::*;
#(
  parameter bit          ApBuild  = 1'b0,
  parameter int unsigned EchoTaps = 16,
  parameter int unsigned NextTaps = 8,
  localparam int unsigned Lanes          = lanes_of(ApBuild),
  localparam int unsigned BlockWidth     = $clog2(CancBlocks),
  localparam int unsigned EchoBlockTaps  = EchoTaps / CancBlocks,
  localparam int unsigned NextBlockTaps  = NextTaps / CancBlocks
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  ctrl_t                                                  ctrl_i,
  input  adapt_t                                                 adapt_i,

  // QUIET source: the pair's canceller output
  input  logic                                                   quiet_valid_i,
  input  mode_e                                                  quiet_mode_i,
  input  flags_t                                                 quiet_flags_i,
  input  logic [Lanes-1:0][CancWidth-1:0]                        quiet_data_i,

  // adjoint source
  input  adj_err_t                                               adj_i,

  // gradients of the written block
  input  logic [0:0][EchoBlockTaps-1:0][CancGradWidth-1:0]       echo_grad_i,
  input  logic [NumAggressor-1:0][NextBlockTaps-1:0][CancGradWidth-1:0] next_grad_i
);

  localparam int unsigned LineDepth = 5;
  localparam int unsigned AgeWidth  = 4;
  localparam int unsigned GapWidth  = 3;

  // ==========================================================================
  // Update sequencing of the echo canceller and the NEXT cancellers
  // ==========================================================================

  logic [BlockWidth-1:0] block;

  dk_canc_rr u_rr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .block_o (block)
  );

  cbus_req_t cbus_idle;
  assign cbus_idle = '0;

  logic                  echo_apply;
  logic [BlockWidth-1:0] echo_block;
  logic                  next_apply;
  logic [BlockWidth-1:0] next_block;

  dk_canc_err #(
    .ApBuild (ApBuild)
  ) u_echo_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl_i),
    .adapt_i       (adapt_i),
    .enable_i      (adapt_i.echo_en),
    .block_i       (block),
    .quiet_valid_i (quiet_valid_i),
    .quiet_mode_i  (quiet_mode_i),
    .quiet_flags_i (quiet_flags_i),
    .quiet_data_i  (quiet_data_i),
    .adj_i         (adj_i),
    .rd_block_o    (),
    .rd_offset_o   (),
    .mul_err_o     (),
    .wr_block_o    (echo_block),
    .wr_apply_o    (echo_apply),
    .wr_flagged_o  ()
  );

  dk_canc_coef #(
    .Sets      (1),
    .Taps      (EchoTaps),
    .SetStride (int'(CbusNextBase) - int'(CbusEchoBase)),
    .Base      (CbusEchoBase)
  ) u_echo_coef (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pair_i      (2'd0),
    .cbus_req_i  (cbus_idle),
    .cbus_rsp_o  (),
    .filt_o      (),
    .upd_valid_i (echo_apply),
    .upd_block_i (echo_block),
    .upd_shift_i (adapt_i.canc_shift),
    .upd_grad_i  (echo_grad_i),
    .upd_sat_o   ()
  );

  dk_canc_err #(
    .ApBuild (ApBuild)
  ) u_next_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl_i),
    .adapt_i       (adapt_i),
    .enable_i      (adapt_i.next_en),
    .block_i       (block),
    .quiet_valid_i (quiet_valid_i),
    .quiet_mode_i  (quiet_mode_i),
    .quiet_flags_i (quiet_flags_i),
    .quiet_data_i  (quiet_data_i),
    .adj_i         (adj_i),
    .rd_block_o    (),
    .rd_offset_o   (),
    .mul_err_o     (),
    .wr_block_o    (next_block),
    .wr_apply_o    (next_apply),
    .wr_flagged_o  ()
  );

  dk_canc_coef #(
    .Sets      (NumAggressor),
    .Taps      (NextTaps),
    .SetStride (int'(CbusNextStride)),
    .Base      (CbusNextBase)
  ) u_next_coef (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pair_i      (2'd0),
    .cbus_req_i  (cbus_idle),
    .cbus_rsp_o  (),
    .filt_o      (),
    .upd_valid_i (next_apply),
    .upd_block_i (next_block),
    .upd_shift_i (adapt_i.canc_shift),
    .upd_grad_i  (next_grad_i),
    .upd_sat_o   ()
  );

  // per-tap write enables of the coefficient stores
  logic [EchoTaps-1:0]                   echo_hit;
  logic [NumAggressor-1:0][NextTaps-1:0] next_hit;

  for (genvar k = 0; k < EchoTaps; k++) begin : g_echo_hit
    assign echo_hit[k] = u_echo_coef.g_next_set[0].g_next_tap[k].upd_hit;
  end

  for (genvar s = 0; s < NumAggressor; s++) begin : g_next_set
    for (genvar k = 0; k < NextTaps; k++) begin : g_next_hit
      assign next_hit[s][k] = u_next_coef.g_next_set[s].g_next_tap[k].upd_hit;
    end
  end

  // ==========================================================================
  // Fed clocks, seen at the ports
  // ==========================================================================

  // A QUIET vector arrives in the cycle after the canceller output. Bit d - 1
  // of a line is an unflagged arrival d clocks ago with no flush since, and
  // the vector is written in the clocks d = 2 .. S + 1.
  logic                 quiet_arrive_q;
  logic [LineDepth-1:0] quiet_line_q;
  logic [LineDepth-1:0] adj_line_q;
  logic [1:0]           sel_q;
  logic [LineDepth-1:0] window;
  logic [LineDepth-1:0] line;
  logic                 arrived;
  logic                 echo_fed;
  logic                 next_fed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_arrive_q <= 1'b0;
      quiet_line_q   <= '0;
      adj_line_q     <= '0;
      sel_q          <= '0;
    end else begin
      quiet_arrive_q <= quiet_valid_i && (quiet_mode_i == ModeQuiet) && !ctrl_i.flush
                     && !(quiet_flags_i.clip || quiet_flags_i.impulse);
      sel_q          <= {sel_q[0], adapt_i.canc_quiet};
      if (ctrl_i.flush) begin
        quiet_line_q <= '0;
        adj_line_q   <= '0;
      end else begin
        quiet_line_q <= {quiet_line_q[LineDepth-2:0], quiet_arrive_q};
        adj_line_q   <= {adj_line_q[LineDepth-2:0], adj_i.valid && !adj_i.flag};
      end
    end
  end

  assign window   = LineDepth'(((1 << (1 << strobe_shift(ctrl_i.rate, ApBuild))) - 1) << 1);
  assign line     = adapt_i.canc_quiet ? quiet_line_q : adj_line_q;
  assign arrived  = !ctrl_i.flush && (sel_q == {2{adapt_i.canc_quiet}}) && (|(line & window));
  assign echo_fed = arrived && adapt_i.echo_en;
  assign next_fed = arrived && adapt_i.next_en;

  // ==========================================================================
  // Tap ages
  // ==========================================================================

  // fed clocks in a row without a write of the tap, this clock included
  logic [EchoTaps-1:0][AgeWidth-1:0]                   echo_age_q;
  logic [EchoTaps-1:0][AgeWidth-1:0]                   echo_age_d;
  logic [NumAggressor-1:0][NextTaps-1:0][AgeWidth-1:0] next_age_q;
  logic [NumAggressor-1:0][NextTaps-1:0][AgeWidth-1:0] next_age_d;

  function automatic logic [AgeWidth-1:0] age_step(input logic                fed,
                                                   input logic                hit,
                                                   input logic [AgeWidth-1:0] age);
    if (!fed || hit) begin
      return '0;
    end
    return (&age) ? age : age + 1'b1;
  endfunction

  always_comb begin
    for (int k = 0; k < EchoTaps; k++) begin
      echo_age_d[k] = age_step(echo_fed, echo_hit[k], echo_age_q[k]);
    end
    for (int s = 0; s < NumAggressor; s++) begin
      for (int k = 0; k < NextTaps; k++) begin
        next_age_d[s][k] = age_step(next_fed, next_hit[s][k], next_age_q[s][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_age_q <= '0;
      next_age_q <= '0;
    end else begin
      echo_age_q <= echo_age_d;
      next_age_q <= next_age_d;
    end
  end

  // ==========================================================================
  // Source spacing
  // ==========================================================================

  // clocks since the last vector of each source, minus one
  logic [GapWidth-1:0] quiet_gap_q;
  logic [GapWidth-1:0] adj_gap_q;
  rate_e               rate_q;
  logic [GapWidth-1:0] period_gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_gap_q <= '1;
      adj_gap_q   <= '1;
      rate_q      <= Rate10G;
    end else begin
      rate_q      <= ctrl_i.rate;
      quiet_gap_q <= ctrl_i.flush ? '1 : quiet_valid_i ? '0
                   : (&quiet_gap_q) ? quiet_gap_q : quiet_gap_q + 1'b1;
      adj_gap_q   <= ctrl_i.flush ? '1 : adj_i.valid ? '0
                   : (&adj_gap_q) ? adj_gap_q : adj_gap_q + 1'b1;
    end
  end

  assign period_gap = GapWidth'((1 << strobe_shift(ctrl_i.rate, ApBuild)) - 1);

  // ==========================================================================
  // Formal properties
  // ==========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    // environment: one vector per strobe period and source, the rate changes
    // only with a flush
    assume (rst_ni == !init_q);
    assume (!quiet_valid_i || (quiet_gap_q >= period_gap));
    assume (!adj_i.valid || (adj_gap_q >= period_gap));
    assume (init_q || ctrl_i.flush || (ctrl_i.rate == rate_q));
    assume (rate_supported(ctrl_i.rate, ApBuild));

    if (rst_ni && !init_q) begin
      for (int k = 0; k < EchoTaps; k++) begin
        assert (echo_age_d[k] < AgeWidth'(CancBlocks));
      end
      for (int s = 0; s < NumAggressor; s++) begin
        for (int k = 0; k < NextTaps; k++) begin
          assert (next_age_d[s][k] < AgeWidth'(CancBlocks));
        end
      end
    end
  end
`endif

endmodule
