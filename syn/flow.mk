# ============================================================================
# flow.mk : flow settings shared by every unit config
# ============================================================================

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

export CORE_UTILIZATION     = 50
export PLACE_DENSITY        = 0.60
