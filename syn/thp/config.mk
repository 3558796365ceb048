# ============================================================================
# config.mk : dk_thp synthesis setup for the stock flow
# ============================================================================

THP_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
THP_REPO    := $(abspath $(THP_SYN_DIR)/../..)

# top: dk_thp (whole unit), dk_thp_pair (one pair's precoder and output
# stages) or dk_thp_prep (one pair's preparation engine)
THP_TOP     ?= dk_thp_pair
THP_AP      ?= 0

export PLATFORM             = asap7
export DESIGN_NAME          = $(THP_TOP)
export DESIGN_NICKNAME      = $(THP_TOP)_ap$(THP_AP)

export VERILOG_FILES        = $(THP_REPO)/rtl/pkg/dk_pkg.sv \
                              $(THP_REPO)/rtl/cbus/dk_cbus_port.sv \
                              $(THP_REPO)/rtl/canc/dk_csa_reduce.sv \
                              $(THP_REPO)/rtl/canc/dk_csa_comb.sv \
                              $(sort $(wildcard $(THP_REPO)/rtl/thp/*.sv))
export VERILOG_INCLUDE_DIRS = $(THP_REPO)/rtl/pkg
export SDC_FILE             = $(THP_REPO)/syn/constraint.sdc

ifeq ($(THP_TOP),dk_thp_pair)
export VERILOG_TOP_PARAMS   = Lanes $(if $(filter 1,$(THP_AP)),1,2)
endif
ifeq ($(THP_TOP),dk_thp)
export VERILOG_TOP_PARAMS   = ApBuild $(THP_AP)
endif

include $(THP_REPO)/syn/flow.mk
