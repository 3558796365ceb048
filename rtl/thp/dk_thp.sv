// ============================================================================
// dk_thp.sv : transmit mapping and precoders of the four pairs
// ============================================================================

`include "dk_assert.svh"

module dk_thp
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes = lanes_of(ApBuild)
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      run_i,
  input  ctrl_t                                     ctrl_i,
  input  mode_e                                     mode_i,
  input  logic                                      full_retrain_set_i,

  // PCS transmit
  input  logic                                      tx_valid_i,
  output logic                                      tx_ready_o,
  input  logic [NumPairs-1:0][Lanes-1:0][IdxWidth-1:0] tx_idx_i,

  // partner coefficient load
  input  logic                                      ld_valid_i,
  output logic                                      ld_ready_o,
  input  logic [1:0]                                ld_pair_i,
  input  logic [5:0]                                ld_tap_i,
  input  logic [ThpCoefWidth-1:0]                   ld_coef_i,
  input  logic                                      ld_last_i,

  // DAC and transmit history
  output logic                                      dac_valid_o,
  output logic [NumPairs-1:0][Lanes-1:0][DacWidth-1:0] dac_data_o,
  output logic                                      hist_valid_o,
  output logic [NumPairs-1:0][Lanes-1:0][DacWidth-1:0] hist_code_o,

  // status and events
  output logic [NumPairs-1:0]                       set_ready_o,
  output logic                                      full_retrain_o,
  output tx_evt_t                                   evt_o,

  // coefficient bus
  input  cbus_req_t                                 cbus_req_i,
  output cbus_rsp_t                                 cbus_rsp_o
);

  // look-ahead coefficients, exact for |B1| <= 16383
  localparam int unsigned LookFrac = 16;
  localparam int unsigned CWidth   = 21;
  localparam int unsigned N2Width  = 13;
  localparam int unsigned LateSize = 3;

  typedef logic [4:0] level_t;

  // ==========================================================================
  // Strobe and DATA entry
  // ==========================================================================

  logic strobe;
  logic flush;
  logic entry;

  // no port takes a transfer in reset, whatever the control inputs show
  assign strobe     = run_i && ctrl_i.strobe;
  assign flush      = ctrl_i.flush;
  assign tx_ready_o = strobe;

  assign entry = strobe && (mode_i == ModeData) && (ctrl_i.mode != ModeData);

  logic [NumPairs-1:0] ready;
  logic                entry_q;
  logic [NumPairs-1:0] entry_ready_q;
  logic                full_retrain_q;

  // the live set loads one clock after the entry, when older DATA vectors
  // have left the recursion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q        <= 1'b0;
      entry_ready_q  <= '0;
      full_retrain_q <= 1'b0;
    end else begin
      entry_q <= entry;
      if (entry) begin
        entry_ready_q <= ready;
      end
      if ((entry && !(&ready)) || full_retrain_set_i) begin
        full_retrain_q <= 1'b1;
      end else if (strobe && (mode_i == ModeOff || mode_i == ModeQuiet)) begin
        full_retrain_q <= 1'b0;
      end
    end
  end

  assign full_retrain_o = full_retrain_q;

  // ==========================================================================
  // Vector capture and level mapping
  // ==========================================================================

  logic                                         s1_valid_q;
  mode_e                                        s1_mode_q;
  logic                                         s1_present_q;
  logic [NumPairs-1:0][Lanes-1:0][IdxWidth-1:0] s1_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_mode_q    <= ModeOff;
      s1_present_q <= 1'b0;
      s1_idx_q     <= '0;
    end else if (flush) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= strobe;
      if (strobe) begin
        s1_mode_q    <= mode_i;
        s1_present_q <= tx_valid_i;
        s1_idx_q     <= tx_idx_i;
      end
    end
  end

  level_t [NumPairs-1:0][Lanes-1:0]              level;
  logic [NumPairs-1:0][Lanes-1:0][DacWidth-1:0]  bypass;

  for (genvar p = 0; p < NumPairs; p++) begin : g_map_pair
    for (genvar l = 0; l < Lanes; l++) begin : g_map_lane
      always_comb begin
        level[p][l] = '0;
        if (s1_present_q) begin
          case (s1_mode_q)
            ModeData:  level[p][l] = {s1_idx_q[p][l], 1'b1} - level_t'(16);
            ModeQuiet,
            ModeTrain: level[p][l] = s1_idx_q[p][l][0] ? level_t'(9) : -level_t'(9);
            default:   level[p][l] = '0;
          endcase
        end
        bypass[p][l] = {level[p][l], 5'b0};
      end
    end
  end

  logic                                          s2_valid_q;
  logic                                          s2_data_q;
  level_t [NumPairs-1:0][Lanes-1:0]              s2_level_q;
  logic [NumPairs-1:0][Lanes-1:0][DacWidth-1:0]  s2_bypass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_data_q   <= 1'b0;
      s2_level_q  <= '0;
      s2_bypass_q <= '0;
    end else if (flush) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_data_q   <= (s1_mode_q == ModeData);
        s2_level_q  <= level;
        s2_bypass_q <= bypass;
      end
    end
  end

  // ==========================================================================
  // Output valid stages
  // ==========================================================================

  logic                s3_valid_q;
  logic                hist_valid_q;
  logic [LateSize-1:0] late_valid_q;
  logic                dac_valid_q;
  logic                dac_late;
  logic                dac_load;

  // 2.5G adds one strobe period of DAC delay
  assign dac_late = (dac_delay(ctrl_i.rate) != ThpLatency);
  assign dac_load = dac_late ? late_valid_q[LateSize-1] : s3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      hist_valid_q <= 1'b0;
      late_valid_q <= '0;
      dac_valid_q  <= 1'b0;
    end else if (flush) begin
      s3_valid_q   <= 1'b0;
      hist_valid_q <= 1'b0;
      late_valid_q <= '0;
      dac_valid_q  <= 1'b0;
    end else begin
      s3_valid_q   <= s2_valid_q;
      hist_valid_q <= s3_valid_q;
      late_valid_q <= {late_valid_q[LateSize-2:0], hist_valid_q};
      dac_valid_q  <= dac_load;
    end
  end

  // The history takes the flush over a write, so its valid bit leaves
  // unmasked. The DAC port must be low in the flush cycle, which is known
  // only from that cycle's flush register.
  assign hist_valid_o = hist_valid_q;
  assign dac_valid_o  = dac_valid_q && !flush;

  // ==========================================================================
  // Shadow set and preparation
  // ==========================================================================

  logic                                             ld_accept;
  logic                                             ld_error;
  logic                                             bus_limit;
  logic [NumPairs-1:0][ThpTaps:1][ThpCoefWidth-1:0] shadow;
  logic [NumPairs-1:0]                              change;
  logic [NumPairs-1:0]                              prep_busy;

  assign ld_ready_o = run_i && (ctrl_i.mode != ModeData);
  assign ld_accept  = ld_valid_i && ld_ready_o;

  dk_thp_shadow u_shadow (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ld_accept_i (ld_accept),
    .ld_pair_i   (ld_pair_i),
    .ld_tap_i    (ld_tap_i),
    .ld_coef_i   (ld_coef_i),
    .ld_last_i   (ld_last_i),
    .ld_error_o  (ld_error),
    .bus_limit_o (bus_limit),
    .cbus_req_i  (cbus_req_i),
    .cbus_rsp_o  (cbus_rsp_o),
    .shadow_o    (shadow),
    .change_o    (change),
    .ready_o     (ready)
  );

  logic [NumPairs-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready;
    end
  end

  assign set_ready_o = ready_q;

  // ==========================================================================
  // Pairs
  // ==========================================================================

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair

    logic [ThpCoefWidth-1:0]          prep_b1;
    logic [N2Width-1:0]               prep_n2;
    logic [ThpLookTaps:2][CWidth-1:0] prep_c;

    dk_thp_prep #(
      .LookFrac (LookFrac),
      .CWidth   (CWidth),
      .N2Width  (N2Width)
    ) u_prep (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .restart_i (change[p]),
      .shadow_i  (shadow[p]),
      .busy_o    (prep_busy[p]),
      .prep_b1_o (prep_b1),
      .prep_n2_o (prep_n2),
      .prep_c_o  (prep_c)
    );

    dk_thp_pair #(
      .Lanes    (Lanes),
      .LookFrac (LookFrac),
      .CWidth   (CWidth),
      .N2Width  (N2Width)
    ) u_pair (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .load_i       (entry_q),
      .load_ready_i (entry_ready_q[p]),
      .prep_b1_i    (prep_b1),
      .prep_n2_i    (prep_n2),
      .prep_c_i     (prep_c),
      .valid_i      (s2_valid_q),
      .data_i       (s2_data_q),
      .level_i      (s2_level_q[p]),
      .bypass_i     (s2_bypass_q[p]),
      .dac_load_i   (dac_load),
      .dac_late_i   (dac_late),
      .hist_code_o  (hist_code_o[p]),
      .dac_code_o   (dac_data_o[p])
    );

  end : g_pair

  // ==========================================================================
  // Events
  // ==========================================================================

  tx_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q.underrun   <= strobe && !tx_valid_i && (mode_i != ModeOff);
      evt_q.load_error <= ld_error || bus_limit;
      evt_q.incomplete <= entry && !(&ready);
    end
  end

  // the register file drops events that fall in the flush cycle
  assign evt_o = evt_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT_ALWAYS(a_no_load_in_reset, !rst_ni |-> !ld_ready_o, clk_i)

  `DK_ASSERT(a_no_load_in_data, ld_accept |-> (ctrl_i.mode != ModeData), clk_i, rst_ni)

  `DK_ASSERT(a_dac_on_strobe, dac_valid_o |-> strobe, clk_i, rst_ni)

  `DK_ASSERT(a_hist_latency,
             hist_valid_o == ($past(strobe, ThpLatency) && $past(rst_ni, 1) && $past(rst_ni, 2)
                              && $past(rst_ni, 3) && !$past(flush, 1)
                              && !$past(flush, 2) && !$past(flush, 3)),
             clk_i, rst_ni)

  `DK_ASSERT(a_ready_prepared, |(ready & prep_busy) == 1'b0, clk_i, rst_ni)

  `DK_ASSERT(a_strobe_not_flush, !(strobe && flush), clk_i, rst_ni)

  `DK_ASSERT_KNOWN(a_dac_known, {dac_valid_o, dac_data_o, hist_valid_o, hist_code_o}, clk_i, rst_ni)

endmodule
