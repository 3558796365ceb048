// ============================================================================
// dk_mm_detector.sv : Mueller-Muller timing error of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_mm_detector
  import dk_pkg::*;
#(
  parameter  bit          ApBuild   = 1'b0,
  localparam int unsigned Lanes     = lanes_of(ApBuild),
  localparam int unsigned YWidth    = UnfoldWidth,
  localparam int unsigned DWidth    = UnfoldDecWidth,
  localparam int unsigned ProdWidth = YWidth + DWidth,
  localparam int unsigned ZWidth    = ProdWidth + 1
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 flush_i,
  input  logic                                 valid_i,
  input  mode_e                                mode_i,
  input  flags_t                               flags_i,
  input  logic [Lanes-1:0][YWidth-1:0]         y_i,
  input  logic [Lanes-1:0][DWidth-1:0]         d_i,
  output logic                                 valid_o,
  output logic                                 active_o,
  output logic                                 frozen_o,
  output logic signed [Lanes-1:0][ZWidth-1:0]  z_o
);

  logic signed [YWidth-1:0] y_prev_q;
  logic signed [DWidth-1:0] d_prev_q;
  logic                     flagged_prev_q;

  logic                     take;
  logic                     flagged;
  logic                     active;

  logic signed [Lanes-1:0][YWidth-1:0] y_early;
  logic signed [Lanes-1:0][DWidth-1:0] d_early;
  logic signed [Lanes-1:0][ZWidth-1:0] z;

  logic                                valid_q;
  logic                                active_q;
  logic                                frozen_q;
  logic signed [Lanes-1:0][ZWidth-1:0] z_q;

  assign take    = valid_i && !flush_i;
  assign flagged = flags_i.clip || flags_i.impulse;
  assign active  = (mode_i == ModeTrain) || (mode_i == ModeData);

  // ==========================================================================
  // Error per lane
  // ==========================================================================

  // Lane 0 pairs with the last lane of the previous vector, whatever its mode.
  always_comb begin
    y_early[0] = y_prev_q;
    d_early[0] = d_prev_q;
    for (int l = 1; l < Lanes; l++) begin
      y_early[l] = y_i[l-1];
      d_early[l] = d_i[l-1];
    end
  end

  // both products of a lane go into one partial-product tree
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      z[l] = ZWidth'(ProdWidth'($signed(y_i[l])) * ProdWidth'($signed(d_early[l])))
           - ZWidth'(ProdWidth'($signed(y_early[l])) * ProdWidth'($signed(d_i[l])));
    end
  end

  // ==========================================================================
  // Previous symbol
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_prev_q       <= '0;
      d_prev_q       <= '0;
      flagged_prev_q <= 1'b0;
    end else if (flush_i) begin
      y_prev_q       <= '0;
      d_prev_q       <= '0;
      flagged_prev_q <= 1'b0;
    end else if (valid_i) begin
      y_prev_q       <= y_i[Lanes-1];
      d_prev_q       <= d_i[Lanes-1];
      flagged_prev_q <= flagged;
    end
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      active_q <= 1'b0;
      frozen_q <= 1'b0;
      z_q      <= '0;
    end else begin
      valid_q  <= take;
      active_q <= active;
      frozen_q <= flagged || flagged_prev_q;
      if (take) begin
        z_q <= active ? z : '0;
      end
    end
  end

  assign valid_o  = valid_q;
  assign active_o = active_q;
  assign frozen_o = frozen_q;
  assign z_o      = z_q;

  `DK_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_data_known, valid_i ? {y_i, d_i, flags_i, mode_i} : '0, clk_i, rst_ni)

endmodule
