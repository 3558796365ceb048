# ============================================================================
# config.mk : receive, timing and register unit synthesis setup
# ============================================================================

UNIT_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT_REPO    := $(abspath $(UNIT_SYN_DIR)/..)

# unit: rxcond, slicer, timing, regs, ffe or canc_fir
UNIT         ?= rxcond
UNIT_AP      ?= 0
UNIT_TAPS    ?= 16

export PLATFORM             = asap7
export DESIGN_NAME          = dk_$(UNIT)

export VERILOG_FILES        = $(addprefix $(UNIT_REPO)/,$(shell grep -E '^rtl/' $(UNIT_REPO)/rtl/dk_dsp.f))
export VERILOG_INCLUDE_DIRS = $(UNIT_REPO)/rtl/pkg
export SDC_FILE             = $(UNIT_SYN_DIR)/constraint.sdc

# The canceller FIR stands in for the echo and NEXT replica trees at a
# reduced tap count. Its tap select and products are the same at any count,
# while the final add widens and every tree stage gains compressor levels as
# taps are added.
ifeq ($(UNIT),canc_fir)
export DESIGN_NICKNAME      = $(DESIGN_NAME)_ap$(UNIT_AP)_taps$(UNIT_TAPS)
export VERILOG_TOP_PARAMS   = ApBuild $(UNIT_AP) Taps $(UNIT_TAPS)
else
export DESIGN_NICKNAME      = $(DESIGN_NAME)_ap$(UNIT_AP)
export VERILOG_TOP_PARAMS   = ApBuild $(UNIT_AP)
endif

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
