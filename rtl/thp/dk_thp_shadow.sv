// ============================================================================
// dk_thp_shadow.sv : precoder shadow set, load stream and bus holder
// ============================================================================

`include "dk_assert.svh"

module dk_thp_shadow
  import dk_pkg::*;
(
  input  logic                                             clk_i,
  // the assertion macros also sample the reset, in disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                             rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // load stream word transferred this cycle
  input  logic                                             ld_accept_i,
  input  logic [1:0]                                       ld_pair_i,
  input  logic [5:0]                                       ld_tap_i,
  input  logic [ThpCoefWidth-1:0]                          ld_coef_i,
  input  logic                                             ld_last_i,
  output logic                                             ld_error_o,
  output logic                                             bus_limit_o,

  // coefficient bus
  input  cbus_req_t                                        cbus_req_i,
  output cbus_rsp_t                                        cbus_rsp_o,

  // shadow set and its state per pair
  output logic [NumPairs-1:0][ThpTaps:1][ThpCoefWidth-1:0] shadow_o,
  output logic [NumPairs-1:0]                              change_o,
  output logic [NumPairs-1:0]                              ready_o
);

  localparam int unsigned TapWidth = 6;
  localparam int unsigned AgeWidth = $clog2(ThpReadyDelay + 1);

  localparam logic signed [ThpCoefWidth-1:0] B1Max = 16'sd16383;

  logic [NumPairs-1:0][ThpTaps:1][ThpCoefWidth-1:0] coef_q;
  logic [NumPairs-1:0][ThpTaps:1]                   valid_q;

  // ==========================================================================
  // Load stream checks
  // ==========================================================================

  logic                       new_set_q;
  logic [NumPairs-1:0][ThpTaps:1] valid_base;
  logic                       tap_range;
  logic                       b1_range;
  logic                       duplicate;
  logic                       ld_write;

  // the first word of a set clears every valid bit before its own checks
  assign valid_base = (ld_accept_i && new_set_q) ? '0 : valid_q;

  assign tap_range = (ld_tap_i >= TapWidth'(1)) && (ld_tap_i <= TapWidth'(ThpTaps));
  assign b1_range  = (ld_tap_i != TapWidth'(1))
                  || ($signed(ld_coef_i) >= -B1Max && $signed(ld_coef_i) <= B1Max);
  assign duplicate = tap_range && valid_base[ld_pair_i][ld_tap_i];

  assign ld_error_o = ld_accept_i && !(tap_range && b1_range && !duplicate);
  assign ld_write   = ld_accept_i && tap_range && b1_range && !duplicate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_set_q <= 1'b1;
    end else if (ld_accept_i) begin
      new_set_q <= ld_last_i;
    end
  end

  // ==========================================================================
  // Coefficient bus
  // ==========================================================================

  // words p * 0x400 + 0x200 + k, k = 1 .. 48, indexed by pair and tap
  localparam int unsigned BusWords = NumPairs * (1 << TapWidth);

  logic                        bus_hit;
  logic [$clog2(BusWords)-1:0] bus_index;
  logic                        bus_write;
  logic [$clog2(BusWords)-1:0] bus_word;
  logic [ThpCoefWidth-1:0]     bus_wdata;
  logic [ThpCoefWidth-1:0]     bus_rword;
  logic [1:0]                  bus_pair;
  logic [TapWidth-1:0]         bus_tap;
  logic                        bus_high;
  logic                        bus_low;
  logic [ThpCoefWidth-1:0]     bus_coef;

  assign bus_hit = (cbus_req_i.addr[CbusAddrWidth-1] == 1'b0)
                && (cbus_req_i.addr[9:6] == CbusThpBase[9:6])
                && (cbus_req_i.addr[5:0] >= TapWidth'(1))
                && (cbus_req_i.addr[5:0] <= TapWidth'(ThpTaps));
  assign bus_index = {cbus_req_i.addr[11:10], cbus_req_i.addr[5:0]};

  dk_cbus_port #(
    .Words     (BusWords),
    .DataWidth (ThpCoefWidth),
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

  assign bus_pair = bus_word[TapWidth +: 2];
  assign bus_tap  = bus_word[TapWidth-1:0];

  // tap 1 limited to the load stream's range, |B1| <= 16383
  assign bus_high = (bus_tap == TapWidth'(1)) && ($signed(bus_wdata) > B1Max);
  assign bus_low  = (bus_tap == TapWidth'(1)) && ($signed(bus_wdata) < -B1Max);

  always_comb begin
    bus_coef = bus_wdata;
    if (bus_high) begin
      bus_coef = B1Max;
    end else if (bus_low) begin
      bus_coef = -B1Max;
    end
  end

  assign bus_limit_o = bus_write && (bus_high || bus_low);

  // reads see the word before a write that lands in the same cycle
  always_comb begin
    bus_rword = '0;
    if ((bus_tap >= TapWidth'(1)) && (bus_tap <= TapWidth'(ThpTaps))) begin
      bus_rword = coef_q[bus_pair][bus_tap];
    end
  end

  // ==========================================================================
  // Shadow set
  // ==========================================================================

  // a bus write and a load word on the same tap in one cycle: the bus wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q  <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= valid_base;
      if (ld_write) begin
        coef_q[ld_pair_i][ld_tap_i]  <= ld_coef_i;
        valid_q[ld_pair_i][ld_tap_i] <= 1'b1;
      end
      if (bus_write) begin
        coef_q[bus_pair][bus_tap]  <= bus_coef;
        valid_q[bus_pair][bus_tap] <= 1'b1;
      end
    end
  end

  assign shadow_o = coef_q;

  // ==========================================================================
  // Readiness
  // ==========================================================================

  logic [NumPairs-1:0][AgeWidth-1:0] age_q;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    assign change_o[p] = (ld_write && ld_pair_i == 2'(p)) || (bus_write && bus_pair == 2'(p));

    // clocks since the last change, saturating at the ready delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[p] <= AgeWidth'(ThpReadyDelay);
      end else if (change_o[p]) begin
        age_q[p] <= AgeWidth'(1);
      end else if (age_q[p] != AgeWidth'(ThpReadyDelay)) begin
        age_q[p] <= age_q[p] + 1'b1;
      end
    end

    // a change in this cycle, the clear of a new set included, is seen at once
    assign ready_o[p] = (&valid_base[p]) && !change_o[p]
                     && (age_q[p] == AgeWidth'(ThpReadyDelay));

    // the look-ahead widths rely on it
    `DK_ASSERT(a_b1_in_range, $signed(coef_q[p][1]) >= -B1Max && $signed(coef_q[p][1]) <= B1Max,
               clk_i, rst_ni)
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_load_write_in_range,
             ld_write |-> (ld_tap_i >= TapWidth'(1) && ld_tap_i <= TapWidth'(ThpTaps)),
             clk_i, rst_ni)

  `DK_ASSERT(a_bus_tap_in_range,
             bus_write |-> (bus_tap >= TapWidth'(1) && bus_tap <= TapWidth'(ThpTaps)),
             clk_i, rst_ni)

endmodule
