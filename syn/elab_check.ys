# ============================================================================
# elab_check.ys : structural checks after elaboration
# ============================================================================

hierarchy -check -top dk_dsp
proc
opt_clean

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# undriven nets, multiple drivers and combinational loops
check -assert
