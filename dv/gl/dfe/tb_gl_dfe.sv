// ============================================================================
// tb_gl_dfe.sv : DFE summing point, update and bus against a bench reference
// ============================================================================

module tb_gl_dfe;
  import dk_pkg::*;
  import dk_tb_pkg::*;

  parameter bit          ApBuild = 1'b0;
  parameter int unsigned Taps    = DfeTaps;
  parameter int unsigned Seed    = 1;
  parameter int unsigned Cycles  = 60000;

  localparam int unsigned Lanes     = lanes_of(ApBuild);
  localparam int unsigned Wd        = (Lanes == 2) ? 24 : 48;
  localparam int unsigned GainBlock = 16384;
  localparam int unsigned GainShift = 14;
  localparam logic [1:0]  Pair      = 2'd1;

  // a long TRAIN run without flush completes gain blocks
  localparam int unsigned GainRunStart = 5000;
  localparam int unsigned GainRunEnd   = 30000;

  localparam logic [CbusAddrWidth-1:0] PairBase   = CbusAddrWidth'(Pair) * CbusPairStride;
  localparam logic [CbusAddrWidth-1:0] TapBase    = PairBase + 13'h300;
  localparam logic [CbusAddrWidth-1:0] PresetBase = PairBase + 13'h340;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Unit
  // ==========================================================================

  ctrl_t                             ctrl;
  adapt_t                            adapt;
  train_ctl_t                        train;
  cbus_req_t                         req;
  cbus_rsp_t                         rsp;
  logic                              in_valid;
  mode_e                             in_mode;
  flags_t                            in_flags;
  logic [Lanes-1:0][SoftWidth-1:0]   in_soft;
  logic [Lanes-1:0][UnfoldWidth-1:0] in_unfold;
  logic                              sum_valid;
  mode_e                             sum_mode;
  flags_t                            sum_flags;
  logic [Lanes-1:0][SoftWidth-1:0]   sum_soft;
  logic [Lanes-1:0][UnfoldWidth-1:0] sum_unfold;
  logic [Taps:1][DfeFiltWidth-1:0]   filt;
  logic                              sat_evt;
  logic [GuardGainWidth-1:0]         gain;
  logic [DfeFiltWidth-1:0]           b1_preset;

  dk_dfe #(
    .ApBuild (ApBuild),
    .Taps    (Taps)
  ) u_dfe (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .ctrl_i       (ctrl),
    .pair_i       (Pair),
    .adapt_i      (adapt),
    .train_i      (train),
    .ffe_valid_i  (in_valid),
    .ffe_mode_i   (in_mode),
    .ffe_flags_i  (in_flags),
    .ffe_soft_i   (in_soft),
    .ffe_unfold_i (in_unfold),
    .sum_valid_o  (sum_valid),
    .sum_mode_o   (sum_mode),
    .sum_flags_o  (sum_flags),
    .sum_soft_o   (sum_soft),
    .sum_unfold_o (sum_unfold),
    .filt_o       (filt),
    .sat_evt_o    (sat_evt),
    .gain_o       (gain),
    .b1_preset_o  (b1_preset),
    .cbus_req_i   (req),
    .cbus_rsp_o   (rsp)
  );

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================

  function automatic bit bus_word(input logic [CbusAddrWidth-1:0] addr, output bit is_preset,
                                  output int tap);
    is_preset = 1'b0;
    tap       = 0;
    if ((addr > TapBase) && (addr <= TapBase + Taps)) begin
      tap = int'(addr - TapBase);
      return 1'b1;
    end
    if ((addr > PresetBase) && (addr <= PresetBase + Taps)) begin
      is_preset = 1'b1;
      tap       = int'(addr - PresetBase);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // taps as they stand in the cycle and in the one before
  longint coef_m [1:Taps];
  longint coef_last [1:Taps];
  longint preset_m [1:Taps];
  longint b1_m;

  // decisions since the last flush, newest first
  int     signs [$];
  int     vector_index;
  int     last_flagged;

  // vectors in flight, one slot per cycle of arrival
  bit     slot_valid [4];
  mode_e  slot_mode [4];
  flags_t slot_flags [4];
  bit     slot_clean [4];
  bit     slot_clamp [4];
  longint slot_soft [4][Lanes];
  longint slot_unfold [4][Lanes];
  longint slot_err [4][Lanes];
  int     slot_sign [4][Lanes][1:Taps];

  longint block_sum;
  int     block_count;
  longint gain_m;

  // bus requests of the two cycles before
  bit                       bus_valid_q [2];
  bit                       bus_write_q [2];
  logic [CbusAddrWidth-1:0] bus_addr_q [2];
  logic [31:0]              bus_wdata_q [2];
  bit                       read_expect;
  bit                       read_hit;
  longint                   read_value;

  bit          tap_sat_m;
  int unsigned cycle_count;

  int unsigned failures;
  int unsigned checks;
  int unsigned vectors;
  int unsigned fed_back;
  int unsigned clamps;
  int unsigned updates;
  int unsigned held_flagged;
  int unsigned tap_sats;
  int unsigned sat_events;
  int unsigned gain_blocks;
  int unsigned preset_inits;
  int unsigned bus_reads;
  int unsigned bus_misses;
  int unsigned flushes;

  task automatic fail(input string what);
    failures++;
    if (failures <= 20) begin
      $display("tb_gl_dfe: ERROR at cycle %0d: %s", cycle_count, what);
    end
  endtask

  function automatic int sign_at(input int age);
    return (age <= signs.size()) ? signs[age-1] : 0;
  endfunction

  // ==========================================================================
  // Reference step at every rising edge
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= Taps; k++) begin
        coef_m[k]    = 0;
        coef_last[k] = 0;
        preset_m[k]  = 0;
      end
      b1_m = 0;
      signs.delete();
      vector_index = 0;
      last_flagged = -1000;
      slot_valid   = '{default: 1'b0};
      block_sum    = 0;
      block_count  = 0;
      gain_m       = 0;
      bus_valid_q  = '{default: 1'b0};
      read_expect  = 1'b0;
      tap_sat_m    = 1'b0;
      cycle_count  = 0;
    end else begin
      automatic int     now  = int'(cycle_count % 4);
      automatic int     old  = int'((cycle_count + 2) % 4);
      automatic longint next_coef [1:Taps];
      automatic bit     is_preset;
      automatic int     tap;

      // ---- arrival: summing point on the taps of the cycle before
      slot_valid[now] = 1'b0;
      if (ctrl.flush) begin
        signs.delete();
        vector_index = 0;
        last_flagged = -1000;
        flushes++;
      end else if (in_valid) begin
        automatic bit active = (in_mode == ModeTrain) && adapt.dfe_en;
        slot_valid[now] = 1'b1;
        slot_mode[now]  = in_mode;
        slot_flags[now] = in_flags;
        slot_clamp[now] = 1'b0;
        if (in_flags != '0) last_flagged = vector_index;
        slot_clean[now] = (vector_index - last_flagged) > int'(Wd);
        for (int l = 0; l < Lanes; l++) begin
          automatic longint yu = sext(longint'(in_unfold[l]), UnfoldWidth);
          automatic longint q  = sext(longint'(in_soft[l]), SoftWidth);
          automatic int     s;
          for (int k = 1; k <= Taps; k++) slot_sign[now][l][k] = sign_at(k);
          if (active) begin
            automatic longint t = 0;
            automatic longint r;
            for (int k = 1; k <= Taps; k++) t += (coef_last[k] >>> 8) * sign_at(k);
            r = (9 * t + 32) >>> 6;
            q = sat(yu - r, SoftWidth);
            if (q != yu - r) slot_clamp[now] = 1'b1;
          end
          s = (in_mode == ModeData) ? 0 : (q < 0) ? -1 : 1;
          signs.push_front(s);
          slot_soft[now][l]   = q;
          slot_unfold[now][l] = yu;
          slot_err[now][l]    = q - ((q < 0) ? -1152 : 1152);
        end
        while (signs.size() > Taps + 2 * Lanes) void'(signs.pop_back());
        vector_index++;
        vectors++;
        if (active) fed_back++;
        if (slot_clamp[now]) clamps++;
      end
      for (int k = 1; k <= Taps; k++) coef_last[k] = coef_m[k];

      // ---- bus read sampled in this cycle
      read_expect = 1'b0;
      read_hit    = 1'b0;
      read_value  = 0;
      if (bus_valid_q[0] && !bus_write_q[0]) begin
        read_expect = 1'b1;
        read_hit    = bus_word(bus_addr_q[0], is_preset, tap);
        if (read_hit) read_value = is_preset ? preset_m[tap] : coef_m[tap];
      end

      // ---- update of the vector two cycles old
      for (int k = 1; k <= Taps; k++) next_coef[k] = coef_m[k];
      tap_sat_m = 1'b0;
      if (slot_valid[old] && (slot_mode[old] == ModeTrain) && !ctrl.flush && adapt.dfe_upd) begin
        if (slot_clean[old]) begin
          for (int k = 1; k <= Taps; k++) begin
            automatic longint g = 0;
            automatic longint total;
            for (int l = 0; l < Lanes; l++) g += slot_err[old][l] * slot_sign[old][l][k];
            total = coef_m[k] + rnd(64 * g, int'(adapt.dfe_shift));
            next_coef[k] = sat(total, DfeCoefWidth);
            if (next_coef[k] != total) tap_sat_m = 1'b1;
          end
          updates++;
          if (tap_sat_m) tap_sats++;
        end else begin
          held_flagged++;
        end
      end

      // ---- initialization and bus write: bus over initialization over update
      if (adapt.dfe_init) begin
        for (int k = 1; k <= Taps; k++) next_coef[k] = train.preset ? preset_m[k] : 0;
        if (train.preset) begin
          b1_m = preset_m[1] >>> 8;
          preset_inits++;
        end
      end
      if (bus_valid_q[0] && bus_write_q[0] && bus_word(bus_addr_q[0], is_preset, tap)) begin
        if (is_preset) preset_m[tap] = sext(longint'(bus_wdata_q[0]), DfeCoefWidth);
        else next_coef[tap] = sext(longint'(bus_wdata_q[0]), DfeCoefWidth);
      end
      for (int k = 1; k <= Taps; k++) coef_m[k] = next_coef[k];

      // ---- cursor gain of the vector two cycles old
      if (ctrl.flush || (slot_valid[old] && (slot_mode[old] != ModeTrain))) begin
        block_sum   = 0;
        block_count = 0;
        gain_m      = 0;
      end else if (slot_valid[old] && (slot_flags[old] == '0)) begin
        for (int l = 0; l < Lanes; l++) begin
          block_sum += (slot_soft[old][l] < 0) ? -slot_unfold[old][l] : slot_unfold[old][l];
        end
        block_count += Lanes;
        if (block_count == GainBlock) begin
          gain_m      = sat(block_sum >>> GainShift, GuardGainWidth);
          block_sum   = 0;
          block_count = 0;
          gain_blocks++;
        end
      end

      bus_valid_q[1] = bus_valid_q[0];
      bus_write_q[1] = bus_write_q[0];
      bus_addr_q[1]  = bus_addr_q[0];
      bus_wdata_q[1] = bus_wdata_q[0];
      bus_valid_q[0] = req.valid;
      bus_write_q[0] = req.write;
      bus_addr_q[0]  = req.addr;
      bus_wdata_q[0] = req.wdata;
      cycle_count++;
    end
  end

  // ==========================================================================
  // Checks of the outputs after each edge
  // ==========================================================================

  task automatic check_outputs();
    automatic int  last  = int'((cycle_count + 3) % 4);
    automatic int  clamp = int'(cycle_count % 4);
    automatic bit  event_m;

    for (int k = 1; k <= Taps; k++) begin
      if (sext(longint'(filt[k]), DfeFiltWidth) != (coef_m[k] >>> 8)) begin
        fail($sformatf("filt_o[%0d] %0d, expected %0d", k, sext(longint'(filt[k]), DfeFiltWidth),
                       coef_m[k] >>> 8));
      end
    end

    if (sum_valid != slot_valid[last]) begin
      fail($sformatf("sum_valid_o %0d, expected %0d", sum_valid, slot_valid[last]));
    end else if (sum_valid) begin
      if (sum_mode != slot_mode[last]) fail("sum_mode_o differs");
      if (sum_flags != slot_flags[last]) fail("sum_flags_o differs");
      for (int l = 0; l < Lanes; l++) begin
        if (sext(longint'(sum_soft[l]), SoftWidth) != slot_soft[last][l]) begin
          fail($sformatf("sum_soft_o lane %0d %0d, expected %0d", l,
                         sext(longint'(sum_soft[l]), SoftWidth), slot_soft[last][l]));
        end
        if (sext(longint'(sum_unfold[l]), UnfoldWidth) != slot_unfold[last][l]) begin
          fail($sformatf("sum_unfold_o lane %0d differs", l));
        end
      end
    end

    // tap saturation of the last update, or a clamp of the vector four cycles old
    event_m = tap_sat_m || (slot_valid[clamp] && slot_clamp[clamp]);
    if (sat_evt != event_m) fail($sformatf("sat_evt_o %0d, expected %0d", sat_evt, event_m));
    if (event_m) sat_events++;

    if (sext(longint'(gain), GuardGainWidth) != gain_m) begin
      fail($sformatf("gain_o %0d, expected %0d", sext(longint'(gain), GuardGainWidth), gain_m));
    end
    if (sext(longint'(b1_preset), DfeFiltWidth) != b1_m) begin
      fail($sformatf("b1_preset_o %0d, expected %0d", sext(longint'(b1_preset), DfeFiltWidth),
                     b1_m));
    end

    if (read_expect) begin
      if (rsp.hit != read_hit) begin
        fail($sformatf("bus read of %0h hit %0d, expected %0d", bus_addr_q[1], rsp.hit, read_hit));
      end else if (read_hit && (sext(longint'(rsp.rdata), 32) != read_value)) begin
        fail($sformatf("bus read of %0h %0d, expected %0d", bus_addr_q[1],
                       sext(longint'(rsp.rdata), 32), read_value));
      end
      if (read_hit) bus_reads++;
      else bus_misses++;
    end
    checks++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic logic [CbusAddrWidth-1:0] pick_addr();
    case ($urandom % 6)
      0, 1: return TapBase + 1 + CbusAddrWidth'($urandom % DfeTaps);
      2, 3: return PresetBase + 1 + CbusAddrWidth'($urandom % DfeTaps);
      4:    return (chance(500) ? TapBase : PresetBase) + CbusAddrWidth'($urandom % 2) * (Taps + 1);
      default: return CbusAddrWidth'((Pair + 1) % NumPairs) * CbusPairStride + 13'h301;
    endcase
  endfunction

  // filter bits of a few hundred LSB, sometimes next to a limit
  function automatic logic [31:0] tap_value();
    logic signed [23:0] value;
    value = 24'($signed($urandom % 32'h0004_0000) - 32'sh0002_0000);
    if (chance(20)) value = chance(500) ? 24'h7f_ffff - 24'($urandom % 256)
                                        : 24'h80_0000 + 24'($urandom % 256);
    return 32'($signed(value));
  endfunction

  int unsigned period;
  int unsigned phase;
  int unsigned mode_hold;
  int unsigned quiet_before;
  int unsigned quiet_after;
  mode_e       run_mode;

  initial begin
    void'($urandom(Seed));
    failures     = 0;
    checks       = 0;
    vectors      = 0;
    fed_back     = 0;
    clamps       = 0;
    updates      = 0;
    held_flagged = 0;
    tap_sats     = 0;
    sat_events   = 0;
    gain_blocks  = 0;
    preset_inits = 0;
    bus_reads    = 0;
    bus_misses   = 0;
    flushes      = 0;
    rst_n        = 1'b0;
    ctrl         = '0;
    ctrl.mode    = ModeTrain;
    adapt        = '0;
    train        = '0;
    req          = '0;
    in_valid     = 1'b0;
    in_mode      = ModeTrain;
    in_flags     = '0;
    in_soft      = '0;
    in_unfold    = '0;
    period       = 1;
    phase        = 0;
    mode_hold    = 0;
    quiet_before = 0;
    quiet_after  = 0;
    run_mode     = ModeTrain;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      automatic bit gain_run = (cycle >= GainRunStart) && (cycle < GainRunEnd);
      @(negedge clk);
      check_outputs();

      // ---- flush in a gap of the vector stream
      // No vector is in flight at a flush and none arrives in the 16 cycles
      // after it, as in the receive pipeline, so no vector is lost to it.
      ctrl.flush = 1'b0;
      if (quiet_before != 0) begin
        quiet_before--;
        if (quiet_before == 0) begin
          ctrl.flush  = 1'b1;
          quiet_after = 17;
        end
      end else if (quiet_after != 0) begin
        quiet_after--;
      end else if (chance(1) && !gain_run) begin
        quiet_before = 5;
      end
      ctrl.strobe = !ctrl.flush;

      // ---- vector stream at a period of 1, 2 or 4 cycles
      if (mode_hold == 0) begin
        mode_hold = 300 + ($urandom % 3000);
        period    = gain_run ? 1 : (1 << ($urandom % 3));
        run_mode  = (gain_run || chance(700)) ? ModeTrain : mode_e'($urandom % 4);
      end else begin
        mode_hold--;
      end
      phase     = (phase + 1) % period;
      in_valid  = (phase == 0) && (quiet_before == 0) && (quiet_after == 0) && !ctrl.flush;
      in_mode   = run_mode;
      in_flags  = chance(3) ? flags_t'($urandom % 3 + 1) : '0;
      for (int l = 0; l < Lanes; l++) begin
        automatic longint yu = chance(500) ? 1152 : -1152;
        yu += $signed($urandom % 801) - 400;
        if (chance(10)) yu = sext(longint'($urandom), UnfoldWidth);
        in_unfold[l] = UnfoldWidth'(yu);
        in_soft[l]   = (in_mode == ModeData) ? SoftWidth'($urandom)
                                             : SoftWidth'(sat(yu, SoftWidth));
      end

      // ---- controls
      adapt.dfe_en    = chance(990) ? adapt.dfe_en : !adapt.dfe_en;
      if (gain_run) adapt.dfe_en = 1'b1;
      adapt.dfe_upd   = !chance(50);
      adapt.dfe_shift = AdaptStepWidth'(8 + $urandom % 8);
      adapt.dfe_init  = chance(1);
      train.preset    = chance(600);

      // ---- bus access every few cycles
      req = '0;
      if (chance(100)) begin
        req.valid = 1'b1;
        req.write = chance(600);
        req.addr  = pick_addr();
        req.wdata = tap_value();
      end
    end

    @(negedge clk);
    check_outputs();
    $display("tb_gl_dfe: ApBuild %0d, %0d taps, seed %0d, %0d cycles, %0d checks, %0d failures",
             ApBuild, Taps, Seed, Cycles, checks, failures);
    $display("tb_gl_dfe: %0d vectors, %0d fed back, %0d clamped, %0d updates, %0d held by a flag",
             vectors, fed_back, clamps, updates, held_flagged);
    $display("tb_gl_dfe: %0d saturating updates, %0d events, %0d gain blocks, %0d preset inits",
             tap_sats, sat_events, gain_blocks, preset_inits);
    $display("tb_gl_dfe: %0d bus reads, %0d missed words, %0d flushes", bus_reads, bus_misses,
             flushes);
    if (failures != 0) begin
      $fatal(1, "tb_gl_dfe: %0d failures", failures);
    end
    if (checks == 0 || vectors == 0 || fed_back == 0 || clamps == 0 || updates == 0
        || held_flagged == 0 || tap_sats == 0 || sat_events == 0 || gain_blocks == 0
        || preset_inits == 0 || bus_reads == 0 || bus_misses == 0 || flushes == 0) begin
      $fatal(1, "tb_gl_dfe: a checked path was not exercised");
    end
    $display("PASS gl-unit dk_dfe");
    $finish;
  end

endmodule
