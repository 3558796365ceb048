// ============================================================================
// dk_cov_top.sv : rate and phase wrap cover points of the block
// ============================================================================

module dk_cov_top
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input ctrl_t                                ctrl_i,
  input logic [NumPairs-1:0][PhaseWidth-1:0]  phase_i
);

  localparam logic [PhaseWidth-1:0] PhaseMax = '1;

  logic data;
  assign data = ctrl_i.mode == ModeData;

  c_rate_full_10g: cover property (@(posedge clk_i) rst_ni && !ApBuild && data && ctrl_i.rate == Rate10G);
  c_rate_full_5g:  cover property (@(posedge clk_i) rst_ni && !ApBuild && data && ctrl_i.rate == Rate5G);
  c_rate_full_2g5: cover property (@(posedge clk_i) rst_ni && !ApBuild && data && ctrl_i.rate == Rate2G5);
  c_rate_ap_5g:    cover property (@(posedge clk_i) rst_ni && ApBuild && data && ctrl_i.rate == Rate5G);
  c_rate_ap_2g5:   cover property (@(posedge clk_i) rst_ni && ApBuild && data && ctrl_i.rate == Rate2G5);

  // phase word of the last cycle, per pair
  logic [NumPairs-1:0][PhaseWidth-1:0] phase_q;
  logic                                up;
  logic                                down;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_i;
    end
  end

  always_comb begin
    up   = 1'b0;
    down = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      up   |= (phase_q[p] == PhaseMax) && (phase_i[p] == '0);
      down |= (phase_q[p] == '0) && (phase_i[p] == PhaseMax);
    end
  end

  c_phase_wrap_up:   cover property (@(posedge clk_i) rst_ni && data && up);
  c_phase_wrap_down: cover property (@(posedge clk_i) rst_ni && data && down);

endmodule

bind dk_dsp dk_cov_top #(
  .ApBuild (ApBuild)
) u_cov_top (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .ctrl_i  (ctrl),
  .phase_i (phase_o)
);
