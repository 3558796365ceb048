# ============================================================================
# thp.mk : dk_thp unit testbench build and run
# ============================================================================

THP_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT  ?= $(abspath $(THP_DIR)/../../..)
BUILD_DIR  ?= $(REPO_ROOT)/build
RTL_DIR    ?= $(REPO_ROOT)/rtl
VERILATOR  ?= verilator
THP_CACHE  ?= $(shell command -v ccache 2>/dev/null)
PYTHON     ?= python3
THP_JOBS   ?= 2

THP_RTL    = $(RTL_DIR)/pkg/dk_pkg.sv $(sort $(wildcard $(RTL_DIR)/thp/*.sv))
THP_TB     = $(THP_DIR)/tb_thp.cpp $(THP_DIR)/thp_unit_model.cpp \
             $(REPO_ROOT)/dv/model/thp_model.cpp $(REPO_ROOT)/dv/model/thp_ref.cpp

# COVERAGE=1 adds line and cover point coverage, and each case writes its
# own data file into DK_COV_DIR
COVERAGE     ?= 0
THP_COV      = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
THP_COV_SRCS = $(if $(filter 1,$(COVERAGE)),$(REPO_ROOT)/dv/cov/dk_cov_shadow.sv $(REPO_ROOT)/dv/cov/dk_cov_fold.sv)

THP_VFLAGS = --cc --exe --build -j $(THP_JOBS) --top-module dk_thp --assert \
             --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
             +incdir+$(RTL_DIR)/pkg -y $(RTL_DIR)/wrap -y $(RTL_DIR)/cbus -y $(RTL_DIR)/canc \
             -CFLAGS "-O1 -std=c++17 -I$(REPO_ROOT)/dv/model -I$(REPO_ROOT)/dv/cov -I$(THP_DIR)" $(THP_COV)

.PHONY: build-thp test-thp

build-thp:
	@test -f $(RTL_DIR)/thp/dk_thp.sv || { echo "missing $(RTL_DIR)/thp/dk_thp.sv"; exit 1; }
	@mkdir -p $(BUILD_DIR)/thp_full $(BUILD_DIR)/thp_ap
	OBJCACHE=$(THP_CACHE) $(VERILATOR) $(THP_VFLAGS) -GApBuild=0 -CFLAGS -DTHP_AP_BUILD=0 \
	  --Mdir $(BUILD_DIR)/thp_full $(THP_RTL) $(THP_COV_SRCS) $(THP_TB)
	OBJCACHE=$(THP_CACHE) $(VERILATOR) $(THP_VFLAGS) -GApBuild=1 -CFLAGS -DTHP_AP_BUILD=1 \
	  --Mdir $(BUILD_DIR)/thp_ap $(THP_RTL) $(THP_COV_SRCS) $(THP_TB)

test-thp: build-thp
	$(PYTHON) $(THP_DIR)/run_thp.py --known $(REPO_ROOT)/dv/tests/known_fail.txt \
	  --case-dir $(REPO_ROOT)/dv/tests/cases \
	  $(BUILD_DIR)/thp_full/Vdk_thp $(BUILD_DIR)/thp_ap/Vdk_thp
