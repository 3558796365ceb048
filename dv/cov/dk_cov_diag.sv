// ============================================================================
// dk_cov_diag.sv : cable diagnostic cover points
// ============================================================================

module dk_cov_diag
  import dk_pkg::*;
  import dk_diag_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input ctrl_t                       ctrl_i,
  input logic                        rb_start_i,
  input diag_result_t [NumPairs-1:0] result_i,
  input diag_status_t                status_i,
  input diag_evt_t                   evt_i
);

  // ==========================================================================
  // Results of any pair
  // ==========================================================================

  // Results stay until the pair's next scan, so a class or flag seen on any
  // pair was written by a scan. Class none is the reset value and has no
  // cover point.
  logic [NumPairs-1:0] no_reflection;
  logic [NumPairs-1:0] open;
  logic [NumPairs-1:0] short;
  logic [NumPairs-1:0] high_z;
  logic [NumPairs-1:0] low_z;
  logic [NumPairs-1:0] aborted;
  logic [NumPairs-1:0] cut;
  logic [NumPairs-1:0] tail;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    assign no_reflection[p] = result_i[p].cls == ClassNoReflection;
    assign open[p]          = result_i[p].cls == ClassOpen;
    assign short[p]         = result_i[p].cls == ClassShort;
    assign high_z[p]        = result_i[p].cls == ClassHighZ;
    assign low_z[p]         = result_i[p].cls == ClassLowZ;
    assign aborted[p]       = result_i[p].cls == ClassAborted;
    assign cut[p]           = result_i[p].cut;
    assign tail[p]          = result_i[p].tail;
  end

  c_diag_no_reflection: cover property (@(posedge clk_i) rst_ni && (no_reflection != '0));
  c_diag_open:          cover property (@(posedge clk_i) rst_ni && (open != '0));
  c_diag_short:         cover property (@(posedge clk_i) rst_ni && (short != '0));
  c_diag_high_z:        cover property (@(posedge clk_i) rst_ni && (high_z != '0));
  c_diag_low_z:         cover property (@(posedge clk_i) rst_ni && (low_z != '0));
  c_diag_aborted:       cover property (@(posedge clk_i) rst_ni && (aborted != '0));
  c_diag_cut:           cover property (@(posedge clk_i) rst_ni && (cut != '0));
  c_diag_tail:          cover property (@(posedge clk_i) rst_ni && (tail != '0));

  // ==========================================================================
  // Abort causes and errors while a scan runs
  // ==========================================================================

  mode_e mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeOff;
    end else begin
      mode_q <= ctrl_i.mode;
    end
  end

  c_diag_abort_flush: cover property (@(posedge clk_i) rst_ni && status_i.busy && ctrl_i.flush);
  c_diag_abort_mode:  cover property (@(posedge clk_i) rst_ni && status_i.busy
                                      && (ctrl_i.mode != mode_q));
  c_diag_abort_rb:    cover property (@(posedge clk_i) rst_ni && status_i.busy && rb_start_i);
  c_diag_start_busy:  cover property (@(posedge clk_i) rst_ni && evt_i.error);

endmodule

bind dk_diag dk_cov_diag u_cov_diag (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .ctrl_i    (ctrl_i),
  .rb_start_i(rb_start_i),
  .result_i  (result_o),
  .status_i  (status_o),
  .evt_i     (evt_o)
);
