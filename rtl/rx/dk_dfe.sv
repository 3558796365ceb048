// ============================================================================
// dk_dfe.sv : 48-tap decision-feedback equalizer of one pair
// ============================================================================

`include "dk_assert.svh"

module dk_dfe
  import dk_pkg::*;
#(
  parameter bit          ApBuild = 1'b0,
  parameter int unsigned Taps    = DfeTaps,
  localparam int unsigned Lanes   = lanes_of(ApBuild)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  ctrl_t                              ctrl_i,
  input  logic [1:0]                         pair_i,
  input  adapt_t                             adapt_i,
  input  train_ctl_t                         train_i,

  // equalized values (c+16)
  input  logic                               ffe_valid_i,
  input  mode_e                              ffe_mode_i,
  input  flags_t                             ffe_flags_i,
  input  logic [Lanes-1:0][SoftWidth-1:0]    ffe_soft_i,
  input  logic [Lanes-1:0][UnfoldWidth-1:0]  ffe_unfold_i,

  // summing point (c+17)
  output logic                               sum_valid_o,
  output mode_e                              sum_mode_o,
  output flags_t                             sum_flags_o,
  output logic [Lanes-1:0][SoftWidth-1:0]    sum_soft_o,
  output logic [Lanes-1:0][UnfoldWidth-1:0]  sum_unfold_o,

  // filter bits for the export, index k = 1 .. Taps
  output logic [Taps:1][DfeFiltWidth-1:0]    filt_o,
  output logic                               sat_evt_o,
  output logic [GuardGainWidth-1:0]          gain_o,
  output logic [DfeFiltWidth-1:0]            b1_preset_o,

  // coefficient bus
  input  cbus_req_t                          cbus_req_i,
  output cbus_rsp_t                          cbus_rsp_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned HistDepth   = Taps + 2 * Lanes;
  localparam int unsigned Window      = (Lanes == 2) ? 24 : 48;
  localparam int unsigned IndexWidth  = $clog2(Taps);
  localparam int unsigned BusWords    = 2 * Taps;
  localparam int unsigned BusIdxWidth = $clog2(BusWords);
  localparam int unsigned SumWidth    = 27;
  localparam int unsigned GradWidth   = ErrWidth + 1;
  localparam int unsigned StepWidth   = GradWidth + 6;
  localparam int unsigned Patterns    = 4 ** Lanes;

  localparam logic signed [ErrWidth-1:0] Pam2Offset = ErrWidth'(9 <<< SoftFrac);

  // decision history entry: s = 0, +1 or -1
  typedef struct packed {
    logic nz;
    logic neg;
  } sign_t;

  typedef struct packed {
    logic   valid;
    mode_e  mode;
    flags_t flags;
    logic   clean;   // no flagged vector in the update window
  } tag_t;

  // ==========================================================================
  // Taps and bus port
  // ==========================================================================

  logic [Taps-1:0][DfeCoefWidth-1:0] coef_q;
  logic [DfeFiltWidth-1:0] filt [1:Taps];

  for (genvar k = 1; k <= Taps; k++) begin : g_filt
    assign filt[k]   = coef_q[k-1][DfeCoefWidth-1 -: DfeFiltWidth];
    assign filt_o[k] = filt[k];
  end

  localparam logic [9:0] PresetBase = CbusDfeBase + 10'h040;

  logic [Taps-1:0][DfeCoefWidth-1:0] preset_q;
  logic [9:0]                        req_word;
  logic                              req_pair;
  logic                              req_tap;
  logic                              req_preset;
  logic                              req_hit;
  logic [BusIdxWidth-1:0]            req_index;
  logic                              bus_access;
  logic [BusIdxWidth-1:0]            bus_access_index;
  logic                              bus_on_preset;
  logic                              bus_write;
  logic                              preset_write;
  logic [IndexWidth-1:0]             bus_index;
  logic [DfeCoefWidth-1:0]           bus_wdata;
  logic [DfeCoefWidth-1:0]           bus_rword;

  assign req_word   = cbus_req_i.addr[9:0];
  assign req_pair   = !cbus_req_i.addr[CbusAddrWidth-1] && (cbus_req_i.addr[11:10] == pair_i);
  assign req_tap    = (req_word > CbusDfeBase) && (req_word <= CbusDfeBase + 10'(Taps));
  assign req_preset = (req_word > PresetBase) && (req_word <= PresetBase + 10'(Taps));
  assign req_hit    = req_pair && (req_tap || req_preset);
  assign req_index  = req_tap ? BusIdxWidth'(req_word - CbusDfeBase - 10'd1)
                              : BusIdxWidth'(req_word - PresetBase - 10'd1) + BusIdxWidth'(Taps);

  dk_cbus_port #(
    .Words     (BusWords),
    .DataWidth (DfeCoefWidth),
    .Signed    (1'b1)
  ) u_cbus (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (cbus_req_i),
    .hit_i   (req_hit),
    .index_i (req_index),
    .write_o (bus_access),
    .index_o (bus_access_index),
    .wdata_o (bus_wdata),
    .rword_i (bus_rword),
    .rsp_o   (cbus_rsp_o)
  );

  assign bus_on_preset = bus_access_index >= BusIdxWidth'(Taps);
  assign bus_index     = bus_on_preset ? IndexWidth'(bus_access_index - BusIdxWidth'(Taps))
                                       : IndexWidth'(bus_access_index);
  assign bus_write     = bus_access && !bus_on_preset;
  assign preset_write  = bus_access && bus_on_preset;
  assign bus_rword     = bus_on_preset ? preset_q[bus_index] : coef_q[bus_index];

  // ==========================================================================
  // Presets
  // ==========================================================================

  logic                    preset_start;
  logic [DfeFiltWidth-1:0] b1_preset_q;

  assign preset_start = adapt_i.dfe_init && train_i.preset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_q    <= '0;
      b1_preset_q <= '0;
    end else begin
      if (preset_write) begin
        preset_q[bus_index] <= bus_wdata;
      end
      if (preset_start) begin
        b1_preset_q <= preset_q[0][DfeCoefWidth-1 -: DfeFiltWidth];
      end
    end
  end

  assign b1_preset_o = b1_preset_q;

  // ==========================================================================
  // Decision history
  // ==========================================================================

  // entry 0 is the newest symbol; a vector enters with its last lane first
  sign_t [HistDepth-1:0] hist_q;
  sign_t [Lanes-1:0]     dec_sign;
  logic                  arrive;

  assign arrive = ffe_valid_i && !ctrl_i.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else if (ctrl_i.flush) begin
      hist_q <= '0;
    end else if (arrive) begin
      for (int j = HistDepth - 1; j >= Lanes; j--) begin
        hist_q[j] <= hist_q[j-Lanes];
      end
      for (int l = 0; l < Lanes; l++) begin
        hist_q[Lanes-1-l] <= dec_sign[l];
      end
    end
  end

  // ==========================================================================
  // Feedback of the older decisions (c+15)
  // ==========================================================================

  // Computed every cycle for a vector arriving in the next one. While a
  // vector is being decided its decisions are not yet in the history, so the
  // window moves by one vector. A head formed in a flush cycle still sees the
  // old history, which is harmless because no vector arrives for 16 cycles
  // after a flush.
  logic lag;
  assign lag = ffe_valid_i;

  // -9 times the sum over older taps, plus the rounding term, carry-saved
  logic [Lanes-1:0][SumWidth-1:0] head_sum_d;
  logic [Lanes-1:0][SumWidth-1:0] head_carry_d;
  logic [Lanes-1:0][SumWidth-1:0] head_sum_q;
  logic [Lanes-1:0][SumWidth-1:0] head_carry_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_tree
    localparam int unsigned First     = l + Lanes + 1;
    localparam int unsigned Count     = Taps - First + 1;
    localparam int unsigned CorrWidth = $clog2(Count + 1);

    logic [SumWidth-1:0]  tree_ops [Count];
    logic [CorrWidth-1:0] corr_ops [Count];

    // -b s is b for s = -1 and ~b + 1 for s = +1; the ones are counted apart
    for (genvar j = 0; j < Count; j++) begin : g_op
      localparam int unsigned Tap = First + j;
      sign_t                      s;
      logic signed [SumWidth-1:0] b_ext;

      assign s     = lag ? hist_q[Tap-l-1-Lanes] : hist_q[Tap-l-1];
      assign b_ext = SumWidth'($signed(filt[Tap]));

      assign tree_ops[j] = !s.nz ? '0 : (s.neg ? b_ext : ~b_ext);
      assign corr_ops[j] = CorrWidth'(s.nz && !s.neg);
    end

    logic [SumWidth-1:0]  tree_sum;
    logic [SumWidth-1:0]  tree_carry;
    logic [CorrWidth-1:0] corr_sum;
    logic [CorrWidth-1:0] corr_carry;

    dk_csa_comb #(
      .Operands (Count),
      .Width    (SumWidth)
    ) u_tree (
      .operand_i (tree_ops),
      .sum_o     (tree_sum),
      .carry_o   (tree_carry)
    );

    dk_csa_comb #(
      .Operands (Count),
      .Width    (CorrWidth)
    ) u_corr (
      .operand_i (corr_ops),
      .sum_o     (corr_sum),
      .carry_o   (corr_carry)
    );

    // times nine, plus 31 for the rounding of R and the floor of Yu - R
    logic [SumWidth-1:0] nine_ops [9];
    logic [SumWidth-1:0] corr_sum_ext;
    logic [SumWidth-1:0] corr_carry_ext;

    assign corr_sum_ext   = SumWidth'(corr_sum);
    assign corr_carry_ext = SumWidth'(corr_carry);

    assign nine_ops[0] = tree_sum << 3;
    assign nine_ops[1] = tree_carry << 3;
    assign nine_ops[2] = tree_sum;
    assign nine_ops[3] = tree_carry;
    assign nine_ops[4] = corr_sum_ext << 3;
    assign nine_ops[5] = corr_carry_ext << 3;
    assign nine_ops[6] = corr_sum_ext;
    assign nine_ops[7] = corr_carry_ext;
    assign nine_ops[8] = SumWidth'(31);

    dk_csa_comb #(
      .Operands (9),
      .Width    (SumWidth)
    ) u_nine (
      .operand_i (nine_ops),
      .sum_o     (head_sum_d[l]),
      .carry_o   (head_carry_d[l])
    );
  end

  // ==========================================================================
  // Candidates of the newest taps (c+15)
  // ==========================================================================

  // Lane l has taps 1 to l + Lanes on the previous vector and on the earlier
  // lanes of its own vector. Each candidate fixes their signs: the previous
  // vector by pattern (one bit per lane, 1 for -1) or all zero, the own lane 0
  // by a sign bit. Candidate index: own * (PrevCount) + previous.
  localparam int unsigned PrevCount = 2 ** Lanes + 1;
  localparam int unsigned CandCount = (Lanes == 2) ? 2 * PrevCount : PrevCount;
  localparam int unsigned SelWidth  = $clog2(CandCount);

  logic [Lanes-1:0][CandCount-1:0][SumWidth-1:0] cand_d;
  logic [Lanes-1:0][CandCount-1:0][SumWidth-1:0] cand_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_cand_lane
    localparam int unsigned NearTaps = l + Lanes;
    localparam int unsigned Cands    = (l > 0) ? 2 * PrevCount : PrevCount;

    for (genvar c = 0; c < CandCount; c++) begin : g_cand
      if (c < Cands) begin : g_used
        localparam int unsigned Prev = c % PrevCount;
        localparam int unsigned Own  = c / PrevCount;

        // -9 b s per tap as 8 y + y with y = -b s, ones of ~b gathered
        logic [SumWidth-1:0] ops [2 * NearTaps + 1];

        for (genvar k = 1; k <= NearTaps; k++) begin : g_tap
          localparam int Sign = (k <= l) ? ((Own != 0) ? -1 : 1)
                              : (Prev == 2 ** Lanes) ? 0
                              : (((Prev >> (Lanes + l - k)) & 1) != 0) ? -1 : 1;
          logic [SumWidth-1:0] y;

          if (Sign == 0) begin : g_zero
            assign y = '0;
          end else if (Sign < 0) begin : g_minus
            assign y = SumWidth'($signed(filt[k]));
          end else begin : g_plus
            assign y = ~SumWidth'($signed(filt[k]));
          end

          assign ops[2*k-2] = y << 3;
          assign ops[2*k-1] = y;
        end

        function automatic int unsigned plus_count();
          int unsigned count;
          count = 0;
          for (int k = 1; k <= NearTaps; k++) begin
            if (k <= l) begin
              count += (Own == 0) ? 1 : 0;
            end else if (Prev != 2 ** Lanes) begin
              count += (((Prev >> (Lanes + l - k)) & 1) == 0) ? 1 : 0;
            end
          end
          return count;
        endfunction

        assign ops[2*NearTaps] = SumWidth'(9 * plus_count());

        logic [SumWidth-1:0] sum;
        logic [SumWidth-1:0] carry;

        dk_csa_comb #(
          .Operands (2 * NearTaps + 1),
          .Width    (SumWidth)
        ) u_csa (
          .operand_i (ops),
          .sum_o     (sum),
          .carry_o   (carry)
        );

        assign cand_d[l][c] = sum + carry;
      end else begin : g_unused
        assign cand_d[l][c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_sum_q   <= '0;
      head_carry_q <= '0;
      cand_q       <= '0;
    end else begin
      head_sum_q   <= head_sum_d;
      head_carry_q <= head_carry_d;
      cand_q       <= cand_d;
    end
  end

  // ==========================================================================
  // Summing point and PAM2 decisions (c+16)
  // ==========================================================================

  // q = sat12(floor((64 Yu - 9 T + 31) / 64)) = sat12(Yu - R) for each
  // candidate, with T split into the registered head and candidate terms;
  // the top bit flags a clamp
  function automatic logic [SoftWidth:0] point_of(input logic [UnfoldWidth-1:0] unfold,
                                                    input logic [SumWidth-1:0]    head_sum,
                                                    input logic [SumWidth-1:0]    head_carry,
                                                    input logic [SumWidth-1:0]    cand);
    logic [SumWidth-1:0] yu_ext;
    logic [SumWidth-1:0] part_sum;
    logic [SumWidth-1:0] part_carry;
    logic [SumWidth-7:0] level;

    yu_ext     = SumWidth'($signed(unfold)) << 6;
    part_sum   = yu_ext ^ head_sum ^ head_carry;
    part_carry = ((yu_ext & head_sum) | (yu_ext & head_carry) | (head_sum & head_carry)) << 1;
    level      = (SumWidth-6)'((part_sum + part_carry + cand) >> 6);
    return {sat_s_hit(wide_t'($signed(level)), SoftWidth),
            SoftWidth'(sat_s(wide_t'($signed(level)), SoftWidth))};
  endfunction

  logic                            active;
  logic [Lanes-1:0]                prev_neg;
  logic                            prev_zero;
  logic [SelWidth-1:0]             prev_sel;
  logic [Lanes-1:0][SoftWidth:0]   point;
  logic [Lanes-1:0][SoftWidth-1:0] soft_d;
  logic                            clamp_d;

  assign active    = ffe_valid_i && (ffe_mode_i == ModeTrain) && adapt_i.dfe_en;
  assign prev_zero = !hist_q[0].nz;

  for (genvar l = 0; l < Lanes; l++) begin : g_prev
    assign prev_neg[l] = hist_q[Lanes-1-l].neg;
  end

  assign prev_sel = prev_zero ? SelWidth'(2 ** Lanes) : SelWidth'(prev_neg);

  assign point[0] = point_of(ffe_unfold_i[0], head_sum_q[0], head_carry_q[0],
                             cand_q[0][prev_sel]);

  if (Lanes == 2) begin : g_point_two
    logic [SoftWidth:0] point_plus;
    logic [SoftWidth:0] point_minus;

    // lane 0 decides the sign of tap 1 of lane 1
    assign point_plus  = point_of(ffe_unfold_i[1], head_sum_q[1], head_carry_q[1],
                                  cand_q[1][prev_sel]);
    assign point_minus = point_of(ffe_unfold_i[1], head_sum_q[1], head_carry_q[1],
                                  cand_q[1][SelWidth'(PrevCount) + prev_sel]);
    assign point[1]    = point[0][SoftWidth-1] ? point_minus : point_plus;
    assign clamp_d     = active && (point[0][SoftWidth] || point[1][SoftWidth]);
  end else begin : g_point_one
    assign clamp_d     = active && point[0][SoftWidth];
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_decide
    assign soft_d[l]       = active ? point[l][SoftWidth-1:0] : ffe_soft_i[l];
    assign dec_sign[l].nz  = (ffe_mode_i != ModeData);
    assign dec_sign[l].neg = soft_d[l][SoftWidth-1] && (ffe_mode_i != ModeData);
  end

  // ==========================================================================
  // Update window flag
  // ==========================================================================

  logic in_window;

  dk_flag_window #(
    .Window (Window)
  ) u_flag_window (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (ctrl_i.flush),
    .valid_i   (arrive),
    .flagged_i (ffe_flags_i != '0),
    .window_o  (in_window)
  );

  // ==========================================================================
  // Summing-point register (c+17)
  // ==========================================================================

  tag_t                             tag17_q;
  tag_t                             tag18_q;
  logic [Lanes-1:0][SoftWidth-1:0]  soft_q;
  logic [Lanes-1:0][UnfoldWidth-1:0] unfold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag17_q  <= '0;
      tag18_q  <= '0;
      soft_q   <= '0;
      unfold_q <= '0;
    end else if (ctrl_i.flush) begin
      tag17_q <= '0;
      tag18_q <= '0;
    end else begin
      tag17_q.valid <= ffe_valid_i;
      tag18_q       <= tag17_q;
      if (ffe_valid_i) begin
        tag17_q.mode  <= ffe_mode_i;
        tag17_q.flags <= ffe_flags_i;
        tag17_q.clean <= !in_window;
        soft_q        <= soft_d;
        unfold_q      <= ffe_unfold_i;
      end
    end
  end

  assign sum_valid_o  = tag17_q.valid;
  assign sum_mode_o   = tag17_q.mode;
  assign sum_flags_o  = tag17_q.flags;
  assign sum_soft_o   = soft_q;
  assign sum_unfold_o = unfold_q;

  // ==========================================================================
  // Error products (c+17)
  // ==========================================================================

  // g = sum over lanes err * s for every sign pattern, indexed by the sign_t
  // bits of all lanes, lane 0 in the low bits
  logic signed [Lanes-1:0][ErrWidth-1:0] err;
  logic [Patterns-1:0][GradWidth-1:0]    grad_d;
  logic [Patterns-1:0][GradWidth-1:0]    grad_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_err
    assign err[l] = ErrWidth'($signed(soft_q[l]))
                  - (soft_q[l][SoftWidth-1] ? -Pam2Offset : Pam2Offset);
  end

  always_comb begin
    for (int t = 0; t < Patterns; t++) begin
      logic signed [GradWidth-1:0] g;
      g = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (((t >> (2 * l + 1)) & 1) != 0) begin
          g = ((t >> (2 * l)) & 1) != 0 ? g - GradWidth'($signed(err[l]))
                                        : g + GradWidth'($signed(err[l]));
        end
      end
      grad_d[t] = g;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grad_q <= '0;
    end else if (tag17_q.valid) begin
      grad_q <= grad_d;
    end
  end

  // ==========================================================================
  // LMS update (c+18)
  // ==========================================================================

  // rnd(64 g, Sd) is the floor shift plus bit Sd-1, which becomes the carry
  // into the tap add
  logic [Patterns-1:0][StepWidth-1:0] step;
  logic [Patterns-1:0]                step_round;
  logic [AdaptStepWidth-1:0]          shift;

  assign shift = adapt_i.dfe_shift;

  for (genvar t = 0; t < Patterns; t++) begin : g_step
    logic signed [StepWidth:0] halves;
    assign halves        = ($signed({grad_q[t], 7'b0})) >>> shift;
    assign step[t]       = StepWidth'(halves >>> 1);
    assign step_round[t] = halves[0];
  end

  logic upd;
  logic init;
  logic hist_lag;

  assign upd = tag18_q.valid && (tag18_q.mode == ModeTrain) && tag18_q.clean
               && adapt_i.dfe_upd && !ctrl_i.flush;
  assign init     = adapt_i.dfe_init;
  assign hist_lag = tag17_q.valid;

  logic [Taps-1:0][DfeCoefWidth-1:0] coef_d;
  logic [Taps-1:0]                   tap_sat;

  for (genvar k = 1; k <= Taps; k++) begin : g_upd
    logic [2*Lanes-1:0]          pattern;
    logic signed [DfeCoefWidth:0] total;
    logic [DfeCoefWidth-1:0]     next;
    logic                        hit;

    // s[n_l - k], with the next vector possibly already in the history
    for (genvar l = 0; l < Lanes; l++) begin : g_sign
      sign_t s;
      assign s = hist_lag ? hist_q[Lanes + Lanes - 1 - l + k] : hist_q[Lanes - 1 - l + k];
      assign pattern[2*l+1] = s.nz;
      assign pattern[2*l]   = s.neg;
    end

    assign total = (DfeCoefWidth + 1)'($signed(coef_q[k-1]))
                 + (DfeCoefWidth + 1)'($signed(step[pattern]))
                 + (DfeCoefWidth + 1)'(step_round[pattern]);
    assign hit   = sat_s_hit(wide_t'(total), DfeCoefWidth);
    assign next  = DfeCoefWidth'(sat_s(wide_t'(total), DfeCoefWidth));

    logic bus_hit;
    assign bus_hit = bus_write && (bus_index == IndexWidth'(k - 1));

    always_comb begin
      if (bus_hit) begin
        coef_d[k-1] = bus_wdata;
      end else if (init && train_i.preset) begin
        coef_d[k-1] = preset_q[k-1];
      end else if (init) begin
        coef_d[k-1] = '0;
      end else if (upd) begin
        coef_d[k-1] = next;
      end else begin
        coef_d[k-1] = coef_q[k-1];
      end
    end

    // reported even when a bus write or the initialization wins
    assign tap_sat[k-1] = upd && hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else begin
      coef_q <= coef_d;
    end
  end

  // summing-point clamps travel with their vector to the port cycle (c+20)
  localparam int unsigned ClampDepth = RxLatency - FfeLatency - 1;

  logic [ClampDepth-1:0] clamp_q;
  logic                  sat_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_q <= '0;
    end else if (ctrl_i.flush) begin
      clamp_q <= '0;
    end else begin
      clamp_q <= {clamp_q[ClampDepth-2:0], clamp_d};
    end
  end

  // The event leaves from its register. A clamp loaded in the flush cycle
  // belongs to a vector the flush kills and is masked here, and an event
  // falling in the flush cycle is dropped by the register file.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_evt_q <= 1'b0;
    end else begin
      sat_evt_q <= |tap_sat || (clamp_q[ClampDepth-1] && !ctrl_i.flush);
    end
  end

  assign sat_evt_o = sat_evt_q;

  // ==========================================================================
  // Cursor gain over blocks of unflagged TRAIN symbols (c+17, c+18)
  // ==========================================================================

  localparam int unsigned BlockSymbols = 16384;
  localparam int unsigned BlockShift   = $clog2(BlockSymbols);
  localparam int unsigned TermWidth    = UnfoldWidth + Lanes;
  localparam int unsigned GainSumWidth = UnfoldWidth + BlockShift + 1;
  localparam int unsigned MeanWidth    = GainSumWidth - BlockShift;

  logic signed [TermWidth-1:0] term_d;
  logic signed [TermWidth-1:0] term_q;
  logic                        term_valid_q;
  logic                        term_train_q;
  logic                        term_clean_q;

  // s Yu is Yu or -Yu by the sign of the decided value
  always_comb begin
    term_d = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (soft_q[l][SoftWidth-1]) begin
        term_d -= TermWidth'($signed(unfold_q[l]));
      end else begin
        term_d += TermWidth'($signed(unfold_q[l]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q       <= '0;
      term_valid_q <= 1'b0;
      term_train_q <= 1'b0;
      term_clean_q <= 1'b0;
    end else if (ctrl_i.flush) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= tag17_q.valid;
      if (tag17_q.valid) begin
        term_q       <= term_d;
        term_train_q <= tag17_q.mode == ModeTrain;
        term_clean_q <= tag17_q.flags == '0;
      end
    end
  end

  logic [BlockShift-1:0]          block_count_q;
  logic signed [GainSumWidth-1:0] block_sum_q;
  logic signed [GainSumWidth-1:0] block_next;
  logic signed [MeanWidth-1:0]    block_mean;
  logic                           block_done;
  logic [GuardGainWidth-1:0]      gain_q;

  assign block_next = block_sum_q + GainSumWidth'(term_q);
  assign block_mean = MeanWidth'(block_next >>> BlockShift);
  assign block_done = block_count_q == BlockShift'(BlockSymbols - Lanes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      block_sum_q   <= '0;
      gain_q        <= '0;
    end else if (ctrl_i.flush || (term_valid_q && !term_train_q)) begin
      block_count_q <= '0;
      block_sum_q   <= '0;
      gain_q        <= '0;
    end else if (term_valid_q && term_clean_q) begin
      if (block_done) begin
        block_count_q <= '0;
        block_sum_q   <= '0;
        gain_q        <= GuardGainWidth'(sat_s(wide_t'(block_mean), GuardGainWidth));
      end else begin
        block_count_q <= block_count_q + BlockShift'(Lanes);
        block_sum_q   <= block_next;
      end
    end
  end

  assign gain_o = gain_q;

  logic unused_inputs;
  assign unused_inputs = ^{train_i.ffe_pc, ctrl_i.strobe, ctrl_i.rate, ctrl_i.mode, adapt_i,
                           tag18_q.flags};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The reset also disables the properties, which Verilator reads as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_latency, sum_valid_o |-> $past(ffe_valid_i), clk_i, rst_ni)
  `DK_ASSERT(a_data_known, sum_valid_o |-> !$isunknown({sum_mode_o, sum_flags_o, sum_soft_o,
             sum_unfold_o}), clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_valid_known, sum_valid_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_sat_known, sat_evt_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_coef_known, filt_o, clk_i, rst_ni)

  // the summing point only differs from the FFE value in TRAIN with the DFE on
  `DK_ASSERT(a_bypass_exact, ffe_valid_i && !active && !ctrl_i.flush |=> (sum_soft_o
             == $past(ffe_soft_i)), clk_i, rst_ni)

  // taps hold on an update whose window is flagged
  `DK_ASSERT(a_flagged_update_holds,
             tag18_q.valid && !tag18_q.clean && !bus_write && !init |=> (coef_q == $past(coef_q)),
             clk_i, rst_ni)
  `DK_ASSERT(a_update_needs_enable, upd |-> adapt_i.dfe_upd && !ctrl_i.flush,
             clk_i, rst_ni)
  `DK_ASSERT(a_history_cleared, ctrl_i.flush |=> (hist_q == '0), clk_i, rst_ni)
  `DK_ASSERT(a_preset_holds, !preset_write |=> (preset_q == $past(preset_q)), clk_i, rst_ni)
  `DK_ASSERT(a_preset_init, init && train_i.preset && !bus_write |=> (coef_q == $past(preset_q)),
             clk_i, rst_ni)
  `DK_ASSERT(a_b1_preset_latch, preset_start |=> (b1_preset_o == $past(
             preset_q[0][DfeCoefWidth-1 -: DfeFiltWidth])), clk_i, rst_ni)
  `DK_ASSERT(a_b1_preset_holds, !preset_start |=> (b1_preset_o == $past(b1_preset_o)), clk_i,
             rst_ni)
  `DK_ASSERT(a_gain_cleared, ctrl_i.flush |=> (gain_o == '0), clk_i, rst_ni)
  `DK_ASSERT(a_block_symbols, (32'(block_count_q) % Lanes) == 0, clk_i, rst_ni)
  `DK_ASSERT(a_data_signs_zero, arrive && (ffe_mode_i == ModeData) |=> (hist_q[Lanes-1:0] == '0),
             clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

  // the last lane needs one tap beyond its newest taps, and the bus map and
  // the export hold no more than the full count
  if ((Taps < 2 * Lanes) || (Taps > DfeTaps)) begin : g_taps_check
    $error("dk_dfe: the tap count must lie between twice the lane count and %0d", DfeTaps);
  end

endmodule
