// ============================================================================
// dk_tb_pkg.sv : integer helpers of the unit and gate-level benches
// ============================================================================

package dk_tb_pkg;

  function automatic longint sext(input longint value, input int unsigned width);
    return (value <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint sat(input longint value, input int unsigned width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // shift rounded half up
  function automatic longint rnd(input longint value, input int unsigned shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

endpackage
