// ============================================================================
// dk_fv_sat_timing.sv : timing loop accumulator saturation harness
// ============================================================================

module dk_fv_sat_timing
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0,
  localparam int unsigned Lanes = lanes_of(ApBuild)
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  rate_e                                              rate_i,
  input  mode_e                                              mode_i,
  input  logic                                               master_i,
  input  cfg_t                                               cfg_i,
  input  adapt_t                                             adapt_i,
  input  logic [NumPairs-1:0]                                slc_valid_i,
  input  mode_e [NumPairs-1:0]                               slc_mode_i,
  input  flags_t [NumPairs-1:0]                              slc_flags_i,
  input  logic [NumPairs-1:0][Lanes-1:0][UnfoldWidth-1:0]    tim_y_i,
  input  logic [NumPairs-1:0][Lanes-1:0][UnfoldDecWidth-1:0] tim_d_i
);

  localparam int unsigned ZpWidth  = UnfoldWidth + UnfoldDecWidth + 2;
  localparam int unsigned SumWidth = ZpWidth + 2;
  localparam int unsigned ExtWidth = SumWidth + 2;
  localparam int unsigned DevWidth = SumWidth + 1;
  localparam int unsigned RefWidth = 48;

  typedef logic signed [RefWidth-1:0] ref_t;

  localparam ref_t AccMax = (ref_t'(1) <<< (TimAccWidth - 1)) - 1;
  localparam ref_t AccMin = -(ref_t'(1) <<< (TimAccWidth - 1));

  cbus_req_t cbus_idle;
  logic      tim_sat_evt;

  assign cbus_idle = '0;

  // the run input follows the reset, as dk_rst_sync drives both alike
  dk_timing #(
    .ApBuild (ApBuild)
  ) u_timing (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .run_i          (rst_ni),
    .rate_i         (rate_i),
    .mode_i         (mode_i),
    .master_i       (master_i),
    .cfg_i          (cfg_i),
    .adapt_i        (adapt_i),
    .ctrl_o         (),
    .rate_refused_o (),
    .slc_valid_i    (slc_valid_i),
    .slc_mode_i     (slc_mode_i),
    .slc_flags_i    (slc_flags_i),
    .tim_y_i        (tim_y_i),
    .tim_d_i        (tim_d_i),
    .phase_o        (),
    .tloss_evt_o    (),
    .tim_sat_evt_o  (tim_sat_evt),
    .cbus_req_i     (cbus_idle),
    .cbus_rsp_o     ()
  );

  // ==========================================================================
  // Reference loop update
  // ==========================================================================

  // IN <= sat32(IN + rnd(avg, KI)), PH <= sat32(PH + rnd(avg, KP) + IN') and
  // OF[p] <= sat32(OF[p] + rnd(zp - avg, KO)). rnd(v, s) = (v + 2^(s-1)) >>> s
  // is taken as (v >>> s) plus bit s - 1 of v, the rnd task proving the two
  // equal.
  function automatic ref_t rnd(input ref_t value, input logic [4:0] shift);
    if (shift == '0) begin
      return value;
    end
    return (value >>> shift) + (value[shift - 5'd1] ? ref_t'(1) : ref_t'(0));
  endfunction

  function automatic ref_t sat32(input ref_t value);
    return (value > AccMax) ? AccMax : (value < AccMin) ? AccMin : value;
  endfunction

  function automatic logic out32(input ref_t value);
    return (value > AccMax) || (value < AccMin);
  endfunction

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
`endif

  // shifts and master, one cycle old
  logic [4:0] kp_shift_q;
  logic [4:0] ki_shift_q;
  logic [4:0] ko_shift_q;
  logic       master_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_shift_q <= '0;
      ki_shift_q <= '0;
      ko_shift_q <= '0;
      master_q   <= 1'b0;
    end else begin
      kp_shift_q <= cfg_i.tim_kp_shift;
      ki_shift_q <= cfg_i.tim_ki_shift;
      ko_shift_q <= cfg_i.tim_ko_shift;
      master_q   <= master_i;
    end
  end

  ref_t                integ_exact;
  ref_t                integ_next;
  ref_t                phase_exact;
  ref_t [NumPairs-1:0] offset_exact;
  logic                integ_clamp;
  logic                phase_clamp;
  logic [NumPairs-1:0] offset_clamp;
  logic                event_d;
  logic                event_q;

  assign integ_exact = ref_t'(u_timing.integ_q) + rnd(ref_t'(u_timing.avg_q), ki_shift_q);
  assign integ_clamp = !master_q && out32(integ_exact);
  assign integ_next  = master_q ? ref_t'(u_timing.integ_q) : sat32(integ_exact);
  assign phase_exact = ref_t'(u_timing.phase_q) + rnd(ref_t'(u_timing.avg_q), kp_shift_q)
                     + integ_next;
  assign phase_clamp = out32(phase_exact);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic signed [ExtWidth-1:0]    deviation;
    logic signed [TimAccWidth-1:0] offset;

    assign deviation       = u_timing.pair_dev_q[p];
    assign offset          = u_timing.offset_q[p];
    assign offset_exact[p] = ref_t'(offset) + rnd(ref_t'(deviation), ko_shift_q);
    assign offset_clamp[p] = out32(offset_exact[p]);

`ifdef FORMAL
    logic signed [TimAccWidth-1:0] offset_d;

    assign offset_d = u_timing.offset_d[p];

    // the pair deviation zp - avg needs one bit above the sum
    always_comb begin
      if (rst_ni && !init_q) begin
        assert (ref_t'(deviation) == ref_t'($signed(DevWidth'(deviation))));
        assert (!u_timing.offset_update[p] || (ref_t'(offset_d) == sat32(offset_exact[p])));
      end
    end
`endif
  end

  ref_t                phase_next;
  ref_t [NumPairs-1:0] offset_next;

  assign phase_next = sat32(phase_exact);

  for (genvar p = 0; p < NumPairs; p++) begin : g_offset_next
    assign offset_next[p] = sat32(offset_exact[p]);
  end

  assign event_d = (u_timing.integ_update && integ_clamp) || (u_timing.loop_update && phase_clamp)
                || |(u_timing.offset_update & offset_clamp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
    end else begin
      event_q <= event_d;
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni && !init_q) begin
      assert (!u_timing.integ_update || (ref_t'(u_timing.integ_d) == integ_next));
      assert (!u_timing.loop_update || (ref_t'(u_timing.phase_d) == phase_next));
      assert (tim_sat_evt == event_q);

      // copies agree
      assert (kp_shift_q == u_timing.kp_shift_q);
      assert (ki_shift_q == u_timing.ki_shift_q);
      assert (ko_shift_q == u_timing.ko_shift_q);
      assert (master_q == u_timing.master_q);
    end
  end
`endif

endmodule
