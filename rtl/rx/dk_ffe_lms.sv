// ============================================================================
// dk_ffe_lms.sv : FFE update tags and preconditioner passes
// ============================================================================

`include "dk_assert.svh"

module dk_ffe_lms
  import dk_pkg::*;
#(
  parameter int unsigned Taps = FfeTaps
) (
  input  logic                                clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                flush_i,

  // slicer error tags (c+20)
  input  logic                                err_valid_i,
  input  mode_e                               err_mode_i,
  input  logic                                err_window_flag_i,

  // lane sum of the gradient part (c+23)
  input  logic [Taps-1:0][FfeGradWidth-1:0]   grad_i,

  // preconditioner select (c+23)
  input  logic                                precond_i,

  // stage enables of the gradient part
  output logic                                prod_valid_o,
  output logic                                sum_valid_o,

  // preconditioned gradient and its tag, registered (c+27)
  output logic                                grad_valid_o,
  output logic                                grad_adapt_o,
  output logic                                grad_data_o,
  output logic                                grad_flag_o,
  output logic [Taps-1:0][FfePcWidth-1:0]     grad_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================

  localparam int unsigned GradWidth = FfeGradWidth;
  localparam int unsigned Passes    = FfePasses;
  localparam int unsigned PcWidth   = FfePcWidth;

  // stage numbers are clocks after the ADC strobe
  localparam int unsigned ErrStage   = RxLatency;
  localparam int unsigned ProdStage  = ErrStage + 1;
  localparam int unsigned SumStage   = ErrStage + 2;
  localparam int unsigned PassFirst  = ErrStage + 3;
  localparam int unsigned WriteStage = PassFirst + Passes;

  typedef struct packed {
    logic  valid;
    logic  adapt;    // TRAIN or DATA
    logic  data;
    logic  flag;
    logic  precond;  // set from the pass-1 cycle on
  } tag_t;

  // ==========================================================================
  // Tags (c+21 to c+27)
  // ==========================================================================

  tag_t [WriteStage:ProdStage]         tag_q;
  tag_t                                tag_in;
  logic                                precond_first;

  always_comb begin
    tag_in       = '0;
    tag_in.valid = err_valid_i;
    tag_in.adapt = (err_mode_i == ModeTrain) || (err_mode_i == ModeData);
    tag_in.data  = err_mode_i == ModeData;
    tag_in.flag  = err_window_flag_i;
  end

  // TRAIN vectors only
  assign precond_first = precond_i && tag_q[PassFirst].adapt && !tag_q[PassFirst].data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (flush_i) begin
      tag_q <= '0;
    end else begin
      tag_q                      <= {tag_q[WriteStage-1:ProdStage], tag_in};
      tag_q[PassFirst+1].precond <= precond_first;
    end
  end

  // ==========================================================================
  // Preconditioner passes (c+23 to c+26)
  // ==========================================================================

  // Passes 1 and 2 take the next tap, 3 and 4 the previous one. Each pass
  // grows one bit, which always holds the exact result, so nothing saturates.
  // A vector that is not preconditioned is only sign-extended, which keeps
  // one update latency.
  logic signed [PcWidth-1:0] pass_in [Passes][Taps];
  logic signed [PcWidth-1:0] pass_d [Passes][Taps];
  logic signed [PcWidth-1:0] pass_q [Passes][Taps];
  logic [Passes-1:0]         pass_on;

  for (genvar k = 0; k < Taps; k++) begin : g_pass_first
    assign pass_in[0][k] = PcWidth'($signed(grad_i[k]));
  end

  assign pass_on[0] = precond_first;

  for (genvar i = 0; i < Passes; i++) begin : g_pass
    localparam int unsigned InWidth  = GradWidth + i;
    localparam int unsigned OutWidth = InWidth + 1;
    localparam bit          Forward  = (i < Passes / 2);

    if (i > 0) begin : g_chain
      assign pass_on[i] = tag_q[PassFirst+i].precond;
      for (genvar k = 0; k < Taps; k++) begin : g_in
        assign pass_in[i][k] = pass_q[i-1][k];
      end
    end

    for (genvar k = 0; k < Taps; k++) begin : g_tap
      localparam int Near = Forward ? k + 1 : k - 1;

      logic [OutWidth-1:0] own;
      logic [OutWidth-1:0] near;
      logic [OutWidth-1:0] near_inv;
      logic [OutWidth-1:0] quarter;
      logic [OutWidth-1:0] sum;
      logic [OutWidth-1:0] carry;
      logic [OutWidth-1:0] result;

      assign own = OutWidth'($signed(pass_in[i][k][InWidth-1:0]));
      if ((Near < 0) || (Near >= Taps)) begin : g_edge
        assign near = '0;
      end else begin : g_inner
        assign near = OutWidth'($signed(pass_in[i][Near][InWidth-1:0]));
      end

      // own - near + (near >>> 2), the carry-in of the negation in bit 0
      assign near_inv = ~near;
      assign quarter  = OutWidth'($signed(near) >>> 2);
      assign sum      = own ^ near_inv ^ quarter;
      assign carry    = {(own[OutWidth-2:0] & near_inv[OutWidth-2:0])
                         | (own[OutWidth-2:0] & quarter[OutWidth-2:0])
                         | (near_inv[OutWidth-2:0] & quarter[OutWidth-2:0]), 1'b1};
      assign result   = sum + carry;

      assign pass_d[i][k] = pass_on[i] ? PcWidth'($signed(result)) : PcWidth'($signed(own));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Passes; i++) begin
        for (int k = 0; k < Taps; k++) begin
          pass_q[i][k] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < Passes; i++) begin
        if (tag_q[PassFirst+i].valid) begin
          for (int k = 0; k < Taps; k++) begin
            pass_q[i][k] <= pass_d[i][k];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs to the gradient part and the tap write
  // ==========================================================================

  for (genvar k = 0; k < Taps; k++) begin : g_grad
    assign grad_o[k] = pass_q[Passes-1][k];
  end

  assign prod_valid_o = tag_q[ProdStage].valid;
  assign sum_valid_o  = tag_q[SumStage].valid;
  assign grad_valid_o = tag_q[WriteStage].valid;
  assign grad_adapt_o = tag_q[WriteStage].adapt;
  assign grad_data_o  = tag_q[WriteStage].data;
  assign grad_flag_o  = tag_q[WriteStage].flag;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_KNOWN(a_grad_valid_known, grad_valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_precond_train_only, tag_q[WriteStage].precond |-> tag_q[WriteStage].adapt
             && !tag_q[WriteStage].data, clk_i, rst_ni)

endmodule
