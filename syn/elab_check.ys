# ============================================================================
# elab_check.ys : structural checks after elaboration
# ============================================================================

# The front end must know the RAM macro before it elaborates dk_ram_sp, so
# the block under "blackbox" runs ahead of read_slang and the block under
# "check" after it.

blackbox:

# ASAP7 checkpoint RAM macro, ports only
read_verilog -lib <<EOT
module fakeram7_2048x39 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input         clk;
  input         ce_in;
  input         we_in;
  input  [10:0] addr_in;
  input  [38:0] wd_in;
  output [38:0] rd_out;
endmodule
EOT

check:

hierarchy -check -top dk_dsp
proc
opt_clean

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# undriven nets, multiple drivers and combinational loops
check -assert
