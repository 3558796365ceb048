// ============================================================================
// dk_pkg.sv : shared types, widths and arithmetic helpers
// ============================================================================

package dk_pkg;

  // ==========================================================================
  // Build and geometry
  // ==========================================================================

  localparam int unsigned NumPairs     = 4;
  localparam int unsigned MaxLanes     = 2;
  localparam int unsigned NumAggressor = NumPairs - 1;

  localparam int unsigned FfeTaps      = 24;
  localparam int unsigned FfeCursor    = 6;
  localparam int unsigned DfeTaps      = 48;
  localparam int unsigned ThpTaps      = 48;
  localparam int unsigned ThpLookTaps  = ThpTaps + 2;

  // canceller window leads the receive symbol by this many transmit symbols
  localparam int unsigned CancLead     = 6;

  function automatic int unsigned lanes_of(input bit ap_build);
    return ap_build ? 1 : 2;
  endfunction

  function automatic int unsigned echo_taps_of(input bit ap_build);
    return ap_build ? 128 : 256;
  endfunction

  function automatic int unsigned next_taps_of(input bit ap_build);
    return ap_build ? 32 : 64;
  endfunction

  // vectors behind an FFE update and ahead of an adjoint error (Wf, Ka)
  function automatic int unsigned ffe_window_of(input int unsigned lanes);
    return (FfeTaps + lanes - 2) / lanes;
  endfunction

  // ==========================================================================
  // Data path widths
  // ==========================================================================

  localparam int unsigned AdcWidth       = 10;
  localparam int unsigned DacWidth       = 10;
  localparam int unsigned IdxWidth       = 4;
  localparam int unsigned SampleWidth    = 16;  // 2 bits below the ADC LSB
  localparam int unsigned SampleFrac     = 2;
  localparam int unsigned ReplicaWidth   = 20;  // 4 bits below the ADC LSB
  localparam int unsigned CancWidth      = 18;
  localparam int unsigned CancFrac       = 4;
  localparam int unsigned SoftWidth      = 12;  // 7 fraction bits, fold range
  localparam int unsigned SoftFrac       = 7;
  localparam int unsigned UnfoldWidth    = 18;
  localparam int unsigned UnfoldDecWidth = 11;
  localparam int unsigned ErrWidth       = 13;
  localparam int unsigned MseWidth       = 24;
  localparam int unsigned PhaseWidth     = 10;

  // coefficient storage: filter bits on top, guard bits below
  localparam int unsigned CancFiltWidth  = 18;
  localparam int unsigned CancGuardWidth = 8;
  localparam int unsigned CancCoefWidth  = CancFiltWidth + CancGuardWidth;
  localparam int unsigned FfeFiltWidth   = 20;
  localparam int unsigned FfeGuardWidth  = 8;
  localparam int unsigned FfeCoefWidth   = FfeFiltWidth + FfeGuardWidth;
  localparam int unsigned FfePasses      = 4;   // preconditioner passes of the update
  localparam int unsigned FfeGradWidth   = ErrWidth + CancWidth + 1;
  localparam int unsigned FfePcWidth     = FfeGradWidth + FfePasses;
  localparam int unsigned DfeFiltWidth   = 16;
  localparam int unsigned DfeGuardWidth  = 8;
  localparam int unsigned DfeCoefWidth   = DfeFiltWidth + DfeGuardWidth;
  localparam int unsigned ThpCoefWidth   = 16;
  localparam int unsigned ThpCoefFrac    = 13;

  // loop state
  localparam int unsigned LoopAccWidth   = 24;
  localparam int unsigned TimAccWidth    = 32;

  // ==========================================================================
  // Modes and rates
  // ==========================================================================

  typedef enum logic [1:0] {
    ModeOff   = 2'd0,
    ModeQuiet = 2'd1,
    ModeTrain = 2'd2,
    ModeData  = 2'd3
  } mode_e;

  typedef enum logic [1:0] {
    Rate10G  = 2'd0,
    Rate5G   = 2'd1,
    Rate2G5  = 2'd2,
    RateNone = 2'd3
  } rate_e;

  function automatic bit rate_supported(input rate_e rate, input bit ap_build);
    case (rate)
      Rate10G:  return !ap_build;
      Rate5G:   return 1'b1;
      Rate2G5:  return 1'b1;
      default:  return 1'b0;
    endcase
  endfunction

  // strobe period in clocks, log2
  function automatic logic [1:0] strobe_shift(input rate_e rate, input bit ap_build);
    case (rate)
      Rate10G:  return 2'd0;
      Rate5G:   return ap_build ? 2'd0 : 2'd1;
      default:  return ap_build ? 2'd1 : 2'd2;
    endcase
  endfunction

  // ==========================================================================
  // Interface constants (clocks)
  // ==========================================================================

  localparam int unsigned AfeRoundTrip = 8;   // DAC port to ADC port
  localparam int unsigned PhaseLatency = 4;   // phase word to sampling
  localparam int unsigned ThpLatency   = 4;   // tx strobe to history write
  localparam int unsigned CondLatency  = 6;   // ADC strobe to conditioned sample
  localparam int unsigned ReplicaLatency = 6; // history write to replica
  localparam int unsigned CancLatency  = 8;   // ADC strobe to canceller output
  localparam int unsigned FfeLatency   = 16;  // ADC strobe to FFE output
  localparam int unsigned RxLatency    = 20;  // ADC strobe to PCS port
  localparam int unsigned TimLatency   = 24;  // ADC strobe to phase word
  localparam int unsigned ThpReadyDelay = 64; // shadow change to set ready
  localparam int unsigned CbusLatency  = 2;   // bus request to read data

  // tx strobe to DAC port, clocks
  function automatic int unsigned dac_delay(input rate_e rate);
    return (rate == Rate2G5) ? 8 : 4;
  endfunction

  // history index of tap 0 for the last lane of a vector
  function automatic int unsigned hist_offset(input rate_e rate);
    case (rate)
      Rate10G:  return 10;
      Rate5G:   return 2;
      default:  return 0;
    endcase
  endfunction

  // ==========================================================================
  // Canceller adaptation
  // ==========================================================================

  localparam int unsigned CancReadLead    = 2;   // regressor read to coefficient write
  localparam int unsigned CancQuietArrive = CancLatency + 1;  // c_adc to QUIET error
  localparam int unsigned CancAdjArrive   = 24;  // c_adc(w + Ka) to adjoint error
  localparam int unsigned CancBlocks      = 8;
  localparam int unsigned CancOffsetSlots = 12;
  localparam int unsigned CancOffsetWidth = 8;
  localparam int unsigned CancGradWidth   = CancWidth + DacWidth + 1;  // lane sum of one tap

  typedef logic [CancOffsetSlots-1:0][CancOffsetWidth-1:0] canc_offsets_t;

  // History index of tap 0 of the last lane in the regressor read of an
  // update. The step is the clock of the error vector's window (0 .. S-1).
  function automatic int unsigned canc_update_offset(input rate_e       rate,
                                                     input bit          ap_build,
                                                     input bit          adjoint,
                                                     input int unsigned step);
    int unsigned lanes;
    int unsigned period;
    int unsigned arrive;
    lanes  = lanes_of(ap_build);
    period = 1 << strobe_shift(rate, ap_build);
    arrive = adjoint ? ffe_window_of(lanes) * period + CancAdjArrive : CancQuietArrive;
    return hist_offset(rate) + lanes * ((arrive + 1 - CancReadLead + step) / period);
  endfunction

  function automatic bit canc_step_used(input rate_e       rate,
                                        input bit          ap_build,
                                        input int unsigned step);
    return rate_supported(rate, ap_build) && (step < (1 << strobe_shift(rate, ap_build)));
  endfunction

  // distinct update offsets of a build, in rate, source and step order
  function automatic canc_offsets_t canc_offset_list(input bit ap_build);
    canc_offsets_t              list;
    int unsigned                count;
    logic [CancOffsetWidth-1:0] value;
    bit                         known;
    list  = '0;
    count = 0;
    for (int rate = 0; rate < 3; rate++) begin
      for (int adjoint = 0; adjoint < 2; adjoint++) begin
        for (int step = 0; step < 4; step++) begin
          if (canc_step_used(rate_e'(rate), ap_build, step)) begin
            value = CancOffsetWidth'(canc_update_offset(rate_e'(rate), ap_build, adjoint[0], step));
            known = 1'b0;
            for (int i = 0; i < count; i++) begin
              if (list[i] == value) known = 1'b1;
            end
            if (!known) begin
              list[count] = value;
              count++;
            end
          end
        end
      end
    end
    return list;
  endfunction

  // list entry of one rate, source and step
  function automatic int unsigned canc_offset_index(input rate_e       rate,
                                                    input bit          ap_build,
                                                    input bit          adjoint,
                                                    input int unsigned step);
    canc_offsets_t              list;
    logic [CancOffsetWidth-1:0] value;
    list  = canc_offset_list(ap_build);
    value = CancOffsetWidth'(canc_update_offset(rate, ap_build, adjoint, step));
    for (int i = 0; i < CancOffsetSlots; i++) begin
      if (list[i] == value) return i;
    end
    return 0;
  endfunction

  // entries of the list, which may hold a zero offset
  function automatic int unsigned canc_offset_count(input bit ap_build);
    int unsigned count;
    count = 0;
    for (int rate = 0; rate < 3; rate++) begin
      for (int adjoint = 0; adjoint < 2; adjoint++) begin
        for (int step = 0; step < 4; step++) begin
          if (canc_step_used(rate_e'(rate), ap_build, step)
              && canc_offset_index(rate_e'(rate), ap_build, adjoint[0], step) + 1 > count) begin
            count = canc_offset_index(rate_e'(rate), ap_build, adjoint[0], step) + 1;
          end
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned canc_offset_max(input bit ap_build);
    canc_offsets_t list;
    int unsigned   best;
    list = canc_offset_list(ap_build);
    best = 0;
    for (int i = 0; i < CancOffsetSlots; i++) begin
      if (int'(list[i]) > best) best = int'(list[i]);
    end
    return best;
  endfunction

  // transmit history depth: the echo window at the largest update offset
  function automatic int unsigned hist_len_of(input bit ap_build);
    return echo_taps_of(ap_build) + canc_offset_max(ap_build) + lanes_of(ap_build) - 1;
  endfunction

  // ==========================================================================
  // Common structures
  // ==========================================================================

  typedef struct packed {
    logic  strobe;   // symbol strobe of the port cycle
    logic  flush;    // rate change: clear symbol-rate state
    rate_e rate;
    mode_e mode;     // mode sampled at the last strobe
  } ctrl_t;

  typedef struct packed {
    logic clip;
    logic impulse;
  } flags_t;

  // live configuration from the register file
  typedef struct packed {
    logic        agc_en;
    logic        dc_en;
    logic        blw_en;
    logic        tim_en;
    logic [3:0]  agc_shift;
    logic [4:0]  dc_shift;
    logic [3:0]  blw_shift;
    logic [15:0] agc_target;
    logic [9:0]  imp_thresh;
    logic [15:0] imp_hold;
    logic [4:0]  tim_kp_shift;
    logic [4:0]  tim_ki_shift;
    logic [4:0]  tim_ko_shift;
    logic [2:0]  tim_limit;
    logic [23:0] mse_target;
    logic        echo_en;
    logic        next_en;
    logic        ffe_en;
    logic        dfe_en;
    logic        sched_en;
    logic [4:0]  canc_q_shift;
    logic [4:0]  canc_t_shift;
    logic [4:0]  canc_d_shift;
    logic [4:0]  ffe_start;
    logic [4:0]  ffe_floor;
    logic [4:0]  dfe_shift;
    logic [15:0] holdoff;
    logic [15:0] anneal;
    logic [15:0] q_settle;
    logic [15:0] t_settle;
    logic [19:0] ffe_init;
    logic [23:0] export_mse;
    logic [15:0] export_dwell;
  } cfg_t;

  // schedule phases of the supervisor
  typedef enum logic [2:0] {
    PhaseOff  = 3'd0,
    PhaseHold = 3'd1,
    PhaseQset = 3'd2,
    PhaseQcan = 3'd3,
    PhaseTset = 3'd4,
    PhaseTadp = 3'd5,
    PhaseDtrk = 3'd6,
    PhaseTdfe = 3'd7
  } phase_e;

  localparam int unsigned CancShiftWidth = 6;
  localparam int unsigned AdaptStepWidth = 5;

  // supervisor controls, the same for every pair
  typedef struct packed {
    logic                      agc_hold;
    logic                      dc_hold;
    logic                      blw_hold;
    logic                      tim_hold;
    logic                      echo_en;
    logic                      next_en;
    logic                      canc_quiet;  // QUIET error source, else adjoint
    logic [CancShiftWidth-1:0] canc_shift;  // includes log2 of the strobe period
    logic                      ffe_en;
    logic [AdaptStepWidth-1:0] ffe_shift;
    logic                      ffe_init;    // one-cycle pulse
    logic                      dfe_en;      // feedback applied in TRAIN
    logic                      dfe_upd;
    logic [AdaptStepWidth-1:0] dfe_shift;
    logic                      dfe_init;    // one-cycle pulse
  } adapt_t;

  // training configuration from the register file to the supervisor
  typedef struct packed {
    logic        preset_en;      // initialization loads the preset registers
    logic        ffe_pc;         // preconditioned FFE update in TRAIN
    logic [15:0] ffe_hold;       // TDFE length in strobes
    logic [15:0] train_limit;    // TDFE and TADP strobes / 256, 0: no limit
    logic        gain_en;
    logic        main_en;
    logic        b1_en;
    logic [3:0]  restart_limit;
    logic [11:0] gain_min;       // 1/128 level per symbol
    logic [11:0] gain_max;
    logic [13:0] b1_window;      // precoder LSB
  } train_cfg_t;

  // training controls from the supervisor to the FFE and DFE
  typedef struct packed {
    logic preset;  // initialization pulses load the preset registers
    logic ffe_pc;  // preconditioned FFE update
  } train_ctl_t;

  localparam int unsigned GuardGainWidth = 16;

  // adjoint error vector from dk_ffe to the cancellers of its pair
  localparam int unsigned AdjWidth = 16;

  typedef struct packed {
    logic                             valid;  // arrival cycle, TRAIN or DATA vector
    logic                             flag;   // a vector of its window was flagged
    logic [MaxLanes-1:0][AdjWidth-1:0] err;   // lane 1 unused with one lane
  } adj_err_t;

  // export and supervisor events, one cycle after their cause
  typedef struct packed {
    logic done;
    logic aborted;
    logic limit;
    logic guard_fail;  // export guard failed at the trigger
    logic restart;     // training restarted from TSET
  } exp_evt_t;

  localparam int unsigned RestartWidth = 4;

  // GUARD_STATUS fields: rules that failed per pair at the last guard failure
  typedef struct packed {
    logic [RestartWidth-1:0] restarts;   // Rc of the running TRAIN
    logic [NumPairs-1:0]     b1_fail;
    logic [NumPairs-1:0]     main_fail;
    logic [NumPairs-1:0]     gain_fail;
  } guard_status_t;

  // SUPER_STATUS fields
  typedef struct packed {
    guard_status_t             guard;
    phase_e                    phase;
    logic [AdaptStepWidth-1:0] ffe_shift;  // anneal shift A
    logic                      active;
    logic                      done;
    logic                      aborted;
    logic                      limited;
  } super_status_t;

  // conditioning events of one pair, aligned to the PCS port cycle
  typedef struct packed {
    logic adc_missing;
    logic adc_offstrobe;
    logic clip;
    logic impulse;
    logic sat;
  } cond_evt_t;

  // transmit events, one cycle after their strobe or word
  typedef struct packed {
    logic underrun;
    logic load_error;
    logic incomplete;
  } tx_evt_t;

  // holders on the coefficient bus
  localparam int unsigned CbusPerPair = 5;  // rxcond, echo, next, ffe, dfe
  localparam int unsigned CbusHolders = CbusPerPair * NumPairs + 2;
  localparam int unsigned CbusIdxThp  = CbusPerPair * NumPairs;
  localparam int unsigned CbusIdxTim  = CbusPerPair * NumPairs + 1;

  // ==========================================================================
  // Coefficient bus
  // ==========================================================================

  localparam int unsigned CbusAddrWidth = 13;
  localparam int unsigned CbusDataWidth = 32;

  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [CbusAddrWidth-1:0] addr;
    logic [CbusDataWidth-1:0] wdata;
  } cbus_req_t;

  typedef struct packed {
    logic                     hit;     // the holder owns the address
    logic [CbusDataWidth-1:0] rdata;
  } cbus_rsp_t;

  // read-only requester and its in-order answers
  typedef struct packed {
    logic                     valid;
    logic [CbusAddrWidth-1:0] addr;
  } cbus_rd_req_t;

  typedef struct packed {
    logic                     valid;
    logic [CbusDataWidth-1:0] rdata;
  } cbus_rd_rsp_t;

  // word address map
  localparam logic [CbusAddrWidth-1:0] CbusPairStride = 13'h0400;
  localparam logic [9:0] CbusEchoBase   = 10'h000;
  localparam logic [9:0] CbusNextBase   = 10'h100;
  localparam logic [9:0] CbusNextStride = 10'h040;
  localparam logic [9:0] CbusFfeBase    = 10'h1c0;
  localparam logic [9:0] CbusThpBase    = 10'h200;
  localparam logic [9:0] CbusAgcGain    = 10'h240;
  localparam logic [9:0] CbusDcAcc      = 10'h241;
  localparam logic [9:0] CbusBlwAcc     = 10'h242;
  localparam logic [9:0] CbusTimOffset  = 10'h250;
  localparam logic [9:0] CbusDfeBase    = 10'h300;
  localparam logic [CbusAddrWidth-1:0] CbusTimPhase = 13'h1000;
  localparam logic [CbusAddrWidth-1:0] CbusTimInteg = 13'h1001;

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================

  localparam int unsigned WideWidth = 64;
  typedef logic signed [WideWidth-1:0] wide_t;

  // saturate a signed value to width bits
  function automatic wide_t sat_s(input wide_t value, input int unsigned width);
    wide_t max_value;
    wide_t min_value;
    max_value = (wide_t'(1) <<< (width - 1)) - 1;
    min_value = -(wide_t'(1) <<< (width - 1));
    if (value > max_value) return max_value;
    if (value < min_value) return min_value;
    return value;
  endfunction

  function automatic logic sat_s_hit(input wide_t value, input int unsigned width);
    wide_t max_value;
    wide_t min_value;
    max_value = (wide_t'(1) <<< (width - 1)) - 1;
    min_value = -(wide_t'(1) <<< (width - 1));
    return (value > max_value) || (value < min_value);
  endfunction

  // clamp a signed value to an unsigned range of width bits
  function automatic wide_t sat_u(input wide_t value, input int unsigned width);
    wide_t max_value;
    max_value = (wide_t'(1) <<< width) - 1;
    if (value > max_value) return max_value;
    if (value < 0) return '0;
    return value;
  endfunction

  function automatic logic sat_u_hit(input wide_t value, input int unsigned width);
    wide_t max_value;
    max_value = (wide_t'(1) <<< width) - 1;
    return (value > max_value) || (value < 0);
  endfunction

  // round half up and shift right arithmetically
  function automatic wide_t round_shift(input wide_t value, input int unsigned shift);
    if (shift == 0) return value;
    return (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // ==========================================================================
  // Checkpoint store
  // ==========================================================================

  localparam int unsigned CkptDepth      = 2048;
  localparam int unsigned CkptAddrWidth  = 11;
  localparam int unsigned CkptDataWidth  = 32;
  localparam int unsigned CkptCheckWidth = 7;
  localparam int unsigned CkptCodeWidth  = CkptDataWidth + CkptCheckWidth;
  localparam int unsigned CkptBitWidth   = 6;

  // snapshot length: per pair echo, three NEXT, FFE, GA, DA, BA and OF, then IN
  function automatic int unsigned ckpt_words_of(input bit ap_build);
    return NumPairs * (echo_taps_of(ap_build) + NumAggressor * next_taps_of(ap_build)
                       + FfeTaps + 4) + 1;
  endfunction

  typedef enum logic [1:0] {
    BankEmpty   = 2'd0,
    BankPending = 2'd1,
    BankValid   = 2'd2
  } bank_state_e;

  // commands from the supervisor, one-cycle pulses
  typedef struct packed {
    logic snap_start;
    logic abandon;
    logic promote;
    logic discard;
    logic invalidate;
    logic rb_start;
    logic rb_stop;
  } ckpt_cmd_t;

  typedef struct packed {
    logic snap_done;
    logic snap_abandon;
    logic rb_empty;
    logic rb_corrected;
    logic rb_uncorrectable;
    logic rb_done;
  } ckpt_evt_t;

  typedef struct packed {
    bank_state_e [1:0] bank;
    logic              snap_busy;
    logic              rb_busy;
  } ckpt_status_t;

  // CKPT_INJECT fields
  typedef struct packed {
    logic                     en;
    logic                     double_bit;
    logic [CkptBitWidth-1:0]  bit_a;
    logic [CkptBitWidth-1:0]  bit_b;
    logic [CkptAddrWidth-1:0] index;
  } ckpt_inject_t;

  // ==========================================================================
  // Recovery supervisor
  // ==========================================================================

  localparam int unsigned MseCeilWidth = 13;
  localparam int unsigned MseCeilMax   = 4588;  // 0.28 level squared

  typedef enum logic [2:0] {
    RecIdle     = 3'd0,
    RecWatch    = 3'd1,
    RecRollback = 3'd2,
    RecVerify   = 3'd3,
    RecFrReq    = 3'd4,
    RecReadapt  = 3'd5,
    RecFull     = 3'd6
  } rec_state_e;

  // live recovery configuration, every count in strobes
  typedef struct packed {
    logic                    rec_en;
    logic [MseCeilWidth-1:0] mse_ceil;       // already limited to MseCeilMax
    logic [2:0]              div_shift;
    logic [15:0]             div_count;
    logic [15:0]             ref_settle;
    logic [15:0]             sat_window;
    logic [15:0]             sat_limit;
    logic [15:0]             snap_interval;
    logic [15:0]             probation;
    logic [15:0]             verify;
    logic [15:0]             verify_settle;
    logic [15:0]             ack_timeout;
    logic [15:0]             readapt;
    logic [15:0]             flag_limit;
    logic [7:0]              episode_limit;  // units of 256 strobes
  } rec_cfg_t;

  // recovery events, reported in the cycle after their cause
  typedef struct packed {
    logic promoted;
    logic rollback;
    logic fast_retrain;
    logic full_retrain;
    logic ack_ignored;
  } rec_evt_t;

  // REC_STATUS fields and the reference MSE of every pair
  typedef struct packed {
    rec_state_e                              state;
    logic                                    episode;    // X
    logic                                    ref_valid;
    logic [NumPairs-1:0][MseWidth-1:0]       mse_ref;    // 0 while invalid
  } rec_status_t;

endpackage
