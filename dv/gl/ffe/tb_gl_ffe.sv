// ============================================================================
// tb_gl_ffe.sv : dk_ffe ports against a bench reference
// ============================================================================

module tb_gl_ffe;
  import dk_pkg::*;
  import dk_tb_pkg::*;

  parameter bit          ApBuild = 1'b0;
  parameter int unsigned Taps    = FfeTaps;
  parameter int unsigned Seed    = 1;
  parameter int unsigned Cycles  = 20000;

  localparam int unsigned Lanes   = lanes_of(ApBuild);
  localparam int unsigned Wf      = ffe_window_of(Lanes);
  localparam int unsigned Ka      = ffe_window_of(Lanes);
  localparam int unsigned ErrLag  = RxLatency - CancLatency;
  localparam int unsigned OutLag  = FfeLatency - CancLatency - 1;
  localparam int unsigned EvtLag  = RxLatency - CancLatency - 1;
  localparam int unsigned AdjLag  = 3;   // error at c+20, adjoint error out in c+24
  localparam int unsigned UpdLag  = 7;   // error at c+20, write at the end of c+27
  localparam int unsigned PcLag   = 3;   // ffe_pc read in c+23
  localparam int unsigned StepLag = 6;   // step shift driven in c+26
  localparam logic [1:0]  Pair    = 2'd2;

  localparam logic [CbusAddrWidth-1:0] PairBase  = CbusAddrWidth'(Pair) * CbusPairStride;
  localparam logic [CbusAddrWidth-1:0] FfeTap    = PairBase + 13'h1c0;
  localparam logic [CbusAddrWidth-1:0] FfePreset = PairBase + 13'h1e0;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Unit
  // ==========================================================================

  ctrl_t                             ctrl;
  cfg_t                              cfg;
  adapt_t                            adapt;
  train_ctl_t                        train;
  cbus_req_t                         req;
  cbus_rsp_t                         rsp;

  logic                              canc_valid;
  mode_e                             canc_mode;
  flags_t                            canc_flags;
  logic [Lanes-1:0][CancWidth-1:0]   canc_data;
  logic                              ffe_valid;
  mode_e                             ffe_mode;
  flags_t                            ffe_flags;
  logic [Lanes-1:0][SoftWidth-1:0]   ffe_soft;
  logic [Lanes-1:0][UnfoldWidth-1:0] ffe_unfold;
  logic                              err_valid;
  mode_e                             err_mode;
  flags_t                            err_flags;
  logic [Lanes-1:0][ErrWidth-1:0]    err;
  adj_err_t                          adj;
  logic                              sat_evt;
  logic                              main_tap;

  dk_ffe #(
    .ApBuild (ApBuild),
    .Taps    (Taps)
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
    .canc_flags_i (canc_flags),
    .canc_data_i  (canc_data),
    .ffe_valid_o  (ffe_valid),
    .ffe_mode_o   (ffe_mode),
    .ffe_flags_o  (ffe_flags),
    .ffe_soft_o   (ffe_soft),
    .ffe_unfold_o (ffe_unfold),
    .err_valid_i  (err_valid),
    .err_mode_i   (err_mode),
    .err_flags_i  (err_flags),
    .err_i        (err),
    .adj_o        (adj),
    .sat_evt_o    (sat_evt),
    .main_tap_o   (main_tap),
    .cbus_req_i   (req),
    .cbus_rsp_o   (rsp)
  );

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================

  typedef longint taps_t [Taps];

  // Q^T Q truncated to the taps: two passes on the next tap, two on the previous one
  function automatic taps_t precondition(input taps_t g);
    taps_t v;
    taps_t n;
    v = g;
    for (int pass = 0; pass < 4; pass++) begin
      for (int k = 0; k < Taps; k++) begin
        int     j;
        longint other;
        j     = (pass < 2) ? k + 1 : k - 1;
        other = ((j < 0) || (j >= Taps)) ? 0 : v[j];
        n[k]  = v[k] - other + (other >>> 2);
      end
      v = n;
    end
    return v;
  endfunction

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef struct {
    taps_t g;
    bit    train;
    bit    data;
    bit    flagged;
    bit    precond;
    int    shift;
    int    age;
  } pending_t;

  typedef struct {
    longint due;
    mode_e  mode;
    flags_t flags;
    longint folded [Lanes];
    longint unfold [Lanes];
  } out_t;

  typedef struct {
    longint due;
    bit     flag;
    longint value [Lanes];
  } adj_t;

  longint   edge_count;
  longint   coef_m [Taps];
  longint   preset_m [Taps];
  longint   coef_hist [3][Taps];
  longint   csym [$];
  longint   esym [$];
  bit       eflags [$];
  bit       eadapt [$];
  int       err_count;
  pending_t pend [$];
  out_t     outs [$];
  adj_t     adjs [$];
  longint   events [$];

  bit       bus_req_q;
  bit       bus_write_q;
  logic [CbusAddrWidth-1:0] bus_addr_q;
  logic [31:0] bus_wdata_q;
  bit       read_pending;
  bit       read_hit;
  longint   read_value;

  int unsigned failures;
  int unsigned out_checks;
  int unsigned out_folded;
  int unsigned adj_checks;
  int unsigned updates;
  int unsigned precond_updates;
  int unsigned sat_updates;
  int unsigned preset_inits;
  int unsigned main_checks;
  int unsigned main_off;
  int unsigned bus_reads;
  int unsigned evt_checks;
  int unsigned evt_seen;

  task automatic fail(input string what);
    failures++;
    if (failures <= 20) begin
      $display("tb_gl_ffe: ERROR at %0t: %s", $time, what);
    end
  endtask

  function automatic bit ffe_word(input logic [CbusAddrWidth-1:0] addr, output bit is_preset,
                                  output int tap);
    is_preset = 1'b0;
    tap       = 0;
    if ((addr >= FfeTap) && (addr < FfeTap + Taps)) begin
      tap = int'(addr - FfeTap);
      return 1'b1;
    end
    if ((addr >= FfePreset) && (addr < FfePreset + Taps)) begin
      is_preset = 1'b1;
      tap       = int'(addr - FfePreset);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // one sat_ffe bit per edge, the edges kept in order
  function automatic void add_event(input longint due);
    int at;
    for (int i = 0; i < events.size(); i++) begin
      if (events[i] == due) return;
    end
    at = events.size();
    while ((at > 0) && (events[at-1] > due)) at--;
    events.insert(at, due);
  endfunction

  // ==========================================================================
  // Reference, advanced at every rising edge
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_count = 0;
      for (int k = 0; k < Taps; k++) begin
        coef_m[k]   = 0;
        preset_m[k] = 0;
        for (int h = 0; h < 3; h++) coef_hist[h][k] = 0;
      end
      csym.delete();
      esym.delete();
      eflags.delete();
      eadapt.delete();
      pend.delete();
      outs.delete();
      adjs.delete();
      events.delete();
      err_count    = 0;
      bus_req_q    = 1'b0;
      read_pending = 1'b0;
    end else begin
      automatic bit     land_ffe = 1'b0;
      automatic bit     land_preset = 1'b0;
      automatic int     land_tap = 0;
      automatic longint next_coef [Taps];
      automatic bit     is_preset;
      automatic int     tap;
      automatic bit     adj_due = 1'b0;
      automatic bit     adj_flag = 1'b0;
      automatic bit     out_due = 1'b0;

      edge_count++;

      // ---- streams, every vector in flight dropped by a flush
      if (ctrl.flush) begin
        csym.delete();
        esym.delete();
        eflags.delete();
        eadapt.delete();
        err_count = 0;
        pend.delete();
        outs.delete();
        adjs.delete();
        while ((events.size() > 0) && (events[events.size()-1] >= edge_count)) begin
          void'(events.pop_back());
        end
      end else begin
        if (canc_valid) begin
          for (int l = 0; l < Lanes; l++) csym.push_back(sext(longint'(canc_data[l]), CancWidth));
          out_due = 1'b1;
        end
        if (err_valid) begin
          automatic pending_t p;
          automatic bit       window = 1'b0;
          eflags.push_back(err_flags != '0);
          eadapt.push_back((err_mode == ModeTrain) || (err_mode == ModeData));
          for (int l = 0; l < Lanes; l++) esym.push_back(sext(longint'(err[l]), ErrWidth));
          for (int i = 0; i <= Wf; i++) begin
            if ((err_count - i >= 0) && eflags[err_count - i]) window = 1'b1;
          end
          for (int k = 0; k < Taps; k++) begin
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
          adj_due  = (err_count >= Ka) && eadapt[err_count - Ka];
          adj_flag = window;
          err_count++;
        end
      end

      // ---- bus write landing at the end of this cycle, read sampled in it
      if (bus_req_q && bus_write_q && ffe_word(bus_addr_q, is_preset, tap)) begin
        land_ffe    = !is_preset;
        land_preset = is_preset;
        land_tap    = tap;
      end
      read_pending = bus_req_q && !bus_write_q;
      read_hit     = 1'b0;
      read_value   = 0;
      if (read_pending && ffe_word(bus_addr_q, is_preset, tap)) begin
        read_hit   = 1'b1;
        read_value = is_preset ? preset_m[tap] : coef_m[tap];
      end

      // ---- taps: bus over initialization over update
      for (int k = 0; k < Taps; k++) next_coef[k] = coef_m[k];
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
          automatic longint u [Taps];
          automatic bit     clamped = 1'b0;
          v = p.precond ? precondition(p.g) : p.g;
          for (int k = 0; k < Taps; k++) u[k] = rnd(v[k], p.shift);
          if (p.data) begin
            u[FfeCursor-1] = (u[FfeCursor-1] + u[FfeCursor+1]) >>> 1;
            u[FfeCursor+1] = u[FfeCursor-1];
          end
          for (int k = 0; k < Taps; k++) begin
            next_coef[k] = sat(coef_m[k] - u[k], FfeCoefWidth);
            if (next_coef[k] != coef_m[k] - u[k]) clamped = 1'b1;
          end
          updates++;
          if (p.precond) precond_updates++;
          if (clamped) begin
            sat_updates++;
            add_event(edge_count);
          end
        end
      end
      if (adapt.ffe_init) begin
        for (int k = 0; k < Taps; k++) begin
          next_coef[k] = train.preset ? preset_m[k]
                       : (k == FfeCursor) ? sext(longint'(cfg.ffe_init), 20) * 256 : 0;
        end
        if (train.preset) preset_inits++;
      end
      if (land_ffe) next_coef[land_tap] = sext(longint'(bus_wdata_q), FfeCoefWidth);
      if (land_preset) preset_m[land_tap] = sext(longint'(bus_wdata_q), FfeCoefWidth);
      for (int k = 0; k < Taps; k++) begin
        coef_hist[2][k] = coef_hist[1][k];
        coef_hist[1][k] = coef_hist[0][k];
        coef_hist[0][k] = coef_m[k];
        coef_m[k]       = next_coef[k];
      end

      // ---- filter output of the vector of this edge, taps read in the next cycle
      if (out_due) begin
        automatic out_t o;
        automatic bit   clamp = 1'b0;
        o.due  = edge_count + OutLag;
        o.mode  = canc_mode;
        o.flags = canc_flags;
        for (int l = 0; l < Lanes; l++) begin
          automatic longint v = 0;
          automatic longint yr;
          for (int k = 0; k < Taps; k++) begin
            automatic int n = csym.size() - Lanes + l - k;
            if (n >= 0) v += (coef_m[k] >>> FfeGuardWidth) * csym[n];
          end
          yr          = (v + (longint'(1) <<< 12)) >>> 13;
          o.folded[l]   = (canc_mode == ModeData) ? sext(yr, SoftWidth) : sat(yr, SoftWidth);
          o.unfold[l] = sat(yr, UnfoldWidth);
          if (o.unfold[l] != yr) clamp = 1'b1;
          if (((canc_mode == ModeQuiet) || (canc_mode == ModeTrain)) && (sat(yr, SoftWidth) != yr)) begin
            clamp = 1'b1;
          end
        end
        outs.push_back(o);
        if (clamp) add_event(edge_count + EvtLag);
      end

      // ---- adjoint error of vector err_count - 1 - Ka, taps read in the next cycle
      if (adj_due) begin
        automatic adj_t a;
        automatic bit   clamp = 1'b0;
        a.due = edge_count + AdjLag;
        a.flag = adj_flag;
        for (int l = 0; l < Lanes; l++) begin
          automatic int     n = Lanes * (err_count - 1 - Ka) + l;
          automatic longint s = 0;
          for (int j = 0; j < Taps; j++) begin
            s += (coef_m[j] >>> (FfeGuardWidth + 4)) * esym[n + j];
          end
          a.value[l] = sat(rnd(s, 8), AdjWidth);
          if (a.value[l] != rnd(s, 8)) clamp = 1'b1;
        end
        adjs.push_back(a);
        if (clamp) add_event(edge_count + AdjLag + 1);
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

  always @(negedge clk) begin
    if (rst_n && (edge_count > 0)) begin
      // filter output
      if ((outs.size() > 0) && (outs[0].due == edge_count)) begin
        automatic out_t o = outs.pop_front();
        if (!ffe_valid) begin
          fail("ffe_valid_o low, expected a vector");
        end else begin
          if (ffe_mode != o.mode) fail($sformatf("ffe_mode_o %0d, expected %0d", ffe_mode, o.mode));
          if (ffe_flags != o.flags) fail($sformatf("ffe_flags_o %0d, expected %0d", ffe_flags,
                                                   o.flags));
          for (int l = 0; l < Lanes; l++) begin
            if (sext(longint'(ffe_soft[l]), SoftWidth) != o.folded[l]) begin
              fail($sformatf("lane %0d soft %0d, expected %0d", l,
                             sext(longint'(ffe_soft[l]), SoftWidth), o.folded[l]));
            end
            if (sext(longint'(ffe_unfold[l]), UnfoldWidth) != o.unfold[l]) begin
              fail($sformatf("lane %0d unfolded %0d, expected %0d", l,
                             sext(longint'(ffe_unfold[l]), UnfoldWidth), o.unfold[l]));
            end
          end
          out_checks++;
          if (o.mode == ModeData) out_folded++;
        end
      end else if (ffe_valid) begin
        fail("ffe_valid_o high without a vector");
      end

      // adjoint error
      if ((adjs.size() > 0) && (adjs[0].due == edge_count)) begin
        automatic adj_t a = adjs.pop_front();
        if (!adj.valid) begin
          fail("adj_o.valid low, expected an adjoint error");
        end else begin
          if (adj.flag != a.flag) fail($sformatf("adj_o.flag %0d, expected %0d", adj.flag, a.flag));
          for (int l = 0; l < Lanes; l++) begin
            if (sext(longint'(adj.err[l]), AdjWidth) != a.value[l]) begin
              fail($sformatf("adjoint lane %0d %0d, expected %0d", l,
                             sext(longint'(adj.err[l]), AdjWidth), a.value[l]));
            end
          end
          adj_checks++;
        end
      end else if (adj.valid) begin
        fail("adj_o.valid high without an adjoint error");
      end

      // saturation event
      begin
        automatic bit expect_evt = (events.size() > 0) && (events[0] == edge_count);
        if (expect_evt) void'(events.pop_front());
        if (sat_evt != expect_evt) fail($sformatf("sat_evt_o %0d, expected %0d", sat_evt,
                                                  expect_evt));
        evt_checks++;
        if (expect_evt) evt_seen++;
      end

      // main tap from the taps of two cycles before, ties to the cursor
      if (edge_count > 2) begin
        automatic bit     expect_main = 1'b1;
        automatic longint cursor = coef_hist[1][FfeCursor] >>> FfeGuardWidth;
        cursor = (cursor < 0) ? -cursor : cursor;
        for (int k = 0; k < Taps; k++) begin
          automatic longint mag = coef_hist[1][k] >>> FfeGuardWidth;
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
        if (rsp.hit != read_hit) fail($sformatf("bus read hit %0d, expected %0d", rsp.hit,
                                                read_hit));
        if (read_hit && (sext(longint'(rsp.rdata), 32) != read_value)) begin
          fail($sformatf("bus read data %0h, expected %0h", rsp.rdata, read_value));
        end
        bus_reads++;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // taps, presets and a few misses: taps past the count, other pair
  function automatic logic [CbusAddrWidth-1:0] pick_addr();
    case ($urandom % 8)
      0, 1, 2: return FfeTap + CbusAddrWidth'($urandom % Taps);
      3, 4:    return FfePreset + CbusAddrWidth'($urandom % Taps);
      5:       return FfeTap + Taps + CbusAddrWidth'($urandom % (32 - Taps + 1));
      6:       return FfePreset + Taps + CbusAddrWidth'($urandom % 8);
      default: return (CbusAddrWidth'((Pair + 1) % NumPairs) * CbusPairStride) + 13'h1c0
                      + CbusAddrWidth'($urandom % Taps);
    endcase
  endfunction

  // Mostly taps that keep the output inside the soft range, some large ones
  // that clamp it, and some next to the coefficient limits, so that updates
  // saturate.
  function automatic logic [31:0] tap_value();
    logic signed [27:0] value;
    case ($urandom % 20)
      0:        value = 28'($urandom);
      1, 2:     value = chance(500) ? 28'sh7ff_ffff - 28'($urandom % 4096)
                                    : 28'sh800_0000 + 28'($urandom % 4096);
      3, 4, 5:  value = 28'($signed($urandom % 32'h0080_0000) - 32'sh0040_0000);
      default:  value = 28'($signed($urandom % 32'h0008_0000) - 32'sh0004_0000);
    endcase
    return 32'($signed(value));
  endfunction

  int unsigned period;
  int unsigned strobe_count;
  int unsigned mode_hold;
  mode_e       run_mode;
  logic        canc_hist [ErrLag];
  mode_e       mode_hist [ErrLag];

  initial begin
    void'($urandom(Seed));
    failures = 0;
    out_checks = 0;
    out_folded = 0;
    adj_checks = 0;
    updates = 0;
    precond_updates = 0;
    sat_updates = 0;
    preset_inits = 0;
    main_checks = 0;
    main_off = 0;
    bus_reads = 0;
    evt_checks = 0;
    evt_seen = 0;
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
    canc_flags = '0;
    canc_data = '0;
    err_valid = 1'b0;
    err_mode = ModeTrain;
    err_flags = '0;
    err = '0;
    period = 1;
    strobe_count = 0;
    mode_hold = 0;
    run_mode = ModeTrain;
    canc_hist = '{default: 1'b0};
    mode_hist = '{default: ModeTrain};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // ---- flush and strobe, the period chosen anew at each flush
      ctrl.flush  = chance(2) && (cycle > 100);
      if (ctrl.flush) period = chance(500) ? 1 : 2;
      ctrl.strobe = !ctrl.flush && ((strobe_count % period) == 0);
      strobe_count = ctrl.flush ? 0 : strobe_count + 1;

      // ---- canceller stream, and the error of the vector that entered ErrLag cycles before
      err_valid = canc_hist[ErrLag-1] && !ctrl.flush;
      err_mode  = mode_hist[ErrLag-1];
      for (int i = ErrLag - 1; i > 0; i--) begin
        canc_hist[i] = ctrl.flush ? 1'b0 : canc_hist[i-1];
        mode_hist[i] = mode_hist[i-1];
      end
      if (mode_hold == 0) begin
        mode_hold = 100 + ($urandom % 1500);
        run_mode  = chance(500) ? ModeTrain : chance(700) ? ModeData : ModeQuiet;
      end else begin
        mode_hold--;
      end
      canc_valid   = ctrl.strobe;
      canc_mode    = run_mode;
      canc_flags   = chance(5) ? flags_t'($urandom % 4) : '0;
      canc_hist[0] = canc_valid;
      mode_hist[0] = canc_mode;
      for (int l = 0; l < Lanes; l++) begin
        canc_data[l] = CancWidth'($signed($urandom % 40001) - 20000);
        if (chance(20)) canc_data[l] = CancWidth'($urandom);
      end
      err_flags = chance(3) ? flags_t'(2'b01) : '0;
      for (int l = 0; l < Lanes; l++) begin
        err[l] = ErrWidth'($signed($urandom % 801) - 400);
        if (chance(10)) err[l] = ErrWidth'($urandom);
      end

      // ---- controls
      adapt.ffe_en    = !chance(30);
      adapt.ffe_shift = chance(900) ? AdaptStepWidth'(14 + $urandom % 8) : AdaptStepWidth'($urandom);
      adapt.ffe_init  = chance(2);
      train.preset    = chance(600);
      if (chance(3)) train.ffe_pc = !train.ffe_pc;
      if (chance(5)) begin
        cfg.ffe_init = chance(800) ? 20'($signed($urandom % 2049) - 1024) : 20'($urandom);
      end

      // ---- bus: an access every few cycles
      req = '0;
      if (chance(150)) begin
        req.valid = 1'b1;
        req.write = chance(600);
        req.addr  = pick_addr();
        req.wdata = tap_value();
      end
    end

    @(negedge clk);
    $display("tb_gl_ffe: ApBuild %0d, %0d taps, seed %0d, %0d cycles, %0d failures", ApBuild,
             Taps, Seed, Cycles, failures);
    $display("tb_gl_ffe: %0d output vectors (%0d DATA), %0d adjoint errors, %0d event checks (%0d set)",
             out_checks, out_folded, adj_checks, evt_checks, evt_seen);
    $display("tb_gl_ffe: %0d updates, %0d preconditioned, %0d saturated, %0d preset inits",
             updates, precond_updates, sat_updates, preset_inits);
    $display("tb_gl_ffe: main tap %0d checks, %0d off the cursor; %0d bus reads", main_checks,
             main_off, bus_reads);
    if (failures != 0) begin
      $fatal(1, "tb_gl_ffe: %0d failures", failures);
    end
    if (out_checks == 0 || out_folded == 0 || adj_checks == 0 || evt_seen == 0 || updates == 0
        || precond_updates == 0 || sat_updates == 0 || preset_inits == 0 || main_off == 0
        || bus_reads == 0) begin
      $fatal(1, "tb_gl_ffe: a checked path was not exercised");
    end
    $display("PASS gl-unit dk_ffe");
    $finish;
  end

endmodule
