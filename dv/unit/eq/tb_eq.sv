// ============================================================================
// tb_eq.sv : FFE and DFE training paths against bench references
// ============================================================================

module tb_eq;
  import dk_pkg::*;
  import dk_tb_pkg::*;

  parameter bit          ApBuild = 1'b0;
  parameter int unsigned Period  = 1;
  parameter int unsigned Seed    = 1;
  parameter int unsigned Cycles  = 200000;

  localparam int unsigned Lanes   = lanes_of(ApBuild);
  localparam int unsigned Wf      = ffe_window_of(Lanes);
  localparam int unsigned ErrLag  = RxLatency - CancLatency;
  localparam int unsigned UpdLag  = 7;   // error at c+20, write at the end of c+27
  localparam int unsigned PcLag   = 3;   // ffe_pc read in c+23
  localparam int unsigned StepLag = 6;   // step shift driven in c+26
  localparam logic [1:0]  Pair    = 2'd1;

  // gain blocks and the run without flush or mode change that completes them
  localparam int unsigned GainBlock    = 16384;
  localparam int unsigned GainShift    = 14;
  localparam int unsigned GainRunStart = 20000;
  localparam int unsigned GainRunHigh  = 70000;
  localparam int unsigned GainRunLow   = 120000;
  localparam int unsigned GainRunEnd   = 170000;

  localparam logic [CbusAddrWidth-1:0] PairBase  = CbusAddrWidth'(Pair) * CbusPairStride;
  localparam logic [CbusAddrWidth-1:0] FfeTap    = PairBase + 13'h1c0;
  localparam logic [CbusAddrWidth-1:0] FfePreset = PairBase + 13'h1e0;
  localparam logic [CbusAddrWidth-1:0] DfeTap    = PairBase + 13'h300;
  localparam logic [CbusAddrWidth-1:0] DfePreset = PairBase + 13'h340;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Units
  // ==========================================================================

  ctrl_t                             ctrl;
  cfg_t                              cfg;
  adapt_t                            adapt;
  train_ctl_t                        train;
  cbus_req_t                         req;
  cbus_rsp_t                         ffe_rsp;
  cbus_rsp_t                         dfe_rsp;

  logic                              canc_valid;
  mode_e                             canc_mode;
  logic [Lanes-1:0][CancWidth-1:0]   canc_data;
  logic                              err_valid;
  mode_e                             err_mode;
  flags_t                            err_flags;
  logic [Lanes-1:0][ErrWidth-1:0]    err;
  logic                              main_tap;

  dk_ffe #(
    .ApBuild (ApBuild)
  ) u_ffe (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .ctrl_i       (ctrl),
    .cfg_i        (cfg),
    .adapt_i      (adapt),
    .train_i      (train),
    .pair_i       (Pair),
    .canc_valid_i (canc_valid),
    .canc_mode_i  (canc_mode),
    .canc_flags_i ('0),
    .canc_data_i  (canc_data),
    .ffe_valid_o  (),
    .ffe_mode_o   (),
    .ffe_flags_o  (),
    .ffe_soft_o   (),
    .ffe_unfold_o (),
    .err_valid_i  (err_valid),
    .err_mode_i   (err_mode),
    .err_flags_i  (err_flags),
    .err_i        (err),
    .adj_o        (),
    .sat_evt_o    (),
    .main_tap_o   (main_tap),
    .cbus_req_i   (req),
    .cbus_rsp_o   (ffe_rsp)
  );

  logic                                 dfe_in_valid;
  mode_e                                dfe_in_mode;
  flags_t                               dfe_in_flags;
  logic [Lanes-1:0][SoftWidth-1:0]      dfe_in_soft;
  logic [Lanes-1:0][UnfoldWidth-1:0]    dfe_in_unfold;
  logic                                 sum_valid;
  mode_e                                sum_mode;
  flags_t                               sum_flags;
  logic [Lanes-1:0][SoftWidth-1:0]      sum_soft;
  logic [Lanes-1:0][UnfoldWidth-1:0]    sum_unfold;
  logic [DfeTaps:1][DfeFiltWidth-1:0]   dfe_filt;
  logic [GuardGainWidth-1:0]            gain;
  logic [DfeFiltWidth-1:0]              b1_preset;

  dk_dfe #(
    .ApBuild (ApBuild)
  ) u_dfe (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .ctrl_i       (ctrl),
    .pair_i       (Pair),
    .adapt_i      (adapt),
    .train_i      (train),
    .ffe_valid_i  (dfe_in_valid),
    .ffe_mode_i   (dfe_in_mode),
    .ffe_flags_i  (dfe_in_flags),
    .ffe_soft_i   (dfe_in_soft),
    .ffe_unfold_i (dfe_in_unfold),
    .sum_valid_o  (sum_valid),
    .sum_mode_o   (sum_mode),
    .sum_flags_o  (sum_flags),
    .sum_soft_o   (sum_soft),
    .sum_unfold_o (sum_unfold),
    .filt_o       (dfe_filt),
    .sat_evt_o    (),
    .gain_o       (gain),
    .b1_preset_o  (b1_preset),
    .cbus_req_i   (req),
    .cbus_rsp_o   (dfe_rsp)
  );

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================

  typedef longint taps_t [FfeTaps];

  // Q^T Q: two passes on the next tap, two on the previous one
  function automatic taps_t precondition(input taps_t g);
    taps_t v;
    taps_t n;
    v = g;
    for (int pass = 0; pass < 4; pass++) begin
      for (int k = 0; k < FfeTaps; k++) begin
        int     j;
        longint other;
        j     = (pass < 2) ? k + 1 : k - 1;
        other = ((j < 0) || (j >= FfeTaps)) ? 0 : v[j];
        n[k]  = v[k] - other + (other >>> 2);
      end
      v = n;
    end
    return v;
  endfunction

  // ==========================================================================
  // FFE reference
  // ==========================================================================

  typedef struct {
    taps_t  g;
    bit     train;
    bit     data;
    bit     flagged;
    bit     precond;
    int     shift;
    int     age;
  } pending_t;

  longint   coef_m [FfeTaps];
  longint   preset_m [FfeTaps];
  longint   coef_hist [3][FfeTaps];
  longint   csym [$];
  bit       eflags [$];
  int       err_count;
  pending_t pend [$];
  int       canc_line [ErrLag];   // vectors in flight to the error port, -1 for none

  // bus bookkeeping: a write lands at the end of the cycle after its request
  bit       bus_req_q;
  bit       bus_write_q;
  logic [CbusAddrWidth-1:0] bus_addr_q;
  logic [31:0] bus_wdata_q;
  bit       read_pending;
  bit       read_hit;
  longint   read_value;
  bit       read_check;

  int unsigned failures;
  int unsigned ffe_checks;
  int unsigned ffe_updates;
  int unsigned ffe_precond_updates;
  int unsigned ffe_preset_inits;
  int unsigned ffe_collisions;
  int unsigned main_checks;
  int unsigned main_off;
  int unsigned bus_reads;

  function automatic bit ffe_word(input logic [CbusAddrWidth-1:0] addr, output bit is_preset,
                                  output int tap);
    is_preset = 1'b0;
    tap       = 0;
    if ((addr >= FfeTap) && (addr < FfeTap + FfeTaps)) begin
      tap = int'(addr - FfeTap);
      return 1'b1;
    end
    if ((addr >= FfePreset) && (addr < FfePreset + FfeTaps)) begin
      is_preset = 1'b1;
      tap       = int'(addr - FfePreset);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dfe_word(input logic [CbusAddrWidth-1:0] addr, output bit is_preset,
                                  output int tap);
    is_preset = 1'b0;
    tap       = 0;
    if ((addr > DfeTap) && (addr <= DfeTap + DfeTaps)) begin
      tap = int'(addr - DfeTap);
      return 1'b1;
    end
    if ((addr > DfePreset) && (addr <= DfePreset + DfeTaps)) begin
      is_preset = 1'b1;
      tap       = int'(addr - DfePreset);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // DFE reference
  // ==========================================================================

  longint dfe_preset_m [1:DfeTaps];
  longint block_sum;
  int     block_count;
  longint gain_m;
  bit     gain_pending;
  longint gain_term;
  bit     gain_train;
  bit     gain_clean;
  longint b1_m;
  bit     dfe_init_check;
  longint dfe_init_expect [1:DfeTaps];

  int unsigned gain_blocks;
  int unsigned gain_clamps_high;
  int unsigned gain_clamps_low;
  int unsigned gain_restarts;
  int unsigned gain_checks;
  int unsigned dfe_preset_inits;
  int unsigned b1_stale;

  task automatic fail(input string what);
    failures++;
    if (failures <= 20) begin
      $display("tb_eq: ERROR at %0t: %s", $time, what);
    end
  endtask

  // ==========================================================================
  // Reference state, advanced at every rising edge
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < FfeTaps; k++) begin
        coef_m[k]   = 0;
        preset_m[k] = 0;
        for (int h = 0; h < 3; h++) coef_hist[h][k] = 0;
      end
      for (int k = 1; k <= DfeTaps; k++) dfe_preset_m[k] = 0;
      csym.delete();
      eflags.delete();
      pend.delete();
      err_count    = 0;
      bus_req_q    = 1'b0;
      read_pending = 1'b0;
      block_sum    = 0;
      block_count  = 0;
      gain_m       = 0;
      gain_pending = 1'b0;
      b1_m         = 0;
      dfe_init_check = 1'b0;
    end else begin
      automatic bit     land_ffe = 1'b0;
      automatic bit     land_ffe_preset = 1'b0;
      automatic int     land_tap = 0;
      automatic bit     land_dfe = 1'b0;
      automatic bit     land_dfe_preset = 1'b0;
      automatic int     land_dfe_tap = 0;
      automatic longint next_coef [FfeTaps];
      automatic bit     is_preset;
      automatic int     tap;

      // ---- FFE regressor and error streams
      if (ctrl.flush) begin
        csym.delete();
        eflags.delete();
        err_count = 0;
        pend.delete();
      end else begin
        if (canc_valid) begin
          for (int l = 0; l < Lanes; l++) csym.push_back(sext(longint'(canc_data[l]), CancWidth));
        end
        if (err_valid) begin
          automatic pending_t p;
          automatic bit       window = 1'b0;
          eflags.push_back(err_flags != '0);
          for (int i = 0; i <= Wf; i++) begin
            if ((err_count - i >= 0) && eflags[err_count - i]) window = 1'b1;
          end
          for (int k = 0; k < FfeTaps; k++) begin
            p.g[k] = 0;
            for (int l = 0; l < Lanes; l++) begin
              automatic int n = Lanes * err_count + l - k;
              if (n >= 0) p.g[k] += sext(longint'(err[l]), ErrWidth) * csym[n];
            end
          end
          p.train   = err_mode == ModeTrain;
          p.data    = err_mode == ModeData;
          p.flagged = window;
          p.precond = 1'b0;
          p.shift   = 0;
          p.age     = 0;
          pend.push_back(p);
          err_count++;
        end
      end

      // ---- bus write landing at the end of this cycle, read sampled in it
      if (bus_req_q && bus_write_q) begin
        if (ffe_word(bus_addr_q, is_preset, tap)) begin
          land_ffe        = !is_preset;
          land_ffe_preset = is_preset;
          land_tap        = tap;
        end
        if (dfe_word(bus_addr_q, is_preset, tap)) begin
          land_dfe        = !is_preset;
          land_dfe_preset = is_preset;
          land_dfe_tap    = tap;
        end
      end
      read_pending = bus_req_q && !bus_write_q;
      read_hit     = 1'b0;
      read_value   = 0;
      read_check   = 1'b0;
      if (bus_req_q && !bus_write_q) begin
        if (ffe_word(bus_addr_q, is_preset, tap)) begin
          read_hit   = 1'b1;
          read_check = 1'b1;
          read_value = is_preset ? preset_m[tap] : coef_m[tap];
        end
        // the DFE taps themselves are not modelled, only their presence
        if (dfe_word(bus_addr_q, is_preset, tap)) begin
          read_hit   = 1'b1;
          read_check = is_preset;
          read_value = is_preset ? dfe_preset_m[tap] : 0;
        end
      end

      // ---- FFE taps: bus over initialization over update
      for (int k = 0; k < FfeTaps; k++) next_coef[k] = coef_m[k];
      for (int i = 0; i < pend.size(); i++) begin
        pend[i].age++;
        if (pend[i].age == PcLag + 1) pend[i].precond = train.ffe_pc && pend[i].train;
        if (pend[i].age == StepLag + 1) pend[i].shift = int'(adapt.ffe_shift);
      end
      // a record made at the end of cycle t has age j + 1 at the end of t + j
      if ((pend.size() > 0) && (pend[0].age == UpdLag + 1)) begin
        automatic pending_t p = pend.pop_front();
        if (adapt.ffe_en && (p.train || p.data) && !p.flagged) begin
          automatic taps_t  v;
          automatic longint u [FfeTaps];
          v = p.precond ? precondition(p.g) : p.g;
          for (int k = 0; k < FfeTaps; k++) u[k] = rnd(v[k], p.shift);
          if (p.data) begin
            u[FfeCursor-1] = (u[FfeCursor-1] + u[FfeCursor+1]) >>> 1;
            u[FfeCursor+1] = u[FfeCursor-1];
          end
          for (int k = 0; k < FfeTaps; k++) next_coef[k] = sat(coef_m[k] - u[k], FfeCoefWidth);
          ffe_updates++;
          if (p.precond) ffe_precond_updates++;
        end
      end
      if (adapt.ffe_init) begin
        for (int k = 0; k < FfeTaps; k++) begin
          next_coef[k] = train.preset ? preset_m[k]
                       : (k == FfeCursor) ? sext(longint'(cfg.ffe_init), 20) * 256 : 0;
        end
        if (train.preset) ffe_preset_inits++;
        if (land_ffe || land_ffe_preset) ffe_collisions++;
      end
      if (land_ffe) next_coef[land_tap] = sext(longint'(bus_wdata_q), FfeCoefWidth);
      if (land_ffe_preset) preset_m[land_tap] = sext(longint'(bus_wdata_q), FfeCoefWidth);
      for (int k = 0; k < FfeTaps; k++) begin
        coef_hist[2][k] = coef_hist[1][k];
        coef_hist[1][k] = coef_hist[0][k];
        coef_hist[0][k] = coef_m[k];
        coef_m[k]       = next_coef[k];
      end

      // ---- DFE initialization result, checked in the next cycle
      dfe_init_check = adapt.dfe_init;
      for (int k = 1; k <= DfeTaps; k++) begin
        dfe_init_expect[k] = train.preset ? dfe_preset_m[k] >>> 8 : 0;
      end
      if (adapt.dfe_init && train.preset) dfe_preset_inits++;
      if (land_dfe) dfe_init_expect[land_dfe_tap] = sext(longint'(bus_wdata_q), DfeCoefWidth) >>> 8;

      // ---- DFE presets and b1, latched at a preset start before the write lands
      if (adapt.dfe_init && train.preset) b1_m = dfe_preset_m[1] >>> 8;
      if ((dfe_preset_m[1] >>> 8) != b1_m) b1_stale++;
      if (land_dfe_preset) dfe_preset_m[land_dfe_tap] = sext(longint'(bus_wdata_q), DfeCoefWidth);

      // ---- gain blocks: the vector seen at c+17 counts at the end of c+18
      if (ctrl.flush) begin
        block_sum    = 0;
        block_count  = 0;
        gain_m       = 0;
        gain_pending = 1'b0;
      end else begin
        if (gain_pending) begin
          if (!gain_train) begin
            if (block_count != 0 || gain_m != 0) gain_restarts++;
            block_sum   = 0;
            block_count = 0;
            gain_m      = 0;
          end else if (gain_clean) begin
            block_sum   += gain_term;
            block_count += Lanes;
            if (block_count == GainBlock) begin
              gain_m      = sat(block_sum >>> GainShift, GuardGainWidth);
              if ((block_sum >>> GainShift) > gain_m) gain_clamps_high++;
              if ((block_sum >>> GainShift) < gain_m) gain_clamps_low++;
              block_sum   = 0;
              block_count = 0;
              gain_blocks++;
            end
          end
        end
        gain_pending = sum_valid;
        gain_term    = 0;
        for (int l = 0; l < Lanes; l++) begin
          automatic longint yu = sext(longint'(sum_unfold[l]), UnfoldWidth);
          gain_term += sum_soft[l][SoftWidth-1] ? -yu : yu;
        end
        gain_train = sum_mode == ModeTrain;
        gain_clean = sum_flags == '0;
      end

      bus_req_q   = req.valid;
      bus_write_q = req.write;
      bus_addr_q  = req.addr;
      bus_wdata_q = req.wdata;
    end
  end

  // ==========================================================================
  // Checks, half a cycle after each edge
  // ==========================================================================

  int unsigned cycles_out;

  always @(negedge clk) begin
    if (!rst_n) begin
      cycles_out = 0;
    end else begin
      cycles_out++;

      for (int k = 0; k < FfeTaps; k++) begin
        if (sext(longint'(u_ffe.u_coef.coef_q[k]), FfeCoefWidth) != coef_m[k]) begin
          fail($sformatf("FFE tap %0d is %0d, expected %0d", k,
                         sext(longint'(u_ffe.u_coef.coef_q[k]), FfeCoefWidth), coef_m[k]));
        end
      end
      ffe_checks++;

      // taps of two cycles before, ties to the cursor
      if (cycles_out > 2) begin
        automatic bit     expect_main = 1'b1;
        automatic longint cursor = coef_hist[1][FfeCursor] >>> 8;
        cursor = (cursor < 0) ? -cursor : cursor;
        for (int k = 0; k < FfeTaps; k++) begin
          automatic longint mag = coef_hist[1][k] >>> 8;
          mag = (mag < 0) ? -mag : mag;
          if ((k != FfeCursor) && (mag > cursor)) expect_main = 1'b0;
        end
        if (main_tap != expect_main) fail($sformatf("main_tap_o %0d, expected %0d", main_tap,
                                                    expect_main));
        main_checks++;
        if (!expect_main) main_off++;
      end

      // the word sampled in the cycle after the request returns in the next one
      if (read_pending) begin
        automatic cbus_rsp_t rsp = ffe_rsp | dfe_rsp;
        if (rsp.hit != read_hit) fail($sformatf("bus read hit %0d, expected %0d", rsp.hit,
                                                   read_hit));
        if (ffe_rsp.hit && dfe_rsp.hit) fail("both units answer one read");
        if (read_check && (sext(longint'(rsp.rdata), 32) != read_value)) begin
          fail($sformatf("bus read data %0h, expected %0h", rsp.rdata, read_value));
        end
        bus_reads++;
      end

      if (sext(longint'(gain), GuardGainWidth) != gain_m) begin
        fail($sformatf("gain_o %0d, expected %0d", sext(longint'(gain), GuardGainWidth), gain_m));
      end
      gain_checks++;
      if (sext(longint'(b1_preset), DfeFiltWidth) != b1_m) begin
        fail($sformatf("b1_preset_o %0d, expected %0d", sext(longint'(b1_preset), DfeFiltWidth),
                       b1_m));
      end
      if (dfe_init_check) begin
        for (int k = 1; k <= DfeTaps; k++) begin
          if (sext(longint'(dfe_filt[k]), DfeFiltWidth) != dfe_init_expect[k]) begin
            fail($sformatf("DFE tap %0d after the initialization is %0d, expected %0d", k,
                           sext(longint'(dfe_filt[k]), DfeFiltWidth), dfe_init_expect[k]));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic logic gain_run(input int unsigned cycle);
    return (cycle >= GainRunStart) && (cycle < GainRunEnd);
  endfunction

  function automatic logic [CbusAddrWidth-1:0] pick_addr();
    case ($urandom % 8)
      0, 1: return FfeTap + CbusAddrWidth'($urandom % FfeTaps);
      2, 3: return FfePreset + CbusAddrWidth'($urandom % FfeTaps);
      4:    return DfeTap + 1 + CbusAddrWidth'($urandom % DfeTaps);
      5:    return DfePreset + 1 + CbusAddrWidth'($urandom % DfeTaps);
      6:    return chance(500) ? DfePreset + CbusAddrWidth'($urandom % 2) * (DfeTaps + 1)
                               : FfePreset + FfeTaps + CbusAddrWidth'($urandom % 8);
      default: return (CbusAddrWidth'((Pair + 1) % NumPairs) * CbusPairStride)
                      + (chance(500) ? 13'h1e0 : 13'h341);
    endcase
  endfunction

  // taps near the cursor in size, so the main tap moves between them
  function automatic logic [31:0] tap_value();
    logic signed [27:0] value;
    value = 28'($signed($urandom % 32'h0100_0000) - 32'sh0080_0000);
    if (chance(300)) value = value <<< 3;
    return 32'($signed(value));
  endfunction

  int unsigned strobe_count;
  int unsigned mode_hold;
  int unsigned init_delay;
  mode_e       run_mode;
  mode_e       dfe_run_mode;
  logic        canc_hist [ErrLag];

  initial begin
    void'($urandom(Seed));
    failures = 0;
    ffe_checks = 0;
    ffe_updates = 0;
    ffe_precond_updates = 0;
    ffe_preset_inits = 0;
    ffe_collisions = 0;
    main_checks = 0;
    main_off = 0;
    bus_reads = 0;
    gain_blocks = 0;
    gain_clamps_high = 0;
    gain_clamps_low = 0;
    gain_restarts = 0;
    gain_checks = 0;
    dfe_preset_inits = 0;
    b1_stale = 0;
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.mode = ModeTrain;
    cfg = '0;
    cfg.ffe_init = 20'h1_0000;
    adapt = '0;
    train = '0;
    req = '0;
    canc_valid = 1'b0;
    canc_mode = ModeTrain;
    canc_data = '0;
    err_valid = 1'b0;
    err_mode = ModeTrain;
    err_flags = '0;
    err = '0;
    dfe_in_valid = 1'b0;
    dfe_in_mode = ModeTrain;
    dfe_in_flags = '0;
    dfe_in_soft = '0;
    dfe_in_unfold = '0;
    strobe_count = 0;
    mode_hold = 0;
    init_delay = 0;
    run_mode = ModeTrain;
    dfe_run_mode = ModeTrain;
    canc_hist = '{default: 1'b0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // ---- flush and strobe
      ctrl.flush  = chance(1) && (cycle > 100) && !gain_run(cycle);
      ctrl.strobe = !ctrl.flush && ((strobe_count % Period) == 0);
      strobe_count = ctrl.flush ? 0 : strobe_count + 1;

      // ---- FFE streams: every error meets the vector that entered 12 cycles before
      err_valid = canc_hist[ErrLag-1] && !ctrl.flush;
      for (int i = ErrLag - 1; i > 0; i--) canc_hist[i] = ctrl.flush ? 1'b0 : canc_hist[i-1];
      canc_valid   = ctrl.strobe;
      canc_hist[0] = canc_valid;
      for (int l = 0; l < Lanes; l++) begin
        canc_data[l] = CancWidth'($signed($urandom % 40001) - 20000);
        if (chance(20)) canc_data[l] = CancWidth'($urandom);
      end
      if (mode_hold == 0) begin
        mode_hold = 200 + ($urandom % 3000);
        run_mode  = chance(600) ? ModeTrain : chance(700) ? ModeData : ModeQuiet;
      end else begin
        mode_hold--;
      end
      err_mode  = run_mode;
      err_flags = chance(3) ? flags_t'(2'b01) : '0;
      for (int l = 0; l < Lanes; l++) begin
        err[l] = ErrWidth'($signed($urandom % 801) - 400);
        if (chance(10)) err[l] = ErrWidth'($urandom);
      end

      // ---- controls
      adapt.ffe_en    = !chance(30);
      adapt.ffe_shift = chance(900) ? AdaptStepWidth'(10 + $urandom % 12) : AdaptStepWidth'($urandom);
      adapt.ffe_init  = chance(2);
      adapt.dfe_en    = chance(950) ? adapt.dfe_en : !adapt.dfe_en;
      // the bypass keeps the inverted decisions of the late run
      if ((cycle >= GainRunLow) && (cycle < GainRunEnd)) adapt.dfe_en = 1'b0;
      adapt.dfe_upd   = !chance(100);
      adapt.dfe_shift = AdaptStepWidth'(6 + $urandom % 8);
      adapt.dfe_init  = chance(2);
      train.preset    = chance(600);
      if (chance(3)) train.ffe_pc = !train.ffe_pc;
      if (chance(5)) cfg.ffe_init = 20'($urandom);

      // ---- bus: an access every few cycles, sometimes aimed at an initialization
      req = '0;
      if (init_delay != 0) begin
        init_delay--;
        if (init_delay == 0) begin
          adapt.ffe_init = 1'b1;
          adapt.dfe_init = 1'b1;
        end
      end
      if (chance(150)) begin
        req.valid = 1'b1;
        req.write = chance(650);
        req.addr  = pick_addr();
        req.wdata = tap_value();
        if (req.write && chance(100) && (init_delay == 0)) init_delay = 1;
      end

      // ---- DFE stream
      if (gain_run(cycle)) begin
        dfe_run_mode = ModeTrain;
      end else if (($urandom % 4000) == 0) begin
        dfe_run_mode = chance(850) ? ModeTrain : mode_e'($urandom % 4);
      end
      dfe_in_valid  = ctrl.strobe;
      dfe_in_mode   = dfe_run_mode;
      dfe_in_flags  = chance(4) ? flags_t'(2'b10) : '0;
      // large levels late in the run drive the block mean past both clamps,
      // the last part with decisions of the wrong sign
      for (int l = 0; l < Lanes; l++) begin
        automatic int     level = chance(500) ? 1152 : -1152;
        automatic longint yu;
        if ((cycle >= GainRunHigh) && (cycle < GainRunEnd)) level *= 100;
        dfe_in_unfold[l] = UnfoldWidth'(level + $signed($urandom % 401) - 200);
        if (chance(5)) dfe_in_unfold[l] = UnfoldWidth'($urandom);
        yu = sext(longint'(dfe_in_unfold[l]), UnfoldWidth);
        if ((cycle >= GainRunLow) && (cycle < GainRunEnd)) yu = -yu;
        dfe_in_soft[l] = SoftWidth'(sat(yu, SoftWidth));
      end
    end

    @(negedge clk);
    $display("tb_eq: ApBuild %0d, period %0d, seed %0d, %0d cycles, %0d failures", ApBuild,
             Period, Seed, Cycles, failures);
    $display("tb_eq: FFE %0d tap checks, %0d updates, %0d preconditioned, %0d preset inits, %0d init collisions",
             ffe_checks, ffe_updates, ffe_precond_updates, ffe_preset_inits, ffe_collisions);
    $display("tb_eq: main tap %0d checks, %0d off the cursor; %0d bus reads",
             main_checks, main_off, bus_reads);
    $display("tb_eq: gain %0d checks, %0d blocks, %0d clamped high, %0d clamped low, %0d restarts",
             gain_checks, gain_blocks, gain_clamps_high, gain_clamps_low, gain_restarts);
    $display("tb_eq: %0d DFE preset inits, %0d cycles with b1 preset held against a newer preset",
             dfe_preset_inits, b1_stale);
    if (failures != 0) begin
      $fatal(1, "tb_eq: %0d failures", failures);
    end
    if (ffe_precond_updates == 0 || ffe_preset_inits == 0 || ffe_collisions == 0 || main_off == 0
        || gain_blocks == 0 || gain_clamps_high == 0 || gain_clamps_low == 0 || gain_restarts == 0
        || dfe_preset_inits == 0 || b1_stale == 0 || bus_reads == 0) begin
      $fatal(1, "tb_eq: a checked path was not exercised");
    end
    $finish;
  end

endmodule
