# ============================================================================
# ckpt_io.tcl : dk_ckpt pins at the foot of the channel
# ============================================================================

set names {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getName] ne "clk_i"} {
    lappend names [$bterm getName]
  }
}

set_io_pin_constraint -pin_names $names -region bottom:27-69
place_pin -pin_name clk_i -layer M5 -location {48 0} -pin_size {0.024 0.5} -force_to_die_boundary
