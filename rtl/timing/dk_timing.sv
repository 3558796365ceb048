// ============================================================================
// dk_timing.sv : timing recovery, phase words and symbol strobe
// ============================================================================

`include "dk_assert.svh"

module dk_timing
  import dk_pkg::*;
#(
  parameter  bit          ApBuild = 1'b0,
  localparam int unsigned Lanes   = lanes_of(ApBuild)
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               run_i,
  input  rate_e                                              rate_i,
  input  mode_e                                              mode_i,
  input  logic                                               master_i,
  input  cfg_t                                               cfg_i,
  input  adapt_t                                             adapt_i,
  output ctrl_t                                              ctrl_o,
  output logic                                               rate_refused_o,
  input  logic [NumPairs-1:0]                                slc_valid_i,
  input  mode_e [NumPairs-1:0]                               slc_mode_i,
  input  flags_t [NumPairs-1:0]                              slc_flags_i,
  input  logic [NumPairs-1:0][Lanes-1:0][UnfoldWidth-1:0]    tim_y_i,
  input  logic [NumPairs-1:0][Lanes-1:0][UnfoldDecWidth-1:0] tim_d_i,
  output logic [NumPairs-1:0][PhaseWidth-1:0]                phase_o,
  output logic [NumPairs-1:0]                                tloss_evt_o,
  output logic                                               tim_sat_evt_o,
  input  cbus_req_t                                          cbus_req_i,
  output cbus_rsp_t                                          cbus_rsp_o
);

  localparam int unsigned ZWidth        = UnfoldWidth + UnfoldDecWidth + 1;
  localparam int unsigned ZpWidth       = ZWidth + 1;
  localparam int unsigned SumWidth      = ZpWidth + 2;
  localparam int unsigned AccWidth      = TimAccWidth;
  localparam int unsigned ExtWidth      = SumWidth + 2;
  localparam int unsigned ExtIndexWidth = $clog2(ExtWidth);
  localparam int unsigned PhaseLsb      = 12;
  localparam int unsigned MaxLimit      = 4;
  localparam int unsigned LowWidth      = PhaseLsb + PhaseWidth;
  localparam int unsigned SpanWidth     = ExtWidth + 2;
  localparam int unsigned LimitLsb      = PhaseLsb + PhaseWidth;
  localparam int unsigned BusWords      = 2 + NumPairs;
  localparam int unsigned BusIndexWidth = $clog2(BusWords);

  localparam logic signed [AccWidth-1:0] AccMax = {1'b0, {(AccWidth-1){1'b1}}};
  localparam logic signed [AccWidth-1:0] AccMin = {1'b1, {(AccWidth-1){1'b0}}};

  ctrl_t ctrl;
  logic  flush;

  // ==========================================================================
  // Strobe and rate
  // ==========================================================================

  dk_strobe #(
    .ApBuild (ApBuild)
  ) u_strobe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .run_i          (run_i),
    .rate_i         (rate_i),
    .mode_i         (mode_i),
    .ctrl_o         (ctrl),
    .rate_refused_o (rate_refused_o)
  );

  assign ctrl_o = ctrl;
  assign flush  = ctrl.flush;

  // ==========================================================================
  // Detectors, cycle c_adc + 20
  // ==========================================================================

  logic [NumPairs-1:0]                               det_valid;
  logic [NumPairs-1:0]                               det_active;
  logic [NumPairs-1:0]                               det_frozen;
  logic signed [NumPairs-1:0][Lanes-1:0][ZWidth-1:0] det_z;

  for (genvar p = 0; p < NumPairs; p++) begin : g_det
    dk_mm_detector #(
      .ApBuild (ApBuild)
    ) u_det (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush),
      .valid_i  (slc_valid_i[p]),
      .mode_i   (slc_mode_i[p]),
      .flags_i  (slc_flags_i[p]),
      .y_i      (tim_y_i[p]),
      .d_i      (tim_d_i[p]),
      .valid_o  (det_valid[p]),
      .active_o (det_active[p]),
      .frozen_o (det_frozen[p]),
      .z_o      (det_z[p])
    );
  end : g_det

  // ==========================================================================
  // Pair errors and error sum, cycle c_adc + 21
  // ==========================================================================

  logic signed [NumPairs-1:0][ZpWidth-1:0] pair_err;
  logic signed [SumWidth-1:0]              err_sum;
  logic [2:0]                              unfrozen_count;

  always_comb begin
    err_sum        = '0;
    unfrozen_count = '0;
    for (int p = 0; p < NumPairs; p++) begin
      pair_err[p] = '0;
      for (int l = 0; l < Lanes; l++) begin
        pair_err[p] = ZpWidth'($signed(pair_err[p]) + ZpWidth'($signed(det_z[p][l])));
      end
      if (!det_frozen[p]) begin
        err_sum        = err_sum + SumWidth'($signed(pair_err[p]));
        unfrozen_count = unfrozen_count + 3'd1;
      end
    end
  end

  logic                                    sum_valid_q;
  logic                                    sum_active_q;
  logic [NumPairs-1:0]                     sum_frozen_q;
  logic [2:0]                              sum_count_q;
  logic signed [SumWidth-1:0]              sum_q;
  logic signed [NumPairs-1:0][ZpWidth-1:0] sum_pair_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q    <= 1'b0;
      sum_active_q   <= 1'b0;
      sum_frozen_q   <= '0;
      sum_count_q    <= '0;
      sum_q          <= '0;
      sum_pair_err_q <= '0;
    end else begin
      sum_valid_q  <= det_valid[0] && !flush;
      sum_active_q <= det_active[0];
      sum_frozen_q <= det_frozen;
      if (det_valid[0]) begin
        sum_count_q    <= unfrozen_count;
        sum_q          <= err_sum;
        sum_pair_err_q <= pair_err;
      end
    end
  end

  // ==========================================================================
  // Average, cycle c_adc + 22
  // ==========================================================================

  logic signed [SumWidth-1:0]              err_avg;
  logic signed [NumPairs-1:0][ExtWidth-1:0] pair_dev;

  // K = {0, 256, 128, 85, 64} for u = 0 .. 4, applied as sum * K >>> 8. Only
  // u = 3 needs a real product, which is a four-term shift-add.
  always_comb begin
    case (sum_count_q)
      3'd1:    err_avg = sum_q;
      3'd2:    err_avg = sum_q >>> 1;
      3'd3:    err_avg = SumWidth'((((SumWidth + 8)'(sum_q) <<< 6)
                                  + ((SumWidth + 8)'(sum_q) <<< 4)
                                  + ((SumWidth + 8)'(sum_q) <<< 2)
                                  +  (SumWidth + 8)'(sum_q)) >>> 8);
      3'd4:    err_avg = sum_q >>> 2;
      default: err_avg = '0;
    endcase
  end

  // The pair deviation is formed here so that no carry chain runs ahead of
  // the offset shifter in the update cycle.
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      pair_dev[p] = ExtWidth'($signed(sum_pair_err_q[p])) - ExtWidth'(err_avg);
    end
  end

  logic                                     avg_valid_q;
  logic                                     avg_active_q;
  logic [NumPairs-1:0]                      avg_frozen_q;
  logic signed [SumWidth-1:0]               avg_q;
  logic signed [NumPairs-1:0][ExtWidth-1:0] pair_dev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_valid_q  <= 1'b0;
      avg_active_q <= 1'b0;
      avg_frozen_q <= '0;
      avg_q        <= '0;
      pair_dev_q   <= '0;
    end else begin
      avg_valid_q  <= sum_valid_q && !flush;
      avg_active_q <= sum_active_q;
      avg_frozen_q <= sum_frozen_q;
      if (sum_valid_q) begin
        avg_q      <= err_avg;
        pair_dev_q <= pair_dev;
      end
    end
  end

  // ==========================================================================
  // Coefficient bus holder
  // ==========================================================================

  // words PH, IN and OF[0] to OF[3], in that order
  logic                     bus_hit;
  logic [BusIndexWidth-1:0] bus_index;
  logic                     bus_write;
  logic [BusIndexWidth-1:0] bus_word;
  logic [AccWidth-1:0]      bus_wdata;
  logic [AccWidth-1:0]      bus_rword;
  logic                     req_offset_word;
  logic                     req_phase;
  logic                     req_integ;
  logic [NumPairs-1:0]      req_offset;

  logic signed [AccWidth-1:0]               phase_q;
  logic signed [AccWidth-1:0]               integ_q;
  logic signed [NumPairs-1:0][AccWidth-1:0] offset_q;

  assign req_offset_word = !cbus_req_i.addr[CbusAddrWidth-1]
                        && (cbus_req_i.addr[9:0] == CbusTimOffset);
  assign bus_hit         = (cbus_req_i.addr == CbusTimPhase) || (cbus_req_i.addr == CbusTimInteg)
                        || req_offset_word;
  assign bus_index       = cbus_req_i.addr[CbusAddrWidth-1]
                         ? BusIndexWidth'(cbus_req_i.addr[0])
                         : BusIndexWidth'(3'd2 + 3'(cbus_req_i.addr[11:10]));

  dk_cbus_port #(
    .Words     (BusWords),
    .DataWidth (AccWidth),
    .Signed    (1'b1)
  ) u_cbus_port (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (cbus_req_i),
    .hit_i   (bus_hit),
    .index_i (bus_index),
    .write_o (bus_write),
    .index_o (bus_word),
    .wdata_o (bus_wdata),
    .rword_i (bus_rword),
    .rsp_o   (cbus_rsp_o)
  );

  always_comb begin
    req_phase = bus_write && (bus_word == BusIndexWidth'(0));
    req_integ = bus_write && (bus_word == BusIndexWidth'(1));
    bus_rword = (bus_word == BusIndexWidth'(0)) ? phase_q : integ_q;
    for (int p = 0; p < NumPairs; p++) begin
      req_offset[p] = bus_write && (bus_word == BusIndexWidth'(2 + p));
      if (bus_word == BusIndexWidth'(2 + p)) begin
        bus_rword = offset_q[p];
      end
    end
  end

  // ==========================================================================
  // Loop settings, read in c_adc + 22
  // ==========================================================================

  logic [4:0] kp_shift_q;
  logic [4:0] ki_shift_q;
  logic [4:0] ko_shift_q;
  logic [2:0] limit_q;
  logic       master_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_shift_q <= '0;
      ki_shift_q <= '0;
      ko_shift_q <= '0;
      limit_q    <= '0;
      master_q   <= 1'b0;
    end else begin
      kp_shift_q <= cfg_i.tim_kp_shift;
      ki_shift_q <= cfg_i.tim_ki_shift;
      ko_shift_q <= cfg_i.tim_ko_shift;
      limit_q    <= (cfg_i.tim_limit > 3'(MaxLimit)) ? 3'(MaxLimit) : cfg_i.tim_limit;
      master_q   <= master_i;
    end
  end

  // ==========================================================================
  // Loop update, cycle c_adc + 23
  // ==========================================================================

  logic signed [AccWidth-1:0]               phase_d;
  logic signed [AccWidth-1:0]               integ_d;
  logic signed [NumPairs-1:0][AccWidth-1:0] offset_d;

  logic                loop_update;
  logic                integ_update;
  logic [NumPairs-1:0] offset_update;
  logic                integ_hit;
  logic                phase_hit;
  logic [NumPairs-1:0] offset_hit;
  logic                sat_evt;

  logic signed [ExtWidth-1:0] integ_step;
  logic signed [ExtWidth-1:0] phase_step;
  logic                       integ_round;
  logic                       phase_round;
  logic [NumPairs-1:0]        offset_round;
  logic signed [ExtWidth-1:0] integ_sum;
  logic signed [ExtWidth-1:0] integ_cap;
  logic signed [ExtWidth-1:0] phase_open;
  logic signed [ExtWidth-1:0] phase_capped;
  logic signed [ExtWidth-1:0] phase_sum;
  logic signed [ExtWidth-1:0] offset_step [NumPairs];
  logic signed [ExtWidth-1:0] offset_sum [NumPairs];

  // Loop steps round half up. A floor shift biases the integrator by half an
  // LSB per vector, which the loop can only cancel with a standing phase error.
  // (v + 2^(s-1)) >>> s is taken as (v >>> s) plus bit s-1 of v, and that bit
  // joins the update sums as one more operand, so the shifter is not preceded
  // by an add.
  function automatic logic round_of(input logic signed [ExtWidth-1:0] value,
                                    input logic [4:0] shift);
    return (shift != '0) && value[ExtIndexWidth'(shift - 5'd1)];
  endfunction

  // out of range when the bits above the accumulator's sign disagree with it
  function automatic logic acc_hit(input logic [ExtWidth-AccWidth:0] top);
    return !((&top) || !(|top));
  endfunction

  function automatic logic signed [AccWidth-1:0] acc_sat(input logic signed [ExtWidth-1:0] value);
    if (acc_hit(value[ExtWidth-1:AccWidth-1])) begin
      return value[ExtWidth-1] ? AccMin : AccMax;
    end
    return value[AccWidth-1:0];
  endfunction

  // The enable and the hold arrive late, so they only gate the register
  // enables and the final selects. Every sum below assumes the update.
  assign loop_update   = avg_valid_q && avg_active_q && cfg_i.tim_en && !adapt_i.tim_hold
                         && !flush;
  assign integ_update  = loop_update && !master_q;
  assign offset_update = {NumPairs{loop_update}} & ~avg_frozen_q;

  // An accumulator can only leave its range in the direction of its step, so
  // the clamp value is known from the step's sign before the sum is. The sign
  // of the floored step differs from that of the rounded one only when the
  // rounded step is zero, which never clamps. The phase sum is formed with
  // the open and the clamped integrator in parallel.
  always_comb begin
    integ_step  = ExtWidth'(avg_q) >>> ki_shift_q;
    integ_round = round_of(ExtWidth'(avg_q), ki_shift_q);
    if (master_q) begin
      integ_step  = '0;
      integ_round = 1'b0;
    end
    phase_step  = ExtWidth'(avg_q) >>> kp_shift_q;
    phase_round = round_of(ExtWidth'(avg_q), kp_shift_q);
    integ_sum   = ExtWidth'(integ_q) + integ_step + ExtWidth'(integ_round);
    integ_hit   = acc_hit(integ_sum[ExtWidth-1:AccWidth-1]);
    integ_cap   = ExtWidth'(integ_step[ExtWidth-1] ? AccMin : AccMax);

    phase_open   = ExtWidth'(phase_q) + phase_step + ExtWidth'(phase_round)
                 + ExtWidth'(integ_q) + integ_step + ExtWidth'(integ_round);
    phase_capped = ExtWidth'(phase_q) + phase_step + ExtWidth'(phase_round) + integ_cap;
    phase_sum    = integ_hit ? phase_capped : phase_open;
    phase_hit    = acc_hit(phase_sum[ExtWidth-1:AccWidth-1]);

    integ_d = acc_sat(integ_sum);
    phase_d = acc_sat(phase_sum);

    for (int p = 0; p < NumPairs; p++) begin
      offset_step[p]  = $signed(pair_dev_q[p]) >>> ko_shift_q;
      offset_round[p] = round_of($signed(pair_dev_q[p]), ko_shift_q);
      offset_sum[p]   = ExtWidth'($signed(offset_q[p])) + offset_step[p]
                      + ExtWidth'(offset_round[p]);
      offset_hit[p]   = acc_hit(offset_sum[p][ExtWidth-1:AccWidth-1]);
      offset_d[p]     = acc_sat(offset_sum[p]);
    end
  end

  assign sat_evt = loop_update && ((!master_q && integ_hit) || phase_hit
                                  || |(~avg_frozen_q & offset_hit));

  // A bus write lands after the loop update of the same cycle, so it wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      integ_q  <= '0;
      offset_q <= '0;
    end else begin
      if (loop_update) begin
        phase_q <= phase_d;
      end
      if (integ_update) begin
        integ_q <= integ_d;
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (offset_update[p]) begin
          offset_q[p] <= offset_d[p];
        end
      end

      if (req_phase) begin
        phase_q <= bus_wdata;
      end
      if (req_integ) begin
        integ_q <= bus_wdata;
      end
      for (int p = 0; p < NumPairs; p++) begin
        if (req_offset[p]) begin
          offset_q[p] <= bus_wdata;
        end
      end
    end
  end

  // ==========================================================================
  // Phase words, cycle c_adc + 23
  // ==========================================================================

  // The phase word register takes bits 21:12 of the next PH + OF[p] in the
  // same cycle as the update. A second carry chain after the clamps would not
  // fit, so the low bits of every combination of open and clamped values are
  // summed in parallel and picked once the clamps are known. Only the low
  // bits matter because the word wraps, and a clamp contributes all ones
  // (maximum) or all zeros (minimum) there.
  typedef logic [LowWidth-1:0] low_t;

  logic phase_base_bus;
  logic phase_grow;
  logic phase_clamp;
  logic integ_clamp;
  low_t phase_base;
  low_t phase_inc;
  low_t phase_carry;
  low_t integ_base;
  low_t integ_inc;
  low_t integ_carry;
  low_t integ_cap_low;
  low_t phase_cap_low;

  always_comb begin
    phase_base_bus = req_phase;
    phase_grow     = !phase_base_bus;
    phase_base     = phase_base_bus ? low_t'(bus_wdata) : low_t'(phase_q);
    phase_inc      = phase_grow ? low_t'(phase_step) : '0;
    phase_carry    = low_t'(phase_grow && phase_round);
    integ_base     = phase_grow ? low_t'(integ_q) : '0;
    integ_inc      = phase_grow ? low_t'(integ_step) : '0;
    integ_carry    = low_t'(phase_grow && integ_round);
    integ_cap_low  = phase_grow ? low_t'(integ_cap) : '0;
    integ_clamp    = phase_grow && integ_hit;
    phase_clamp    = phase_grow && phase_hit;
    phase_cap_low  = phase_sum[ExtWidth-1] ? '0 : '1;
  end

  logic [NumPairs-1:0][PhaseWidth-1:0] phase_word_d;
  logic [NumPairs-1:0][PhaseWidth-1:0] phase_word_q;
  logic [NumPairs-1:0][PhaseLsb-1:0]   fraction;
  logic [NumPairs-1:0][PhaseLsb-1:0]   fraction_hold;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      logic offset_base_bus;
      logic offset_grow;
      logic offset_clamp;
      low_t offset_base;
      low_t offset_inc;
      low_t offset_carry;
      low_t offset_cap_low;
      low_t open_open;
      low_t capped_open;
      low_t open_clamp;
      low_t capped_clamp;
      low_t phase_side;
      low_t word;
      low_t word_hold;

      offset_base_bus = req_offset[p];
      offset_grow     = !avg_frozen_q[p] && !offset_base_bus;
      offset_base     = offset_base_bus ? low_t'(bus_wdata) : low_t'(offset_q[p]);
      offset_inc      = offset_grow ? low_t'(offset_step[p]) : '0;
      offset_carry    = low_t'(offset_grow && offset_round[p]);
      offset_cap_low  = offset_step[p][ExtWidth-1] ? '0 : '1;
      offset_clamp    = offset_grow && offset_hit[p];

      open_open    = phase_base + phase_inc + integ_base + integ_inc + offset_base + offset_inc
                   + phase_carry + integ_carry + offset_carry;
      capped_open  = phase_base + phase_inc + integ_cap_low + offset_base + offset_inc
                   + phase_carry + offset_carry;
      open_clamp   = phase_base + phase_inc + integ_base + integ_inc + offset_cap_low
                   + phase_carry + integ_carry;
      capped_clamp = phase_base + phase_inc + integ_cap_low + offset_cap_low + phase_carry;
      phase_side   = offset_base + offset_inc + phase_cap_low + offset_carry;

      case ({phase_clamp, offset_clamp, integ_clamp})
        3'b000:  word = open_open;
        3'b001:  word = capped_open;
        3'b010:  word = open_clamp;
        3'b011:  word = capped_clamp;
        3'b100,
        3'b101:  word = phase_side;
        default: word = phase_cap_low + offset_cap_low;
      endcase
      word_hold        = phase_base + offset_base;

      phase_word_d[p]  = loop_update ? word[PhaseLsb +: PhaseWidth]
                                     : word_hold[PhaseLsb +: PhaseWidth];
      fraction[p]      = word[PhaseLsb-1:0];
      fraction_hold[p] = word_hold[PhaseLsb-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_word_q <= '0;
    end else begin
      phase_word_q <= phase_word_d;
    end
  end

  // ==========================================================================
  // Timing loss and events, formed in c_adc + 23
  // ==========================================================================

  // Both conditions are judged in the update cycle so that the event leaves
  // from a register in c_adc + 24. The state after the update ignores a bus
  // write of the same cycle. Its unwrapped phase is summed for every choice of
  // open or clamped phase, in parallel with the clamps, and one result is
  // picked once they are known. With the limit L in symbols, the code lies in
  // [-1024 L, 1024 L] exactly when the unwrapped value plus L * 2^22 lies in
  // [0, L * 2^23 + 2^12).
  typedef logic signed [SpanWidth-1:0] span_t;

  span_t               limit_bias;
  logic                phase_top;
  logic [NumPairs-1:0] lost_before;
  logic [NumPairs-1:0] lost_after;
  logic [NumPairs-1:0] tloss_q;
  logic                tim_sat_q;

  assign limit_bias = span_t'(limit_q) <<< LimitLsb;
  assign phase_top  = !phase_sum[ExtWidth-1];

  function automatic logic outside(input span_t biased, input logic [2:0] limit_symbols);
    logic [SpanWidth-PhaseLsb-2:0] high;
    high = biased[SpanWidth-2:PhaseLsb];
    if (biased[SpanWidth-1]) begin
      return 1'b1;
    end
    if (high[SpanWidth-PhaseLsb-2:PhaseWidth+4] != '0) begin
      return 1'b1;
    end
    if (high[PhaseWidth+3:PhaseWidth+1] != limit_symbols) begin
      return high[PhaseWidth+3:PhaseWidth+1] > limit_symbols;
    end
    return high[PhaseWidth:0] != '0;
  endfunction

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      span_t phase_open_side;
      span_t phase_capped_side;
      span_t offset_open_side;
      span_t offset_cap_side;
      span_t offset_side;
      logic  lost_open;
      logic  lost_capped;
      logic  lost_top;
      logic  lost_bottom;

      phase_open_side   = span_t'(phase_q) + span_t'(phase_step) + span_t'(phase_round)
                        + span_t'(integ_q) + span_t'(integ_step) + span_t'(integ_round);
      phase_capped_side = span_t'(phase_q) + span_t'(phase_step) + span_t'(phase_round)
                        + span_t'(integ_cap);
      offset_open_side  = span_t'($signed(offset_q[p])) + limit_bias;
      if (!avg_frozen_q[p]) begin
        offset_open_side = offset_open_side + span_t'(offset_step[p])
                         + span_t'(offset_round[p]);
      end
      offset_cap_side   = (offset_step[p][ExtWidth-1] ? span_t'(AccMin) : span_t'(AccMax))
                        + limit_bias;
      offset_side       = (!avg_frozen_q[p] && offset_hit[p]) ? offset_cap_side
                                                                : offset_open_side;

      lost_open   = outside(phase_open_side + offset_side, limit_q);
      lost_capped = outside(phase_capped_side + offset_side, limit_q);
      lost_top    = outside(span_t'(AccMax) + offset_side, limit_q);
      lost_bottom = outside(span_t'(AccMin) + offset_side, limit_q);

      if (phase_hit) begin
        lost_after[p] = phase_top ? lost_top : lost_bottom;
      end else begin
        lost_after[p] = integ_hit ? lost_capped : lost_open;
      end

      lost_before[p] = outside(span_t'(phase_q) + span_t'($signed(offset_q[p])) + limit_bias,
                               limit_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tloss_q   <= '0;
      tim_sat_q <= 1'b0;
    end else begin
      tloss_q   <= loop_update ? (lost_after & ~lost_before) : '0;
      tim_sat_q <= sat_evt;
    end
  end

  // the register file drops events of the flush cycle
  assign phase_o       = phase_word_q;
  assign tloss_evt_o   = tloss_q;
  assign tim_sat_evt_o = tim_sat_q;

  logic unused_bits;
  assign unused_bits = ^{cfg_i, adapt_i, det_active[NumPairs-1:1], fraction, fraction_hold};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_pairs_aligned, det_valid == {NumPairs{det_valid[0]}}, clk_i, rst_ni)
  `DK_ASSERT(a_one_word_write, $onehot0({req_phase, req_integ, req_offset}), clk_i, rst_ni)
  `DK_ASSERT(a_tloss_after_update, |tloss_evt_o |-> $past(loop_update), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_phase_known, phase_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
