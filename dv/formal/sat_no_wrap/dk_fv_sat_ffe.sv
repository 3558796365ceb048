// ============================================================================
// dk_fv_sat_ffe.sv : FFE tap update saturation harness
// ============================================================================

module dk_fv_sat_ffe
  import dk_pkg::*;
#(
  parameter int unsigned Lanes    = 2,
  parameter bit          AllTaps  = 1'b1
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              flush_i,
  input  logic                              canc_valid_i,
  input  logic [Lanes-1:0][CancWidth-1:0]   canc_data_i,
  input  logic                              err_valid_i,
  input  mode_e                             err_mode_i,
  input  logic                              err_window_flag_i,
  input  logic [Lanes-1:0][ErrWidth-1:0]    err_i,
  input  logic                              precond_i,
  input  logic                              enable_i,
  input  logic [AdaptStepWidth-1:0]         shift_i,
  input  logic [FfeTaps-1:0][FfeCoefWidth-1:0] coef_i
);

  localparam int unsigned Passes     = 4;
  localparam int unsigned SumWidth   = ErrWidth + CancWidth + 1;
  localparam int unsigned GradWidth  = SumWidth + Passes;
  localparam int unsigned RefWidth   = GradWidth + FfeCoefWidth;
  localparam int unsigned WriteStage = RxLatency + 3 + Passes;
  localparam int unsigned TapBefore  = FfeCursor - 1;
  localparam int unsigned TapAfter   = FfeCursor + 1;

  typedef logic signed [RefWidth-1:0] ref_t;

  localparam ref_t CoefMax = (ref_t'(1) <<< (FfeCoefWidth - 1)) - 1;
  localparam ref_t CoefMin = -(ref_t'(1) <<< (FfeCoefWidth - 1));

  logic                                  upd;
  logic                                  upd_flag;
  logic [FfeTaps-1:0][FfeCoefWidth-1:0]  upd_coef;
  logic [FfeTaps-1:0]                    upd_sat;
  logic                                  grad_valid;
  logic                                  grad_adapt;
  logic                                  grad_data;
  logic                                  grad_flag;
  logic [FfeTaps-1:0][FfePcWidth-1:0]    grad;

  logic                                  prod_valid;
  logic                                  sum_valid;
  logic [FfeTaps-1:0][FfeGradWidth-1:0]  lane_sum;

  dk_ffe_grad #(
    .Lanes (Lanes)
  ) u_grad (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .canc_valid_i (canc_valid_i),
    .canc_data_i  (canc_data_i),
    .err_valid_i  (err_valid_i),
    .err_i        (err_i),
    .prod_valid_i (prod_valid),
    .sum_valid_i  (sum_valid),
    .grad_o       (lane_sum)
  );

  dk_ffe_lms u_lms (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .err_valid_i       (err_valid_i),
    .err_mode_i        (err_mode_i),
    .err_window_flag_i (err_window_flag_i),
    .grad_i            (lane_sum),
    .precond_i         (precond_i),
    .prod_valid_o      (prod_valid),
    .sum_valid_o       (sum_valid),
    .grad_valid_o      (grad_valid),
    .grad_adapt_o      (grad_adapt),
    .grad_data_o       (grad_data),
    .grad_flag_o       (grad_flag),
    .grad_o            (grad)
  );

  dk_ffe_step u_step (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .grad_valid_i (grad_valid),
    .grad_adapt_i (grad_adapt),
    .grad_data_i  (grad_data),
    .grad_flag_i  (grad_flag),
    .grad_i       (grad),
    .enable_i     (enable_i),
    .shift_i      (shift_i),
    .coef_i       (coef_i),
    .upd_o        (upd),
    .upd_flag_o   (upd_flag),
    .upd_coef_o   (upd_coef),
    .upd_sat_o    (upd_sat)
  );

  // ==========================================================================
  // Reference passes: v - n + (n >>> 2) over the pass's own input width, exact
  // ==========================================================================

  logic [Passes-1:0][FfeTaps-1:0] pass_match;
  logic                           pass_ok;

  function automatic ref_t pass_input(input logic [GradWidth-1:0] value, input int unsigned width);
    return (ref_t'($signed(value)) <<< (RefWidth - width)) >>> (RefWidth - width);
  endfunction

  always_comb begin
    for (int i = 0; i < Passes; i++) begin
      for (int k = 0; k < FfeTaps; k++) begin
        int   near;
        ref_t own;
        ref_t other;
        ref_t exact;
        near  = (i < Passes / 2) ? k + 1 : k - 1;
        own   = pass_input(u_lms.pass_in[i][k], SumWidth + i);
        other = ((near < 0) || (near >= FfeTaps)) ? ref_t'(0)
              : pass_input(u_lms.pass_in[i][near], SumWidth + i);
        exact = u_lms.pass_on[i] ? own - other + (other >>> 2) : own;
        pass_match[i][k] = ref_t'($signed(u_lms.pass_d[i][k])) == exact;
      end
    end
  end

  assign pass_ok = &pass_match;

  // ==========================================================================
  // Reference: W <= sat28(W - rnd(v, Sf)), the taps beside the cursor taking
  // the mean of their steps in DATA
  // ==========================================================================

  // rnd(g, s) = (g + 2^(s-1)) >>> s, taken as ((2g >>> s) + 1) >>> 1
  function automatic ref_t rnd(input logic signed [GradWidth-1:0] value,
                               input logic [AdaptStepWidth-1:0]   shift);
    logic signed [GradWidth:0] halves;
    halves = $signed({value, 1'b0}) >>> shift;
    return (ref_t'(halves) + ref_t'(1)) >>> 1;
  endfunction

  logic                                 data;
  ref_t                                 step [FfeTaps];
  logic [FfeTaps-1:0]                   clamp;
  logic [FfeTaps-1:0][FfeCoefWidth-1:0] expected;

  assign data = u_lms.tag_q[WriteStage].data;

  always_comb begin
    for (int k = 0; k < FfeTaps; k++) begin
      step[k] = rnd(u_lms.pass_q[Passes-1][k], shift_i);
    end
    if (data) begin
      step[TapBefore] = (step[TapBefore] + step[TapAfter]) >>> 1;
      step[TapAfter]  = step[TapBefore];
    end
    for (int k = 0; k < FfeTaps; k++) begin
      ref_t exact;
      exact       = ref_t'($signed(coef_i[k])) - step[k];
      clamp[k]    = (exact > CoefMax) || (exact < CoefMin);
      expected[k] = (exact > CoefMax) ? FfeCoefWidth'(CoefMax)
                  : (exact < CoefMin) ? FfeCoefWidth'(CoefMin)
                  :                     FfeCoefWidth'(exact);
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni && !init_q) begin
      // every tap, or the taps beside the cursor and the two ends
      for (int k = 0; k < FfeTaps; k++) begin
        if (AllTaps || (k == 0) || (k == TapBefore) || (k == TapAfter) || (k == FfeTaps - 1)) begin
          assert (upd_coef[k] == expected[k]);
          assert (upd_sat[k] == clamp[k]);
          for (int i = 0; i < Passes; i++) begin
            assert (pass_match[i][k]);
          end
        end
      end
    end
  end
`endif

endmodule
