// ============================================================================
// dk_fv_recov.sv : recovery supervisor progress bound harness
// ============================================================================

`include "dk_assert.svh"

module dk_fv_recov
  import dk_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  ctrl_t                             ctrl_i,
  input  mode_e                             mode_i,
  input  phase_e                            phase_i,
  input  rec_cfg_t                          rec_cfg_i,
  input  logic [NumPairs-1:0][MseWidth-1:0] mse_i,
  input  logic [NumPairs-1:0]               slc_valid_i,
  input  flags_t [NumPairs-1:0]             slc_flags_i,
  input  logic [NumPairs-1:0]               sat_i,
  input  logic                              tim_sat_i,
  input  logic [NumPairs-1:0]               tloss_i,
  input  logic                              fr_ack_i,
  input  ckpt_evt_t                         ckpt_evt_i,
  input  ckpt_status_t                      ckpt_status_i
);

  localparam int unsigned GapWidth   = 3;
  localparam int unsigned BoundWidth = 20;
  localparam int unsigned StrobeGap  = 4;

  ckpt_cmd_t   ckpt_cmd;
  logic        fr_req;
  logic        full_retrain_set;
  logic        freeze_next;
  logic        readapt_next;
  rec_evt_t    evt;
  rec_status_t status;

  dk_recov #(
    .ApBuild (1'b0)
  ) u_recov (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ctrl_i             (ctrl_i),
    .mode_i             (mode_i),
    .phase_i            (phase_i),
    .rec_cfg_i          (rec_cfg_i),
    .mse_i              (mse_i),
    .slc_valid_i        (slc_valid_i),
    .slc_flags_i        (slc_flags_i),
    .sat_i              (sat_i),
    .tim_sat_i          (tim_sat_i),
    .tloss_i            (tloss_i),
    .fr_ack_i           (fr_ack_i),
    // a schedule stop would count as progress, so it is left out
    .train_stop_i       (1'b0),
    .ckpt_evt_i         (ckpt_evt_i),
    .ckpt_status_i      (ckpt_status_i),
    .ckpt_cmd_o         (ckpt_cmd),
    .fr_req_o           (fr_req),
    .full_retrain_set_o (full_retrain_set),
    .freeze_next_o      (freeze_next),
    .readapt_next_o     (readapt_next),
    .evt_o              (evt),
    .status_o           (status)
  );

  // ==========================================================================
  // Monitor
  // ==========================================================================

  // Progress holds in IDLE, in WATCH with X clear, and from the request on
  // (FR_REQ, READAPT, FULL). Every other clock belongs to a run, which must
  // end within B = 4 * (EPISODE_LIMIT * 256 + 1) + 8 clocks.
  logic [7:0]            episode_limit;
  logic [BoundWidth-1:0] bound;
  logic                  settled;
  logic                  in_run;
  logic [BoundWidth-1:0] run_q;
  logic [BoundWidth-1:0] run_d;
  logic [GapWidth-1:0]   gap_q;

  assign episode_limit = (rec_cfg_i.episode_limit == '0) ? 8'd1 : rec_cfg_i.episode_limit;
  assign bound         = BoundWidth'(4) * (BoundWidth'(episode_limit) * BoundWidth'(256)
                                           + BoundWidth'(1)) + BoundWidth'(8);

  assign settled = (status.state == RecIdle) || ((status.state == RecWatch) && !status.episode)
                || (status.state == RecFrReq) || (status.state == RecReadapt)
                || (status.state == RecFull);
  assign in_run  = !settled;
  assign run_d   = !in_run ? '0 : run_q + BoundWidth'(1);

  // clocks since the last strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      gap_q <= '0;
    end else begin
      run_q <= run_d;
      gap_q <= ctrl_i.strobe ? '0 : (gap_q == '1) ? gap_q : gap_q + 1'b1;
    end
  end

  // ==========================================================================
  // Formal properties
  // ==========================================================================

`ifdef FORMAL
  // Supporting invariants for the induction. The run length is bounded by
  // four clocks per episode strobe, and the episode timer stops one short of
  // its limit unless the run ends.
  logic [BoundWidth-1:0] episode_clocks;
  logic                  episode_zero_state;

  assign episode_clocks = BoundWidth'(4) * BoundWidth'(u_recov.episode_q)
                        + BoundWidth'(gap_q) + BoundWidth'(1);
  assign episode_zero_state = (status.state == RecIdle) || (status.state == RecFrReq)
                           || (status.state == RecReadapt) || (status.state == RecFull);

  logic init_q = 1'b1;
  logic [7:0] limit_q;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    limit_q <= rec_cfg_i.episode_limit;
  end

  always_comb begin
    // environment
    assume (rst_ni == !init_q);
    assume (init_q || (rec_cfg_i.episode_limit == limit_q));
    assume (ctrl_i.strobe || (gap_q < GapWidth'(StrobeGap - 1)));

    if (rst_ni && !init_q) begin
      // progress bound
      assert (run_d < bound);

      // invariants
      assert (gap_q < GapWidth'(StrobeGap));
      assert (status.state <= RecFull);
      assert (!status.episode || (status.state != RecIdle));
      assert (status.episode || (u_recov.episode_q == '0));
      assert (!episode_zero_state || (u_recov.episode_q == '0));
      assert (!((status.state == RecRollback) || (status.state == RecVerify)) || status.episode);
      assert (!in_run || (17'(u_recov.episode_q) < u_recov.episode_len));
      assert (!in_run || (run_d <= episode_clocks));
    end
  end
`endif

endmodule
