// ============================================================================
// dk_cov_slicer.sv : fold boundary cover points of the slicer
// ============================================================================

module dk_cov_slicer
  import dk_pkg::*;
#(
  parameter int unsigned Lanes = 2
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                data_i,
  input logic [Lanes-1:0][SoftWidth-1:0]     folded_i
);

  localparam logic [SoftWidth-1:0] SoftMin = {1'b1, {(SoftWidth-1){1'b0}}};
  localparam logic [SoftWidth-1:0] SoftMax = {1'b0, {(SoftWidth-1){1'b1}}};

  logic low;
  logic high;

  always_comb begin
    low  = 1'b0;
    high = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      low  |= folded_i[l] == SoftMin;
      high |= folded_i[l] == SoftMax;
    end
  end

  c_slicer_fold_low:  cover property (@(posedge clk_i) rst_ni && data_i && low);
  c_slicer_fold_high: cover property (@(posedge clk_i) rst_ni && data_i && high);

endmodule

bind dk_slicer dk_cov_slicer #(
  .Lanes (Lanes)
) u_cov_slicer (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .data_i   (tag_q[SliceStage].valid && (tag_q[SliceStage].mode == ModeData)),
  .folded_i (slice_q.folded)
);
