// ============================================================================
// dk_diag.sv : cable diagnostics from the echo taps
// ============================================================================

`include "dk_assert.svh"

module dk_diag
  import dk_pkg::*;
  import dk_diag_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic clk_i,
  // assertions disable on the reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // abort causes
  input ctrl_t ctrl_i,
  input logic  rb_start_i,

  // settings and start from dk_regs
  input diag_cfg_t cfg_i,

  // reads through dk_ckpt
  output cbus_rd_req_t req_o,
  output logic         flush_o,
  input  logic         ready_i,
  input  cbus_rd_rsp_t rsp_i,

  // results, status and events to dk_regs
  output diag_result_t [NumPairs-1:0] result_o,
  output diag_status_t                status_o,
  output diag_evt_t                   evt_o
);

  localparam int unsigned EchoTaps = echo_taps_of(ApBuild);
  localparam int unsigned CountWidth = $clog2(DiagMaxOutstanding + 1);
  localparam int unsigned PosWidth = 11;  // signed tap positions
  localparam int unsigned ProdWidth = 2 * DiagThWidth;
  localparam int unsigned DistProd = DiagOffsetWidth + DiagScaleWidth;

  localparam logic [DiagIndexWidth-1:0] LastTap = DiagIndexWidth'(EchoTaps - 1);
  localparam logic [9:0] GaOffset = 10'h240;

  typedef enum logic [2:0] {
    StIdle,
    StHead,    // GA and hybrid window reads
    StOrigin,  // waiting for the origin and the scaled thresholds
    StScan,    // scanned tap reads
    StFinish   // last answers through the pipeline
  } state_e;

  // ==========================================================================
  // Signals
  // ==========================================================================

  state_e                                                    state_q;
  logic                                                      busy_q;
  logic                                                      aborted_q;
  logic           [       NumPairs-1:0]                      left_q;
  logic           [                1:0]                      pair_q;
  logic                                                      polarity_q;
  diag_rate_cfg_t                                            set_q;
  mode_e                                                     mode_q;
  logic                                                      flush_q;
  diag_evt_t                                                 evt_q;
  diag_result_t   [       NumPairs-1:0]                      result_q;

  logic                                                      req_valid_q;
  logic           [  CbusAddrWidth-1:0]                      req_addr_q;
  logic                                                      req_ga_q;
  logic           [ DiagIndexWidth-1:0]                      req_tap_q;
  logic           [ DiagIndexWidth-1:0]                      req_end_q;
  logic                                                      req_more_q;
  logic           [     CountWidth-1:0]                      count_q;

  logic           [ DiagIndexWidth-1:0]                      rsp_tap_q;
  logic                                                      rsp_ga_q;

  logic           [    DiagGaWidth-1:0]                      ga_q;
  logic                                                      mul_run_q;
  logic           [                3:0]                      mul_index_q;
  logic                                                      prod_valid_q;
  logic           [                3:0]                      prod_index_q;
  logic           [      ProdWidth-1:0]                      prod_q;
  logic           [ 2*DiagSegments-1:0][DiagScaledWidth-1:0] scaled_q;
  logic                                                      scaled_ready_q;

  logic                                                      win_valid_q;
  logic                                                      win_last_q;
  logic           [   DiagHybWidth-1:0]                      win_tap_q;
  logic           [   DiagTapWidth-1:0]                      win_val_q;
  logic           [   DiagTapWidth-1:0]                      win_mag_q;
  logic                                                      best_any_q;
  logic                                                      best_done_q;
  logic           [   DiagHybWidth-1:0]                      best_tap_q;
  logic           [   DiagTapWidth-1:0]                      best_val_q;
  logic           [   DiagTapWidth-1:0]                      best_mag_q;

  logic signed    [       PosWidth-1:0]                      origin_q;
  logic           [ DiagIndexWidth-1:0]                      first_q;

  logic                                                      tap_valid_q;
  logic                                                      tap_last_q;
  logic                                                      tap_first_q;
  logic           [ DiagIndexWidth-1:0]                      tap_index_q;
  logic           [DiagOffsetWidth-1:0]                      tap_offset_q;
  logic           [                2:0]                      tap_seg_q;
  logic           [   DiagTapWidth-1:0]                      tap_val_q;
  logic           [   DiagTapWidth-1:0]                      tap_mag_q;

  logic                                                      cmp_valid_q;
  logic                                                      cmp_last_q;
  logic                                                      cmp_first_q;
  logic                                                      cmp_above_q;
  logic                                                      cmp_big_q;
  logic           [ DiagIndexWidth-1:0]                      cmp_index_q;
  logic           [DiagOffsetWidth-1:0]                      cmp_offset_q;
  logic           [   DiagTapWidth-1:0]                      cmp_val_q;
  logic           [   DiagTapWidth-1:0]                      cmp_mag_q;

  logic                                                      run_on_q;
  logic                                                      run_found_q;
  logic                                                      run_cut_q;
  logic                                                      run_tail_q;
  logic                                                      run_big_q;
  logic           [ DiagIndexWidth-1:0]                      run_index_q;
  logic           [DiagOffsetWidth-1:0]                      run_offset_q;
  logic           [   DiagTapWidth-1:0]                      run_val_q;
  logic           [   DiagTapWidth-1:0]                      run_mag_q;
  logic                                                      run_last_q;

  logic                                                      fin_valid_q;
  diag_class_e                                               fin_class_q;
  logic           [       DistProd-1:0]                      fin_prod_q;
  logic                                                      empty_q;

  // ==========================================================================
  // Control decode
  // ==========================================================================

  logic                                                      abort;
  logic                                                      stop;
  logic                                                      start;
  logic                                                      take;
  logic                                                      accept;
  logic                                                      req_last;
  logic                                                      answer;
  logic                                                      result_write;
  logic                                                      no_scan;
  logic                                                      origin_go;
  logic           [       NumPairs-1:0]                      left_after;
  logic                                                      scan_end;
  logic           [       NumPairs-1:0]                      abort_pairs;

  assign abort        = ctrl_i.flush || (ctrl_i.mode != mode_q) || rb_start_i;
  assign stop         = abort;
  assign start        = cfg_i.start;
  assign take         = start && !busy_q;
  assign accept       = req_valid_q && ready_i;
  assign req_last     = !req_ga_q && (req_tap_q == req_end_q);
  assign answer       = rsp_i.valid && !flush_q && busy_q;

  // pair result of this cycle
  assign result_write = fin_valid_q || empty_q;

  // rate set of the current rate
  logic [1:0] rate_sel;

  assign rate_sel = (ctrl_i.rate == Rate5G) ? 2'd1 : (ctrl_i.rate == Rate2G5) ? 2'd2 : 2'd0;

  function automatic logic [1:0] lowest(input logic [NumPairs-1:0] mask);
    logic [1:0] index;
    index = '0;
    for (int p = NumPairs - 1; p >= 0; p--) begin
      if (mask[p]) begin
        index = 2'(p);
      end
    end
    return index;
  endfunction

  function automatic logic [CbusAddrWidth-1:0] tap_addr(input logic [1:0] pair,
                                                        input logic [9:0] offset);
    return CbusAddrWidth'(CbusPairStride * pair) + CbusAddrWidth'(offset);
  endfunction

  // ==========================================================================
  // Origin
  // ==========================================================================

  logic signed [      PosWidth-1:0] origin;
  logic signed [      PosWidth-1:0] first_pos;
  logic        [DiagIndexWidth-1:0] first_tap;

  assign origin    = $signed(PosWidth'(best_tap_q)) + PosWidth'($signed(set_q.cal));
  assign first_pos = origin + $signed(PosWidth'(set_q.skip));
  assign first_tap = (first_pos < 0) ? '0 : DiagIndexWidth'(first_pos);
  assign no_scan   = first_pos > $signed(PosWidth'(LastTap));

  // The first scanned read waits for both the origin and the thresholds, so
  // it goes out in max(w + 3, g + 17).
  assign origin_go = best_done_q && (scaled_ready_q || (mul_run_q && mul_index_q == 4'd15));

  // ==========================================================================
  // Scan sequence
  // ==========================================================================

  assign left_after = left_q & ~(4'b1 << pair_q);
  assign scan_end   = result_write && (left_after == '0);

  always_comb begin
    abort_pairs = '0;
    if (take) begin
      abort_pairs = cfg_i.pairs;
    end else if (busy_q) begin
      abort_pairs = result_write ? left_after : left_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      busy_q     <= 1'b0;
      aborted_q  <= 1'b0;
      left_q     <= '0;
      pair_q     <= '0;
      polarity_q <= 1'b0;
      mode_q     <= ModeOff;
      flush_q    <= 1'b0;
      evt_q      <= '0;
    end else begin
      mode_q      <= ctrl_i.mode;
      flush_q     <= abort;
      evt_q.error <= start && busy_q;
      evt_q.done  <= 1'b0;

      if (take) begin
        aborted_q  <= 1'b0;
        left_q     <= cfg_i.pairs;
        pair_q     <= lowest(cfg_i.pairs);
        polarity_q <= cfg_i.polarity;
        if (abort || cfg_i.pairs == '0) begin
          state_q    <= StIdle;
          pair_q     <= '0;
          evt_q.done <= 1'b1;
          aborted_q  <= abort && (cfg_i.pairs != '0);
          left_q     <= '0;
        end else begin
          state_q <= StHead;
          busy_q  <= 1'b1;
        end
      end else if (busy_q && abort && !scan_end) begin
        state_q    <= StIdle;
        busy_q     <= 1'b0;
        aborted_q  <= 1'b1;
        left_q     <= '0;
        pair_q     <= '0;
        evt_q.done <= 1'b1;
      end else if (result_write) begin
        left_q <= left_after;
        if (left_after == '0) begin
          state_q    <= StIdle;
          busy_q     <= 1'b0;
          pair_q     <= '0;
          evt_q.done <= 1'b1;
        end else begin
          state_q <= StHead;
          pair_q  <= lowest(left_after);
        end
      end else if (state_q == StOrigin && origin_go) begin
        state_q <= no_scan ? StFinish : StScan;
      end else if (state_q == StHead && accept && req_last) begin
        state_q <= StOrigin;
      end else if (state_q == StScan && accept && req_last) begin
        state_q <= StFinish;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  // The request register is loaded one cycle ahead, so req_o leaves from a
  // register. A read is presented only while fewer than DiagMaxOutstanding
  // reads are unanswered.
  logic [  CountWidth-1:0] count_d;
  logic                    head_start;
  logic [DiagHybWidth-1:0] head_first;
  logic [DiagHybWidth-1:0] head_last;
  logic [             1:0] head_pair;
  logic [DiagHybWidth-1:0] head_window;

  // a pair begins with its GA read, from the new settings on a start
  assign head_start = (take && !abort && cfg_i.pairs != '0) ||
                      (busy_q && !abort && result_write && left_after != '0);
  assign head_first = take ? cfg_i.rate[rate_sel].hyb_first : set_q.hyb_first;
  assign head_window = take ? cfg_i.rate[rate_sel].hyb_last : set_q.hyb_last;
  assign head_last = (head_window > head_first) ? head_window : head_first;
  assign head_pair = take ? lowest(cfg_i.pairs) : lowest(left_after);

  always_comb begin
    count_d = count_q;
    if (flush_q) begin
      count_d = '0;
    end else begin
      count_d = count_q + CountWidth'(accept) - CountWidth'(answer);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= '0;
      req_ga_q    <= 1'b0;
      req_tap_q   <= '0;
      req_end_q   <= '0;
      req_more_q  <= 1'b0;
      count_q     <= '0;
    end else begin
      count_q <= count_d;

      if (stop) begin
        req_valid_q <= 1'b0;
        req_more_q  <= 1'b0;
      end else if (head_start) begin
        req_ga_q    <= 1'b1;
        req_tap_q   <= DiagIndexWidth'(head_first);
        req_end_q   <= DiagIndexWidth'(head_last);
        req_addr_q  <= tap_addr(head_pair, GaOffset);
        req_more_q  <= 1'b1;
        req_valid_q <= 1'b1;
      end else if (state_q == StOrigin && origin_go && !no_scan) begin
        req_ga_q    <= 1'b0;
        req_tap_q   <= first_tap;
        req_end_q   <= LastTap;
        req_addr_q  <= tap_addr(pair_q, 10'(first_tap));
        req_more_q  <= 1'b1;
        req_valid_q <= 1'b1;
      end else begin
        if (accept) begin
          if (req_last) begin
            req_more_q <= 1'b0;
          end else if (req_ga_q) begin
            req_ga_q   <= 1'b0;
            req_addr_q <= tap_addr(pair_q, 10'(req_tap_q));
          end else begin
            req_tap_q  <= req_tap_q + 1'b1;
            req_addr_q <= tap_addr(pair_q, 10'(req_tap_q + 1'b1));
          end
        end
        req_valid_q <= (accept ? !req_last : req_more_q) &&
                       (count_d < CountWidth'(DiagMaxOutstanding));
      end
    end
  end

  assign req_o.valid = req_valid_q;
  assign req_o.addr  = req_addr_q;
  assign flush_o     = flush_q;

  // settings of the current rate, taken at the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
    end else if (take) begin
      set_q <= cfg_i.rate[rate_sel];
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================

  // Answers arrive in order: GA, the window taps, then after a gap the
  // scanned taps. rsp_tap_q is the tap of the next answer.
  logic [DiagTapWidth-1:0] rsp_val;
  logic [DiagTapWidth-1:0] rsp_mag;
  logic                    head_answer;
  logic                    scan_answer;

  assign rsp_val     = rsp_i.rdata[25:8];
  assign rsp_mag     = rsp_val[DiagTapWidth-1] ? DiagTapWidth'(-rsp_val) : rsp_val;
  assign head_answer = answer && (state_q == StHead || state_q == StOrigin);
  assign scan_answer = answer && (state_q == StScan || state_q == StFinish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ga_q  <= 1'b0;
      rsp_tap_q <= '0;
      ga_q      <= '0;
    end else begin
      if (head_start) begin
        rsp_ga_q  <= 1'b1;
        rsp_tap_q <= DiagIndexWidth'(head_first);
      end else if (state_q == StOrigin && origin_go) begin
        rsp_tap_q <= first_tap;
      end else if (head_answer && rsp_ga_q) begin
        rsp_ga_q <= 1'b0;
        ga_q     <= rsp_i.rdata[DiagGaWidth-1:0];
      end else if (head_answer || scan_answer) begin
        rsp_tap_q <= rsp_tap_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Threshold scaling
  // ==========================================================================

  // One product per cycle for the 16 thresholds: mismatch 0 to 7, then
  // fault 0 to 7, each rounded in the next stage.
  logic [DiagThWidth-1:0] th_raw;
  logic                   ga_answer;

  assign ga_answer = head_answer && rsp_ga_q;
  assign th_raw = mul_index_q[3] ? set_q.fault[mul_index_q[2:0]] : set_q.mismatch[mul_index_q[2:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_run_q      <= 1'b0;
      mul_index_q    <= '0;
      prod_valid_q   <= 1'b0;
      prod_index_q   <= '0;
      prod_q         <= '0;
      scaled_q       <= '0;
      scaled_ready_q <= 1'b0;
    end else begin
      prod_valid_q <= mul_run_q && busy_q;
      prod_index_q <= mul_index_q;
      if (mul_run_q) begin
        prod_q <= ProdWidth'(th_raw) * ProdWidth'(ga_q[DiagGaWidth-1:8]);
      end
      if (prod_valid_q) begin
        scaled_q[prod_index_q] <= DiagScaledWidth'((prod_q + ProdWidth'(2048)) >> 12);
      end

      if (ga_answer) begin
        mul_run_q      <= 1'b1;
        mul_index_q    <= '0;
        scaled_ready_q <= 1'b0;
      end else if (mul_run_q) begin
        mul_index_q <= mul_index_q + 1'b1;
        if (mul_index_q == 4'd15) begin
          mul_run_q      <= 1'b0;
          scaled_ready_q <= 1'b1;
        end
      end
      if (stop || head_start) begin
        mul_run_q      <= 1'b0;
        scaled_ready_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Hybrid peak
  // ==========================================================================

  logic [DiagHybWidth-1:0] window_last;

  assign window_last = (set_q.hyb_last > set_q.hyb_first) ? set_q.hyb_last : set_q.hyb_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_last_q  <= 1'b0;
      win_tap_q   <= '0;
      win_val_q   <= '0;
      win_mag_q   <= '0;
      best_any_q  <= 1'b0;
      best_done_q <= 1'b0;
      best_tap_q  <= '0;
      best_val_q  <= '0;
      best_mag_q  <= '0;
    end else begin
      win_valid_q <= head_answer && !rsp_ga_q && !stop;
      win_last_q  <= rsp_tap_q == DiagIndexWidth'(window_last);
      win_tap_q   <= DiagHybWidth'(rsp_tap_q);
      win_val_q   <= rsp_val;
      win_mag_q   <= rsp_mag;

      // strictly larger wins, so a tie keeps the lower tap
      if (win_valid_q && (!best_any_q || win_mag_q > best_mag_q)) begin
        best_tap_q <= win_tap_q;
        best_val_q <= win_val_q;
        best_mag_q <= win_mag_q;
      end
      if (win_valid_q) begin
        best_any_q <= 1'b1;
      end
      if (win_valid_q && win_last_q) begin
        best_done_q <= 1'b1;
      end

      if (stop || head_start) begin
        win_valid_q <= 1'b0;
        best_any_q  <= 1'b0;
        best_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q <= '0;
      first_q  <= '0;
    end else if (state_q == StOrigin && origin_go) begin
      origin_q <= origin;
      first_q  <= first_tap;
    end
  end

  // ==========================================================================
  // Tap stage and compare
  // ==========================================================================

  logic signed [       PosWidth-1:0] offset_pos;
  logic        [DiagOffsetWidth-1:0] offset;
  logic        [DiagOffsetWidth-1:0] offset_seg;
  logic        [DiagScaledWidth-1:0] mismatch_th;
  logic        [DiagScaledWidth-1:0] fault_th;

  assign offset_pos  = PosWidth'(rsp_tap_q) - origin_q;
  assign offset      = DiagOffsetWidth'(offset_pos);
  assign offset_seg  = offset >> set_q.seg_shift;

  assign mismatch_th = scaled_q[{1'b0, tap_seg_q}];
  assign fault_th    = scaled_q[{1'b1, tap_seg_q}];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q  <= 1'b0;
      tap_last_q   <= 1'b0;
      tap_first_q  <= 1'b0;
      tap_index_q  <= '0;
      tap_offset_q <= '0;
      tap_seg_q    <= '0;
      tap_val_q    <= '0;
      tap_mag_q    <= '0;
      cmp_valid_q  <= 1'b0;
      cmp_last_q   <= 1'b0;
      cmp_first_q  <= 1'b0;
      cmp_above_q  <= 1'b0;
      cmp_big_q    <= 1'b0;
      cmp_index_q  <= '0;
      cmp_offset_q <= '0;
      cmp_val_q    <= '0;
      cmp_mag_q    <= '0;
    end else begin
      tap_valid_q  <= scan_answer && !stop;
      tap_last_q   <= rsp_tap_q == LastTap;
      tap_first_q  <= rsp_tap_q == first_q;
      tap_index_q  <= rsp_tap_q;
      tap_offset_q <= offset;
      tap_seg_q    <= (offset_seg > DiagOffsetWidth'(7)) ? 3'd7 : 3'(offset_seg);
      tap_val_q    <= rsp_val;
      tap_mag_q    <= rsp_mag;

      cmp_valid_q  <= tap_valid_q && !stop;
      cmp_last_q   <= tap_last_q;
      cmp_first_q  <= tap_first_q;
      cmp_above_q  <= DiagScaledWidth'(tap_mag_q) > mismatch_th;
      cmp_big_q    <= DiagScaledWidth'(tap_mag_q) > fault_th;
      cmp_index_q  <= tap_index_q;
      cmp_offset_q <= tap_offset_q;
      cmp_val_q    <= tap_val_q;
      cmp_mag_q    <= tap_mag_q;
    end
  end

  // ==========================================================================
  // First run and its peak
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_on_q     <= 1'b0;
      run_found_q  <= 1'b0;
      run_cut_q    <= 1'b0;
      run_tail_q   <= 1'b0;
      run_big_q    <= 1'b0;
      run_index_q  <= '0;
      run_offset_q <= '0;
      run_val_q    <= '0;
      run_mag_q    <= '0;
      run_last_q   <= 1'b0;
    end else begin
      run_last_q <= cmp_valid_q && cmp_last_q && !stop;

      if (cmp_valid_q) begin
        if (!run_found_q && cmp_above_q) begin
          run_on_q     <= 1'b1;
          run_found_q  <= 1'b1;
          run_tail_q   <= cmp_first_q;
          run_cut_q    <= cmp_last_q;
          run_big_q    <= cmp_big_q;
          run_index_q  <= cmp_index_q;
          run_offset_q <= cmp_offset_q;
          run_val_q    <= cmp_val_q;
          run_mag_q    <= cmp_mag_q;
        end else if (run_on_q && cmp_above_q) begin
          run_cut_q <= cmp_last_q;
          if (cmp_mag_q > run_mag_q) begin
            run_big_q    <= cmp_big_q;
            run_index_q  <= cmp_index_q;
            run_offset_q <= cmp_offset_q;
            run_val_q    <= cmp_val_q;
            run_mag_q    <= cmp_mag_q;
          end
        end else if (run_on_q) begin
          run_on_q <= 1'b0;
        end
      end

      if (stop || head_start) begin
        run_on_q    <= 1'b0;
        run_found_q <= 1'b0;
        run_cut_q   <= 1'b0;
        run_tail_q  <= 1'b0;
        run_last_q  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Class and distance
  // ==========================================================================

  logic neg;

  assign neg = run_val_q[DiagTapWidth-1] ^ polarity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
      fin_class_q <= ClassNone;
      fin_prod_q  <= '0;
      empty_q     <= 1'b0;
    end else begin
      // no tap to scan: the result follows one cycle after the origin
      empty_q     <= state_q == StOrigin && origin_go && no_scan && !stop;
      fin_valid_q <= run_last_q && !stop;
      fin_prod_q  <= DistProd'(run_offset_q) * DistProd'(set_q.scale);
      if (!run_found_q) begin
        fin_class_q <= ClassNoReflection;
      end else if (run_big_q) begin
        fin_class_q <= neg ? ClassShort : ClassOpen;
      end else begin
        fin_class_q <= neg ? ClassLowZ : ClassHighZ;
      end
    end
  end

  // ==========================================================================
  // Result registers
  // ==========================================================================

  logic         [     DistProd-1:0] dist_round;
  logic         [DiagDistWidth-1:0] distance;
  diag_result_t                     normal;

  assign dist_round = (fin_prod_q + DistProd'(128)) >> 8;
  assign distance   = (dist_round > DistProd'({DiagDistWidth{1'b1}})) ? '1 :
                                                                        DiagDistWidth'(dist_round);

  always_comb begin
    normal         = '0;
    normal.hyb_tap = best_tap_q;
    normal.hyb     = best_val_q;
    normal.ga      = ga_q;
    if (!fin_valid_q) begin
      normal.cls = ClassNoReflection;
    end else begin
      normal.cls = fin_class_q;
      if (fin_class_q != ClassNoReflection) begin
        normal.cut = run_cut_q;
        normal.tail = run_tail_q;
        normal.tap = run_index_q;
        normal.distance = distance;
        normal.peak = run_val_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (abort && abort_pairs[p]) begin
          result_q[p]     <= '0;
          result_q[p].cls <= ClassAborted;
        end else if (busy_q && result_write && pair_q == 2'(p)) begin
          result_q[p] <= normal;
        end
      end
    end
  end

  logic unused_ctrl;
  assign unused_ctrl      = ctrl_i.strobe;

  assign result_o         = result_q;
  assign status_o.busy    = busy_q;
  assign status_o.pair    = pair_q;
  assign status_o.aborted = aborted_q;
  assign evt_o            = evt_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The assertion macros sample the reset as data in disable iff.
  /* verilator lint_off SYNCASYNCNET */
  `DK_ASSERT(a_req_held, (req_o.valid && !ready_i && !stop) |=> (req_o.valid && $stable(req_o.addr)
                         ), clk_i, rst_ni)
  `DK_ASSERT(a_outstanding_bound, count_q <= CountWidth'(DiagMaxOutstanding), clk_i, rst_ni)
  `DK_ASSERT(a_answer_expected, (rsp_i.valid && !flush_q) |-> (count_q != '0), clk_i, rst_ni)
  `DK_ASSERT(a_no_read_in_flush, flush_o |-> !req_o.valid, clk_i, rst_ni)
  `DK_ASSERT(a_idle_quiet, !busy_q |-> !req_o.valid, clk_i, rst_ni)
  `DK_ASSERT(a_pair_selected, busy_q |-> left_q[pair_q], clk_i, rst_ni)
  `DK_ASSERT(a_pair_idle, !busy_q |-> (pair_q == 2'd0), clk_i, rst_ni)
  `DK_ASSERT(a_echo_range,
             req_o.valid |-> (req_o.addr[9:0] < 10'(EchoTaps) || req_o.addr[9:0] == GaOffset),
             clk_i, rst_ni)
  `DK_ASSERT(a_offset_positive, (scan_answer && state_q != StIdle) |-> (offset_pos >= 0), clk_i,
             rst_ni)
  `DK_ASSERT(a_thresholds_ready, tap_valid_q |-> scaled_ready_q, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_req_valid_known, req_o.valid, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_flush_known, flush_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
