// ============================================================================
// dk_cov_fold.sv : modulo fold boundary cover points of the precoder
// ============================================================================

module dk_cov_fold
  import dk_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                data_i,
  input logic [3:0]          fold_i,
  input logic [DacWidth-1:0] code_i
);

  localparam logic [DacWidth-1:0] CodeMin = {1'b1, {(DacWidth-1){1'b0}}};
  localparam logic [DacWidth-1:0] CodeMax = {1'b0, {(DacWidth-1){1'b1}}};

  c_thp_fold_max:  cover property (@(posedge clk_i) rst_ni && data_i && fold_i == 4'sd7);
  c_thp_fold_min:  cover property (@(posedge clk_i) rst_ni && data_i && fold_i == 4'b1000);
  c_thp_code_low:  cover property (@(posedge clk_i) rst_ni && data_i && code_i == CodeMin);
  c_thp_code_high: cover property (@(posedge clk_i) rst_ni && data_i && code_i == CodeMax);

endmodule

bind dk_thp_pair dk_cov_fold u_cov_fold (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .data_i (s3_data_q),
  .fold_i (fold_of(idx_q[0])),
  .code_i (x_q[0].code)
);
