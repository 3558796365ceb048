# ============================================================================
# ckpt_macros.tcl : dk_ckpt banks facing each other across the channel
# ============================================================================

# The positions fit the 96 by 190 um die of config.mk, 2 um in from the core
# edge. R180 and MX turn the pin side of each bank to the channel and its
# clock pin to the foot.
place_macro -macro_name {g_bank\[0\].u_ram.u_macro} -location {3.024 3.24} -orientation R180
place_macro -macro_name {g_bank\[1\].u_ram.u_macro} -location {72.576 3.24} -orientation MX

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    $inst setPlacementStatus LOCKED
  }
}
