// ============================================================================
// dk_canc_err.sv : canceller error source and update sequencing
// ============================================================================

`include "dk_assert.svh"

module dk_canc_err
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes       = lanes_of(ApBuild),
  localparam int unsigned BlockWidth  = $clog2(CancBlocks),
  localparam int unsigned OffsetCount = canc_offset_count(ApBuild),
  localparam int unsigned OffsetBits  = (OffsetCount > 1) ? $clog2(OffsetCount) : 1
) (
  input  logic                            clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ctrl_t                           ctrl_i,
  input  adapt_t                          adapt_i,
  input  logic                            enable_i,
  input  logic [BlockWidth-1:0]           block_i,

  // QUIET source: the pair's canceller output
  input  logic                            quiet_valid_i,
  input  mode_e                           quiet_mode_i,
  input  flags_t                          quiet_flags_i,
  input  logic [Lanes-1:0][CancWidth-1:0] quiet_data_i,

  // adjoint source
  input  adj_err_t                        adj_i,

  // regressor read
  output logic [BlockWidth-1:0]           rd_block_o,
  output logic [OffsetBits-1:0]           rd_offset_o,

  // products
  output logic [Lanes-1:0][CancWidth-1:0] mul_err_o,

  // coefficient write
  output logic [BlockWidth-1:0]           wr_block_o,
  output logic                            wr_apply_o,
  output logic                            wr_flagged_o
);

  localparam int unsigned StepWidth = 2;
  localparam int unsigned KeyWidth  = $bits(rate_e) + 1 + StepWidth;
  localparam int unsigned Sources   = 2;
  localparam int unsigned SrcQuiet  = 0;
  localparam int unsigned SrcAdj    = 1;

  // ==========================================================================
  // Offset select table
  // ==========================================================================

  typedef logic [(1 << KeyWidth)-1:0][OffsetBits-1:0] offset_table_t;

  function automatic offset_table_t offset_table();
    offset_table_t table_value;
    rate_e         rate;
    int unsigned   step;
    bit            adjoint;
    table_value = '0;
    for (int key = 0; key < (1 << KeyWidth); key++) begin
      rate    = rate_e'(key >> (1 + StepWidth));
      adjoint = key[StepWidth];
      step    = key % (1 << StepWidth);
      if (canc_step_used(rate, ApBuild, step)) begin
        table_value[key] = OffsetBits'(canc_offset_index(rate, ApBuild, adjoint, step));
      end
    end
    return table_value;
  endfunction

  localparam offset_table_t OffsetTable = offset_table();

  // ==========================================================================
  // Error windows
  // ==========================================================================

  // Every error vector is read in the S clocks that begin with its arrival,
  // two clocks ahead of the coefficient writes a + 2 .. a + S + 1.
  logic [StepWidth-1:0] last_step;

  assign last_step = StepWidth'((1 << strobe_shift(ctrl_i.rate, ApBuild)) - 1);

  logic                                quiet_arrive_q;
  logic                                quiet_flag_q;
  logic [Lanes-1:0][CancWidth-1:0]     quiet_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_arrive_q <= 1'b0;
    end else begin
      quiet_arrive_q <= quiet_valid_i && (quiet_mode_i == ModeQuiet) && !ctrl_i.flush;
    end
  end

  // held until the next canceller output, one strobe period later
  always_ff @(posedge clk_i) begin
    if (quiet_valid_i) begin
      quiet_flag_q <= quiet_flags_i.clip || quiet_flags_i.impulse;
      quiet_data_q <= quiet_data_i;
    end
  end

  logic                                adj_flag_q;
  logic [Lanes-1:0][CancWidth-1:0]     adj_data_q;
  logic [Lanes-1:0][CancWidth-1:0]     adj_data;

  for (genvar l = 0; l < Lanes; l++) begin : g_adj_lane
    assign adj_data[l] = CancWidth'($signed(adj_i.err[l]));
  end

  always_ff @(posedge clk_i) begin
    if (adj_i.valid) begin
      adj_flag_q <= adj_i.flag;
      adj_data_q <= adj_data;
    end
  end

  logic [Sources-1:0]                  arrive;
  logic [Sources-1:0]                  hold_q;
  logic [Sources-1:0][StepWidth-1:0]   step_q;
  logic [Sources-1:0]                  in_window;
  logic [Sources-1:0][StepWidth-1:0]   step;
  logic [Sources-1:0]                  flag;
  logic [Sources-1:0][Lanes-1:0][CancWidth-1:0] data;

  assign arrive[SrcQuiet] = quiet_arrive_q;
  assign arrive[SrcAdj]   = adj_i.valid && !ctrl_i.flush;

  assign flag[SrcQuiet]   = quiet_flag_q;
  assign data[SrcQuiet]   = quiet_data_q;
  assign flag[SrcAdj]     = adj_i.valid ? adj_i.flag : adj_flag_q;
  assign data[SrcAdj]     = adj_i.valid ? adj_data : adj_data_q;

  // A window never starts while the last one is held, so the step comes
  // from registers alone and the regressor select waits for no arrival.
  for (genvar s = 0; s < Sources; s++) begin : g_window
    assign in_window[s] = arrive[s] || hold_q[s];
    assign step[s]      = hold_q[s] ? step_q[s] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[s] <= 1'b0;
        step_q[s] <= '0;
      end else if (ctrl_i.flush) begin
        hold_q[s] <= 1'b0;
        step_q[s] <= '0;
      end else if (in_window[s]) begin
        hold_q[s] <= (step[s] != last_step);
        step_q[s] <= step[s] + 1'b1;
      end
    end
  end : g_window

  // ==========================================================================
  // Regressor read
  // ==========================================================================

  // The source selected now is read. Should the selection change before the
  // write, that write is dropped.
  logic                rd_adj;
  logic                rd_valid;
  logic [KeyWidth-1:0] rd_key;

  assign rd_adj      = !adapt_i.canc_quiet;
  assign rd_valid    = in_window[rd_adj] && !ctrl_i.flush;
  assign rd_key      = {ctrl_i.rate, rd_adj, step[rd_adj]};
  assign rd_offset_o = OffsetTable[rd_key];
  assign rd_block_o  = block_i + BlockWidth'(CancReadLead);

  // ==========================================================================
  // Update pipeline
  // ==========================================================================

  localparam int unsigned Stages = CancReadLead;

  logic [Stages-1:0]                   valid_q;
  logic [Stages-1:0]                   adj_q;
  logic [Stages-1:0]                   flag_q;
  logic [Stages-1:0][BlockWidth-1:0]   block_q;
  logic [Lanes-1:0][CancWidth-1:0]     mul_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      adj_q   <= '0;
      flag_q  <= '0;
      block_q <= '0;
    end else if (ctrl_i.flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], rd_valid};
      adj_q   <= {adj_q[Stages-2:0], rd_adj};
      flag_q  <= {flag_q[Stages-2:0], flag[rd_adj]};
      block_q <= {block_q[Stages-2:0], rd_block_o};
    end
  end

  always_ff @(posedge clk_i) begin
    mul_err_q <= data[rd_adj];
  end

  assign mul_err_o = mul_err_q;

  // ==========================================================================
  // Coefficient write
  // ==========================================================================

  logic wr_valid;
  logic wr_adj;
  logic wr_selected;

  assign wr_valid    = valid_q[Stages-1];
  assign wr_adj      = adj_q[Stages-1];
  assign wr_selected = (wr_adj != adapt_i.canc_quiet);

  assign wr_block_o   = block_q[Stages-1];
  assign wr_apply_o   = wr_valid && wr_selected && !flag_q[Stages-1] && enable_i
                     && !ctrl_i.flush;
  assign wr_flagged_o = wr_valid && wr_selected && flag_q[Stages-1];

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.strobe, ctrl_i.mode, adapt_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (Stages < 2) begin : g_stage_check
    $error("dk_canc_err: the update needs at least two stages");
  end

  `DK_ASSERT(a_block_aligned, wr_valid |-> wr_block_o == block_i, clk_i, rst_ni)
  `DK_ASSERT(a_quiet_windows_apart, !(arrive[SrcQuiet] && hold_q[SrcQuiet]), clk_i, rst_ni)
  `DK_ASSERT(a_adj_windows_apart, !(arrive[SrcAdj] && hold_q[SrcAdj]), clk_i, rst_ni)
  `DK_ASSERT(a_no_apply_in_flush, ctrl_i.flush |-> !wr_apply_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_apply_known, wr_apply_o, clk_i, rst_ni)
  `DK_ASSERT(a_apply_data_known, wr_apply_o |-> !$isunknown(wr_block_o), clk_i, rst_ni)

endmodule
