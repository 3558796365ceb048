# ============================================================================
# config.mk : receive, timing and register unit synthesis setup
# ============================================================================

UNIT_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT_REPO    := $(abspath $(UNIT_SYN_DIR)/..)

# unit: rxcond, echo, next, ffe, dfe, slicer, timing, super, regs, ckpt, diag or
# canc_fir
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

# The checkpoint banks are fakeram7_2048x39 macros, read from the platform.
ifeq ($(UNIT),ckpt)
export ADDITIONAL_LEFS      = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS      = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib
endif

include $(UNIT_SYN_DIR)/flow.mk
