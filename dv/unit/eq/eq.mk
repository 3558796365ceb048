# ============================================================================
# eq.mk : FFE and DFE training bench build and run
# ============================================================================

EQ_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
EQ_ROOT   ?= $(abspath $(EQ_DIR)/../../..)
EQ_BUILD  ?= $(abspath $(BUILD_DIR))/eq
EQ_CYCLES ?= 200000
RTL_DIR   ?= $(EQ_ROOT)/rtl
VERILATOR ?= verilator

EQ_RTL = $(addprefix $(RTL_DIR)/,pkg/dk_pkg.sv cbus/dk_cbus_port.sv rx/dk_flag_window.sv \
           rx/dk_ffe_grad.sv rx/dk_ffe_lms.sv rx/dk_ffe_step.sv canc/dk_csa_reduce.sv \
           canc/dk_csa_tree.sv rx/dk_ffe_adjoint.sv rx/dk_ffe_filt.sv rx/dk_ffe_coef.sv rx/dk_ffe.sv \
           canc/dk_csa_comb.sv rx/dk_dfe.sv)
EQ_TB  = $(EQ_ROOT)/dv/unit/dk_tb_pkg.sv $(EQ_DIR)/tb_eq.sv

# build, period: the full build at 10G and 5G, the ap build at 5G
# The start-up code of the ap build takes the compiler tens of minutes at
# -O1, so it is compiled without optimization.
EQ_CONFIGS := full1 full2 ap1
full1_ARGS := -GApBuild=0 -GPeriod=1
full2_ARGS := -GApBuild=0 -GPeriod=2
ap1_ARGS   := -GApBuild=1 -GPeriod=1

.PHONY: build-eq test-eq

$(EQ_BUILD)/%/Vtb_eq: $(EQ_RTL) $(EQ_TB)
	@mkdir -p $(EQ_BUILD)/$*
	OBJCACHE=$(shell command -v ccache) \
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  +incdir+$(RTL_DIR)/pkg --top-module tb_eq $($*_ARGS) -GCycles=$(EQ_CYCLES) \
	  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 --Mdir $(EQ_BUILD)/$* -o Vtb_eq $(EQ_RTL) $(EQ_TB) \
	  > $(EQ_BUILD)/$*.build.log 2>&1 || { tail -20 $(EQ_BUILD)/$*.build.log; exit 1; }

build-eq: $(addsuffix /Vtb_eq,$(addprefix $(EQ_BUILD)/,$(EQ_CONFIGS)))

test-eq: build-eq
	@status=0; \
	  for config in $(EQ_CONFIGS); do \
	    $(EQ_BUILD)/$$config/Vtb_eq > $(EQ_BUILD)/$$config.log 2>&1 || status=1; \
	    grep '^tb_eq\|Error\|Fatal' $(EQ_BUILD)/$$config.log | head -12; \
	  done; \
	  exit $$status
