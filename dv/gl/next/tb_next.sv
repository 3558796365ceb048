// ============================================================================
// tb_next.sv : dk_next netlist against a bench reference
// ============================================================================

module tb_next;
  import dk_pkg::*;
  import dk_tb_pkg::*;

  // ==========================================================================
  // Layout size and run
  // ==========================================================================

  localparam bit          ApBuild    = 1'b0;
  localparam int unsigned Taps       = 8;
  localparam int unsigned EchoTaps   = 8;
  localparam int unsigned Cancellers = 1;
  localparam int          Lanes      = lanes_of(ApBuild);
  localparam int          HistLen    = EchoTaps + canc_offset_max(ApBuild) + Lanes - 1;
  localparam int          Block      = Taps / CancBlocks;
  localparam logic [1:0]  Pair       = 2'd2;
  localparam int          Epochs     = 4;
  localparam int          Drain      = 80;
  localparam int          Watchdog   = 40000;
  localparam int          MinCompare = 4000;
  localparam int          Never      = 1 << 30;

  localparam logic [CbusAddrWidth-1:0] NextBase  = CbusAddrWidth'(Pair) * CbusPairStride + 13'h100;
  localparam logic [CbusAddrWidth-1:0] OtherBase = CbusAddrWidth'(Pair ^ 2'd1) * CbusPairStride
                                                   + 13'h100;
  localparam logic [CbusAddrWidth-1:0] EchoBase  = CbusAddrWidth'(Pair) * CbusPairStride;

  localparam string                    BenchName   = "tb_next";
  localparam logic [CbusAddrWidth-1:0] OwnBase     = NextBase;
  localparam logic [CbusAddrWidth-1:0] ForeignBase = EchoBase;

  // Each epoch runs at one rate and mode, and a rate change with its flush
  // cycle separates it from the next. The adaptation window is given in
  // strobes of the epoch.
  rate_e epoch_rate    [Epochs] = '{Rate10G,  Rate5G,   Rate2G5,   Rate10G};
  int    epoch_strobes [Epochs] = '{3000,     1500,     800,       3000};
  mode_e epoch_mode    [Epochs] = '{ModeData, ModeData, ModeQuiet, ModeQuiet};
  int    adapt_first   [Epochs] = '{0,        0,        100,       200};
  int    adapt_last    [Epochs] = '{0,        0,        700,       2800};
  int    adapt_shift   [Epochs] = '{0,        0,        14,        12};

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                               clk;
  logic                                               rst_n;
  ctrl_t                                              ctrl;
  logic                                               hist_valid;
  logic [Cancellers-1:0][HistLen-1:0][DacWidth-1:0]   hist;
  logic                                               rep_valid;
  logic [Cancellers-1:0][Lanes-1:0][ReplicaWidth-1:0] rep;
  logic                                               sat_evt;
  adapt_t                                             adapt;
  adj_err_t                                           adj;
  logic                                               canc_valid;
  mode_e                                              canc_mode;
  flags_t                                             canc_flags;
  logic [Lanes-1:0][CancWidth-1:0]                    canc_data;
  cbus_req_t                                          cbus_req;
  cbus_rsp_t                                          cbus_rsp;

  dk_next #(
    .ApBuild   (ApBuild),
    .NextTaps  (Taps),
    .EchoTaps  (EchoTaps),
    .Cancellers(Cancellers)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .ctrl_i      (ctrl),
    .pair_i      (Pair),
    .hist_valid_i(hist_valid),
    .hist_i      (hist),
    .rep_valid_o (rep_valid),
    .rep_o       (rep),
    .sat_evt_o   (sat_evt),
    .adapt_i     (adapt),
    .adj_i       (adj),
    .canc_valid_i(canc_valid),
    .canc_mode_i (canc_mode),
    .canc_flags_i(canc_flags),
    .canc_data_i (canc_data),
    .cbus_req_i  (cbus_req),
    .cbus_rsp_o  (cbus_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle watchdog
  int watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > Watchdog) begin
      $display("FAIL gl-unit dk_next: cycle watchdog at %0d cycles", watchdog_count);
      $finish;
    end
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef logic [Lanes-1:0][DacWidth-1:0] codes_t;
  typedef logic [Lanes-1:0][ReplicaWidth-1:0] replica_t;

  typedef struct packed {
    mode_e                           mode;
    flags_t                          flags;
    logic [Lanes-1:0][CancWidth-1:0] data;
  } canc_vec_t;

  typedef struct packed {
    logic [Lanes-1:0][CancWidth-1:0] err;
    logic signed [31:0]              symbol;
    logic                            flagged;
    logic [2:0]                      period;
  } err_vec_t;

  // the aggressor's codes and its history as its echo canceller exports it
  longint                           coef [Taps];
  longint                           symbols [longint];
  logic [HistLen-1:0][DacWidth-1:0] hist_model;

  codes_t    hist_at [int];
  longint    rep_symbol [int];
  canc_vec_t canc_at [int];
  replica_t  rep_at  [int];
  bit        evt_at  [int];
  err_vec_t  err_at  [int];
  cbus_req_t req_at  [int];
  adapt_t    adapt_at[int];
  cbus_rsp_t rsp_at  [int];
  cbus_req_t bus_queue[$];

  int epoch_start [Epochs];
  int epoch_flush [Epochs];
  int epoch;
  int flush_cycle;
  int vectors_end;
  mode_e ctrl_mode;

  // ADC vector of the current strobe cycle
  bit        adc_now;
  longint    adc_symbol;
  canc_vec_t adc_canc;

  int cycle;
  int errors    = 0;
  int compares  = 0;
  int updates   = 0;
  int reads     = 0;
  int sat_seen  = 0;
  int write_meet = 0;
  int read_meet  = 0;

  // error kinds, each reported up to six times
  typedef enum int {
    KindReplica,
    KindEvent,
    KindBus,
    KindCount
  } kind_e;

  `include "canc_bench.svh"

  // ==========================================================================
  // Stimulus of one cycle
  // ==========================================================================

  task automatic plan_cycle();
    int        period;
    int        offset;
    int        index;
    int        lead;
    bit        strobe;
    codes_t    codes;
    canc_vec_t vec;

    while (epoch < Epochs - 1 && cycle > epoch_flush[epoch]) epoch++;
    flush_cycle = epoch_flush[epoch];
    adc_now     = 1'b0;

    // timing unit controls
    if (cycle == flush_cycle) begin
      ctrl  = '{strobe: 1'b0, flush: 1'b1, rate: epoch_rate[epoch + 1], mode: ctrl_mode};
      adapt = '0;
    end else begin
      period = period_of(epoch_rate[epoch]);
      offset = cycle - epoch_start[epoch];
      index  = offset / period;
      strobe = (offset % period) == 0;
      ctrl   = '{strobe: strobe, flush: 1'b0, rate: epoch_rate[epoch], mode: ctrl_mode};

      if (strobe && index < epoch_strobes[epoch]) begin
        // aggressor transmit vector, written into its history ThpLatency later
        for (int l = 0; l < Lanes; l++) begin
          symbols[longint'(Lanes * index + l)] = pam16_code();
          codes[l] = DacWidth'(symbols[longint'(Lanes * index + l)]);
        end
        if (cycle + ThpLatency <= flush_cycle) begin
          hist_at[cycle + ThpLatency]   = codes;
          lead = (dac_delay_of(epoch_rate[epoch]) + ThpLatency) / period;
          rep_symbol[cycle + ThpLatency] = longint'(Lanes) * longint'(index - lead);
        end

        // ADC vector of this strobe and the pair's canceller output at c_adc + 8
        lead       = (dac_delay_of(epoch_rate[epoch]) + AfeRoundTrip) / period;
        adc_now    = 1'b1;
        adc_symbol = longint'(Lanes) * longint'(index - lead);
        vec.mode   = epoch_mode[epoch];
        vec.flags  = ($urandom_range(99, 0) < 4) ? flags_t'($urandom_range(3, 1)) : '0;
        for (int l = 0; l < Lanes; l++) begin
          vec.data[l] = CancWidth'(($urandom_range(99, 0) < 5) ? random_signed(18)
                                                                : random_signed(16));
        end
        adc_canc = vec;
        if (cycle + CancLatency <= flush_cycle) canc_at[cycle + CancLatency] = vec;
        ctrl_mode = vec.mode;
        if (index == epoch_strobes[epoch] - 1 && epoch == Epochs - 1) vectors_end = cycle;
      end

      // supervisor controls
      adapt = '0;
      if (epoch_mode[epoch] == ModeQuiet) begin
        adapt.canc_quiet = 1'b1;
        adapt.canc_shift = CancShiftWidth'(adapt_shift[epoch]);
        adapt.next_en    = offset >= period * adapt_first[epoch]
                           && offset < period * adapt_last[epoch];
        adapt.echo_en    = adapt.next_en;
        // a one-cycle change of the error source drops the updates of this
        // cycle and of the cycle two later
        if (offset == period * 1500 + 3) adapt.canc_quiet = 1'b0;
      end
    end
    adapt_at[cycle] = adapt;

    plan_bus();
  endtask

  task automatic drive_cycle();
    hist_valid = hist_at.exists(cycle);
    hist[0]    = hist_model;
    if (canc_at.exists(cycle)) begin
      canc_valid = 1'b1;
      canc_mode  = canc_at[cycle].mode;
      canc_flags = canc_at[cycle].flags;
      canc_data  = canc_at[cycle].data;
      canc_at.delete(cycle);
    end else begin
      canc_valid = 1'b0;
      canc_mode  = ModeOff;
      canc_flags = '0;
      canc_data  = '0;
    end

    if (bus_queue.size() > 0) begin
      cbus_req      = bus_queue.pop_front();
      req_at[cycle] = cbus_req;
    end else begin
      cbus_req = '0;
    end
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  task automatic check_cycle();
    bit expect_evt;

    if (rep_at.exists(cycle)) begin
      if (!rep_valid) begin
        fail(KindReplica, "rep_valid_o low where a replica is due");
      end else if (rep[0] !== rep_at[cycle]) begin
        fail(KindReplica, $sformatf("replica %0d %0d, expected %0d %0d",
                                    sext(rep[0][0], ReplicaWidth),
                                    sext(rep[0][Lanes-1], ReplicaWidth),
                                    sext(rep_at[cycle][0], ReplicaWidth),
                                    sext(rep_at[cycle][Lanes-1], ReplicaWidth)));
      end
      compares++;
      rep_at.delete(cycle);
    end else if (rep_valid !== 1'b0) begin
      fail(KindReplica, "rep_valid_o high where no replica is due");
    end

    expect_evt = evt_at.exists(cycle) ? evt_at[cycle] : 1'b0;
    if (sat_evt !== expect_evt) begin
      fail(KindEvent, $sformatf("sat_evt_o %b, expected %b", sat_evt, expect_evt));
    end
    if (expect_evt) sat_seen++;
    evt_at.delete(cycle);

    check_bus();
  endtask

  // ==========================================================================
  // Reference at the end of one cycle
  // ==========================================================================

  task automatic close_cycle();
    longint    next_coef [Taps];
    bit        update_sat;
    bit        updated [Taps];
    int        first;
    longint    gradient;
    longint    sum;
    longint    replica;
    bit        event_bit;
    int        tap;
    err_vec_t  err;
    replica_t  out;
    cbus_req_t req;
    bit        quiet_now;
    bit        quiet_before;

    // canceller update written at the end of this cycle
    foreach (coef[k]) begin
      next_coef[k] = coef[k];
      updated[k]   = 1'b0;
    end
    update_sat = 1'b0;
    for (int a = cycle - 5; a <= cycle - 2; a++) begin
      if (err_at.exists(a)) begin
        err = err_at[a];
        if (cycle <= a + int'(err.period) + 1 && cycle < flush_cycle) begin
          quiet_now    = adapt_at[cycle].canc_quiet;
          quiet_before = adapt_at.exists(cycle - 2) && adapt_at[cycle - 2].canc_quiet;
          if (adapt_at[cycle].next_en && quiet_now && quiet_before && !err.flagged) begin
            first = cycle % CancBlocks * Block;
            for (int k = first; k < first + Block; k++) begin
              gradient = 0;
              for (int l = 0; l < Lanes; l++) begin
                gradient += sext(err.err[l], CancWidth)
                            * symbol_of(longint'(err.symbol) + l + CancLead - k);
              end
              sum = coef[k] + rnd(gradient, int'(adapt_at[cycle].canc_shift));
              if (sat_hit(sum, CancCoefWidth)) update_sat = 1'b1;
              next_coef[k] = sat(sum, CancCoefWidth);
              updated[k]   = 1'b1;
            end
            updates++;
          end
        end
        if (cycle >= a + int'(err.period) + 1) err_at.delete(a);
      end
    end

    // bus write requested in the cycle before, which wins over the update
    if (req_at.exists(cycle - 1) && req_at[cycle - 1].write) begin
      tap = tap_of(req_at[cycle - 1].addr);
      if (tap >= 0) next_coef[tap] = sext(longint'(req_at[cycle - 1].wdata), CancCoefWidth);
      if (tap >= 0 && updated[tap]) write_meet++;
    end
    if (req_at.exists(cycle - 1) && !req_at[cycle - 1].write) begin
      tap = tap_of(req_at[cycle - 1].addr);
      if (tap >= 0 && updated[tap]) read_meet++;
    end
    foreach (coef[k]) coef[k] = next_coef[k];
    if (update_sat) evt_at[cycle + 1] = 1'b1;
    req_at.delete(cycle - CbusLatency);
    adapt_at.delete(cycle - 4);

    // bus read, sampled in the next cycle
    if (req_at.exists(cycle) && !req_at[cycle].write) begin
      req = req_at[cycle];
      tap = tap_of(req.addr);
      rsp_at[cycle + CbusLatency] = (tap >= 0) ? '{hit: 1'b1, rdata: 32'(coef[tap])} : '0;
    end

    // Replica of the ADC vector that the history write of this cycle meets
    // at the subtraction, with the coefficients of the next cycle
    if (hist_at.exists(cycle)) begin
      event_bit = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        sum = 0;
        for (int k = 0; k < Taps; k++) begin
          sum += (coef[k] >>> CancGuardWidth) * symbol_of(rep_symbol[cycle] + l + CancLead - k);
        end
        replica = (sum + (longint'(1) <<< 11)) >>> 12;
        if (sat_hit(replica, ReplicaWidth)) event_bit = 1'b1;
        out[l] = ReplicaWidth'(sat(replica, ReplicaWidth));
      end
      if (cycle + ReplicaLatency <= flush_cycle) rep_at[cycle + ReplicaLatency] = out;
      if (event_bit && cycle + RxLatency <= flush_cycle) evt_at[cycle + RxLatency] = 1'b1;
    end
    if (adc_now && adc_canc.mode == ModeQuiet) begin
      err_at[cycle + CancLatency + 1] = '{err: adc_canc.data, symbol: 32'(adc_symbol),
                                          flagged: |adc_canc.flags,
                                          period: 3'(period_of(epoch_rate[epoch]))};
    end

    // aggressor history register, cleared by the flush
    if (cycle == flush_cycle) begin
      hist_model = '0;
    end else if (hist_at.exists(cycle)) begin
      // newest code at index 0, lane 0 the earlier symbol
      for (int i = HistLen - 1; i >= Lanes; i--) hist_model[i] = hist_model[i - Lanes];
      for (int l = 0; l < Lanes; l++) hist_model[Lanes - 1 - l] = hist_at[cycle][l];
    end
    hist_at.delete(cycle);
    rep_symbol.delete(cycle);

    // a new epoch starts without symbols or error vectors
    if (cycle == flush_cycle) begin
      symbols.delete();
      err_at.delete();
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int end_cycle;

    void'($urandom(32'd20261222));
    epoch_start[0] = 0;
    for (int e = 0; e < Epochs; e++) begin
      if (e > 0) epoch_start[e] = epoch_flush[e - 1] + 1;
      epoch_flush[e] = (e == Epochs - 1) ? Never
                       : epoch_start[e] + period_of(epoch_rate[e]) * (epoch_strobes[e] - 1) + 1;
    end
    end_cycle = epoch_start[Epochs - 1]
                + period_of(epoch_rate[Epochs - 1]) * epoch_strobes[Epochs - 1] + Drain;
    foreach (coef[k]) coef[k] = 0;
    hist_model  = '0;
    epoch       = 0;
    vectors_end = 0;
    ctrl_mode   = ModeOff;
    adj         = '0;

    // reset, with the strobe register at its reset value
    rst_n = 1'b0;
    ctrl  = '{strobe: 1'b1, flush: 1'b0, rate: Rate10G, mode: ModeOff};
    adapt = '0;
    cycle = -1;
    drive_cycle();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < end_cycle; cycle++) begin
      plan_cycle();
      drive_cycle();
      #2;
      check_cycle();
      close_cycle();
      @(posedge clk);
      #1;
    end

    if (rep_at.size() != 0) begin
      fail(KindReplica, $sformatf("%0d replicas never checked", rep_at.size()));
    end
    if (errors == 0 && compares >= MinCompare && updates > 0 && reads > 0) begin
      $display("PASS gl-unit dk_next: %0d replica vectors, %s, %0d bus reads, %0d saturation events",
               compares, $sformatf("%0d updates (%0d meeting a bus write, %0d a read)",
                                   updates, write_meet, read_meet),
               reads, sat_seen);
    end else begin
      $display("FAIL gl-unit dk_next: %s, %s",
               $sformatf("%0d errors (replica %0d, event %0d, bus %0d)", errors,
                         kind_errors[KindReplica], kind_errors[KindEvent], kind_errors[KindBus]),
               $sformatf("%0d replica vectors, %0d updates, %0d bus reads",
                         compares, updates, reads));
    end
    $finish;
  end

endmodule
