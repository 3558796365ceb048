// ============================================================================
// dk_slicer.sv : modulo and training slicer and MSE
// ============================================================================

`include "dk_assert.svh"

module dk_slicer
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes = lanes_of(ApBuild)
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  ctrl_t                                ctrl_i,
  input  cfg_t                                 cfg_i,

  // summing point (c+17)
  input  logic                                 sum_valid_i,
  input  mode_e                                sum_mode_i,
  input  flags_t                               sum_flags_i,
  input  logic [Lanes-1:0][SoftWidth-1:0]      sum_soft_i,
  input  logic [Lanes-1:0][UnfoldWidth-1:0]    sum_unfold_i,

  // decisions and errors
  output logic                                 slc_valid_o,
  output mode_e                                slc_mode_o,
  output flags_t                               slc_flags_o,
  output logic [Lanes-1:0][SoftWidth-1:0]      slc_soft_o,
  output logic [Lanes-1:0][IdxWidth-1:0]       slc_dec_o,
  output logic [Lanes-1:0][ErrWidth-1:0]       slc_err_o,
  output logic [Lanes-1:0][UnfoldWidth-1:0]    tim_y_o,
  output logic [Lanes-1:0][UnfoldDecWidth-1:0] tim_d_o,
  output logic [MseWidth-1:0]                  mse_o,

  // the same vector one cycle before the port (c+19), for the BLW loop
  output logic                                 blw_valid_o,
  output mode_e                                blw_mode_o,
  output flags_t                               blw_flags_o,
  output logic [Lanes-1:0][ErrWidth-1:0]       blw_err_o
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================

  localparam int unsigned ClampWidth = SoftWidth;
  localparam int unsigned SqWidth    = 2 * ClampWidth - 1;
  localparam int unsigned LevelShift = SoftFrac;
  localparam int unsigned DecShift   = SoftFrac + 1;

  // stage numbers are clocks after the ADC strobe
  localparam int unsigned InStage     = FfeLatency + 1;
  localparam int unsigned SliceStage  = InStage + 1;
  localparam int unsigned SquareStage = InStage + 2;
  localparam int unsigned OutStage    = RxLatency;

  localparam logic signed [UnfoldDecWidth-1:0] Pam2Level = UnfoldDecWidth'(9);

  typedef struct packed {
    logic   valid;
    mode_e  mode;
    flags_t flags;
  } tag_t;

  typedef struct packed {
    logic [Lanes-1:0][SoftWidth-1:0]      folded;
    logic [Lanes-1:0][IdxWidth-1:0]       dec;
    logic [Lanes-1:0][ErrWidth-1:0]       err;
    logic [Lanes-1:0][UnfoldWidth-1:0]    tim_y;
    logic [Lanes-1:0][UnfoldDecWidth-1:0] tim_d;
  } slice_t;

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  // the summing-point register of the DFE is the first stage
  tag_t                      tag_in;
  tag_t [OutStage:SliceStage] tag_q;

  always_comb begin
    tag_in       = '0;
    tag_in.valid = sum_valid_i;
    tag_in.mode  = sum_mode_i;
    tag_in.flags = sum_flags_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (ctrl_i.flush) begin
      tag_q <= '0;
    end else begin
      tag_q[SliceStage] <= tag_in;
      for (int s = SliceStage + 1; s <= OutStage; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // ==========================================================================
  // Decisions (c+17)
  // ==========================================================================

  logic signed [SoftWidth-1:0]      q;
  logic signed [UnfoldWidth-1:0]    yu;
  logic signed [UnfoldDecWidth-1:0] level;
  mode_e                            mode_slice;
  slice_t                           slice_d;
  slice_t                           slice_q;

  assign mode_slice = tag_in.mode;

  always_comb begin
    slice_d = '0;
    for (int l = 0; l < Lanes; l++) begin
      q  = $signed(sum_soft_i[l]);
      yu = $signed(sum_unfold_i[l]);

      if (mode_slice == ModeData) begin
        // nearest odd level of the folded and the unfolded value, ties up
        level             = UnfoldDecWidth'($signed({q[SoftWidth-1 -: IdxWidth], 1'b1}));
        slice_d.dec[l]    = q[SoftWidth-1 -: IdxWidth] ^ 4'b1000;
        slice_d.tim_y[l]  = yu;
        slice_d.tim_d[l]  = {yu[UnfoldWidth-1:DecShift], 1'b1};
      end else begin
        level             = q[SoftWidth-1] ? -Pam2Level : Pam2Level;
        slice_d.dec[l]    = q[SoftWidth-1] ? IdxWidth'(0) : IdxWidth'(1);
        slice_d.tim_y[l]  = UnfoldWidth'(q);
        slice_d.tim_d[l]  = level;
      end

      slice_d.folded[l] = q;
      slice_d.err[l]    = ErrWidth'(q) - (ErrWidth'(level) <<< LevelShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_q <= '0;
    end else if (tag_in.valid) begin
      slice_q <= slice_d;
    end
  end

  // ==========================================================================
  // Error squares (c+18) and output registers (c+19)
  // ==========================================================================

  logic signed [ClampWidth-1:0]   err_clamp;
  logic [Lanes-1:0][SqWidth-1:0]  sq_d;
  logic [Lanes-1:0][SqWidth-1:0]  sq_q;
  logic [Lanes-1:0][SqWidth-1:0]  sq_out_q;
  slice_t                         square_q;
  slice_t                         out_q;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      err_clamp = ClampWidth'(sat_s(wide_t'($signed(slice_q.err[l])), ClampWidth));
      sq_d[l]   = SqWidth'(err_clamp * err_clamp);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_q     <= '0;
      square_q <= '0;
      sq_out_q <= '0;
      out_q    <= '0;
    end else begin
      if (tag_q[SliceStage].valid) begin
        sq_q     <= sq_d;
        square_q <= slice_q;
      end
      if (tag_q[SquareStage].valid) begin
        sq_out_q <= sq_q;
        out_q    <= square_q;
      end
    end
  end

  assign slc_valid_o = tag_q[OutStage].valid;
  assign slc_mode_o  = tag_q[OutStage].mode;
  assign slc_flags_o = tag_q[OutStage].flags;
  assign slc_soft_o  = out_q.folded;
  assign slc_dec_o   = out_q.dec;
  assign slc_err_o   = out_q.err;
  assign tim_y_o     = out_q.tim_y;
  assign tim_d_o     = out_q.tim_d;

  assign blw_valid_o = tag_q[OutStage-1].valid;
  assign blw_mode_o  = tag_q[OutStage-1].mode;
  assign blw_flags_o = tag_q[OutStage-1].flags;
  assign blw_err_o   = square_q.err;

  // ==========================================================================
  // MSE (c+20)
  // ==========================================================================

  logic                         mse_update;

  assign mse_update = slc_valid_o && (slc_flags_o == '0)
                      && ((slc_mode_o == ModeTrain) || (slc_mode_o == ModeData))
                      && !ctrl_i.flush;

  dk_mse #(
    .Lanes   (Lanes),
    .SqWidth (SqWidth)
  ) u_mse (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .update_i (mse_update),
    .sq_i     (sq_out_q),
    .mse_o    (mse_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.mse_target, cfg_i.echo_en, cfg_i.next_en, cfg_i.ffe_en, cfg_i.dfe_en, cfg_i.sched_en, cfg_i.canc_q_shift, cfg_i.canc_t_shift, cfg_i.canc_d_shift, cfg_i.ffe_start, cfg_i.ffe_floor, cfg_i.dfe_shift, cfg_i.holdoff, cfg_i.anneal, cfg_i.q_settle, cfg_i.t_settle, cfg_i.ffe_init, cfg_i.export_mse, cfg_i.export_dwell,
                         ctrl_i.strobe, ctrl_i.rate, ctrl_i.mode, cfg_i.agc_en, cfg_i.dc_en,
                           cfg_i.blw_en, cfg_i.tim_en, cfg_i.agc_shift, cfg_i.dc_shift,
                           cfg_i.blw_shift, cfg_i.agc_target, cfg_i.imp_thresh, cfg_i.imp_hold,
                           cfg_i.tim_kp_shift, cfg_i.tim_ki_shift, cfg_i.tim_ko_shift,
                           cfg_i.tim_limit};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_latency, slc_valid_o |-> $past(sum_valid_i, OutStage - InStage),
             clk_i, rst_ni)
  `DK_ASSERT(a_strobe_aligned, slc_valid_o && !ctrl_i.flush |-> ctrl_i.strobe, clk_i, rst_ni)
  `DK_ASSERT(a_tag_travels,
             slc_valid_o |-> (slc_mode_o == $past(sum_mode_i, OutStage - InStage))
             && (slc_flags_o == $past(sum_flags_i, OutStage - InStage)), clk_i, rst_ni)
  `DK_ASSERT(a_soft_travels,
             slc_valid_o |-> (slc_soft_o == $past(sum_soft_i, OutStage - InStage)),
             clk_i, rst_ni)
  `DK_ASSERT(a_data_known, slc_valid_o |-> !$isunknown({slc_mode_o, slc_flags_o, slc_soft_o,
             slc_dec_o, slc_err_o, tim_y_o, tim_d_o}), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_valid_known, slc_valid_o, clk_i, rst_ni)
  `DK_ASSERT(a_mse_clean, (mse_o != $past(mse_o)) |-> $past(slc_valid_o && (slc_flags_o == '0)
             && !ctrl_i.flush && ((slc_mode_o == ModeTrain) || (slc_mode_o == ModeData))),
             clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
