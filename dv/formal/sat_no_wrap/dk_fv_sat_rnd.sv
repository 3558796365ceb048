// ============================================================================
// dk_fv_sat_rnd.sv : rounding shift identities at reduced width
// ============================================================================

module dk_fv_sat_rnd #(
  parameter int unsigned Width      = 12,
  parameter int unsigned ShiftWidth = 4
) (
  input  logic                          clk_i,
  input  logic signed [Width-1:0]       value_i,
  input  logic        [ShiftWidth-1:0]  shift_i
);

  localparam int unsigned RefWidth = Width + (1 << ShiftWidth) + 8;

  typedef logic signed [RefWidth-1:0] ref_t;

  // rnd(v, s) = (v + 2^(s-1)) >>> s for s > 0, v for s = 0
  ref_t value;
  ref_t spec;
  ref_t by_bit;
  ref_t by_halves;
  ref_t by_carry;
  ref_t spec64;
  ref_t by_carry64;

  logic signed [Width:0]   halves;
  logic signed [Width+6:0] halves64;

  assign value  = ref_t'(value_i);
  assign spec   = (shift_i == '0) ? value : (value + (ref_t'(1) <<< (shift_i - 1'b1))) >>> shift_i;

  // (v >>> s) plus bit s - 1 of v, the form of the timing loop
  assign by_bit = (shift_i == '0) ? value
                : (value >>> shift_i) + (value[shift_i - 1'b1] ? ref_t'(1) : ref_t'(0));

  // h = 2v >>> s, then (h + 1) >>> 1 and (h >>> 1) + h[0], the canceller and FFE forms
  assign halves    = $signed({value_i, 1'b0}) >>> shift_i;
  assign by_halves = (ref_t'(halves) + ref_t'(1)) >>> 1;
  assign by_carry  = ref_t'(halves >>> 1) + (halves[0] ? ref_t'(1) : ref_t'(0));

  // rnd(64 v, s) with h = 128 v >>> s, the DFE form
  assign spec64     = (shift_i == '0) ? (value <<< 6)
                    : ((value <<< 6) + (ref_t'(1) <<< (shift_i - 1'b1))) >>> shift_i;
  assign halves64   = $signed({value_i, 7'b0}) >>> shift_i;
  assign by_carry64 = ref_t'(halves64 >>> 1) + (halves64[0] ? ref_t'(1) : ref_t'(0));

`ifdef FORMAL
  always_comb begin
    assert (by_bit == spec);
    assert (by_halves == spec);
    assert (by_carry == spec);
    assert (by_carry64 == spec64);
  end
`endif

endmodule
