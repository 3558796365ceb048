# ============================================================================
# cts_repair.tcl : post-CTS timing repair with a raised buffer limit
# ============================================================================

repair_timing_helper -max_buffer_percent $::env(CTS_BUFFER_PERCENT)

detailed_placement
check_placement -verbose
