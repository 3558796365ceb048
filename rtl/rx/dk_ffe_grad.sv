// ============================================================================
// dk_ffe_grad.sv : FFE regressor, error products and lane sum
// ============================================================================

`include "dk_assert.svh"

module dk_ffe_grad
  import dk_pkg::*;
#(
  parameter int unsigned Lanes = 2,
  parameter int unsigned Taps  = FfeTaps
) (
  input  logic                                clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                flush_i,

  // canceller output the filter used (c+8)
  input  logic                                canc_valid_i,
  input  logic [Lanes-1:0][CancWidth-1:0]     canc_data_i,

  // slicer error (c+20)
  input  logic                                err_valid_i,
  input  logic [Lanes-1:0][ErrWidth-1:0]      err_i,

  // stage enables from the tag register of the passes part
  input  logic                                prod_valid_i,
  input  logic                                sum_valid_i,

  // lane sum, registered (c+23)
  output logic [Taps-1:0][FfeGradWidth-1:0]   grad_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================

  localparam int unsigned LineDepth = Taps + Lanes - 1;
  localparam int unsigned ProdWidth = ErrWidth + CancWidth;
  localparam int unsigned GradWidth = FfeGradWidth;

  // stage numbers are clocks after the ADC strobe
  localparam int unsigned DelayFirst = CancLatency + 1;
  localparam int unsigned ErrStage   = RxLatency;

  // ==========================================================================
  // Regressor delay (c+9 to c+20) and line (c+21)
  // ==========================================================================

  logic [ErrStage:DelayFirst]                   delay_valid_q;
  logic [ErrStage:DelayFirst][Lanes-1:0][CancWidth-1:0] delay_data_q;
  logic [LineDepth-1:0][CancWidth-1:0]          line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else if (flush_i) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[ErrStage-1:DelayFirst], canc_valid_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_data_q <= '0;
    end else begin
      delay_data_q <= {delay_data_q[ErrStage-1:DelayFirst], canc_data_i};
    end
  end

  // entry 0 holds the newest symbol, the last lane of the newest vector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (flush_i) begin
      line_q <= '0;
    end else if (delay_valid_q[ErrStage]) begin
      for (int i = LineDepth - 1; i >= Lanes; i--) begin
        line_q[i] <= line_q[i-Lanes];
      end
      for (int l = 0; l < Lanes; l++) begin
        line_q[Lanes-1-l] <= delay_data_q[ErrStage][l];
      end
    end
  end

  // ==========================================================================
  // Error register (c+21)
  // ==========================================================================

  logic [Lanes-1:0][ErrWidth-1:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (err_valid_i) begin
      err_q <= err_i;
    end
  end

  // ==========================================================================
  // Error times regressor (c+21)
  // ==========================================================================

  logic signed [ProdWidth-1:0] prod_d [Lanes][Taps];
  logic signed [ProdWidth-1:0] prod_q [Lanes][Taps];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < Taps; k++) begin
        prod_d[l][k] = ProdWidth'($signed(err_q[l])) * ProdWidth'($signed(line_q[Lanes-1-l+k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int k = 0; k < Taps; k++) begin
          prod_q[l][k] <= '0;
        end
      end
    end else if (prod_valid_i) begin
      prod_q <= prod_d;
    end
  end

  // ==========================================================================
  // Lane sum (c+22)
  // ==========================================================================

  logic signed [GradWidth-1:0] grad_d [Taps];
  logic signed [GradWidth-1:0] grad_q [Taps];

  always_comb begin
    for (int k = 0; k < Taps; k++) begin
      grad_d[k] = '0;
      for (int l = 0; l < Lanes; l++) begin
        grad_d[k] += GradWidth'(prod_q[l][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Taps; k++) begin
        grad_q[k] <= '0;
      end
    end else if (sum_valid_i) begin
      grad_q <= grad_d;
    end
  end

  for (genvar k = 0; k < Taps; k++) begin : g_grad
    assign grad_o[k] = grad_q[k];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_regressor_meets_error, !flush_i |-> (delay_valid_q[ErrStage] == err_valid_i),
             clk_i, rst_ni)
  `DK_ASSERT(a_sum_follows_product, sum_valid_i |-> $past(prod_valid_i), clk_i, rst_ni)

endmodule
