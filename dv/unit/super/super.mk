# ============================================================================
# super.mk : dk_recov unit testbench build and run
# ============================================================================

SUPER_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT    ?= $(abspath $(SUPER_DIR)/../../..)
BUILD_DIR    ?= $(REPO_ROOT)/build
RTL_DIR      ?= $(REPO_ROOT)/rtl
VERILATOR    ?= verilator
SUPER_CACHE  ?= $(shell command -v ccache 2>/dev/null)
PYTHON       ?= python3
CXX          ?= g++
SUPER_JOBS   ?= 2
SUPER_FAULTS := 22

SUPER_RTL    = $(RTL_DIR)/pkg/dk_pkg.sv $(RTL_DIR)/super/dk_recov.sv
SUPER_TB     = $(SUPER_DIR)/tb_super.cpp

# COVERAGE=1 adds line and cover point coverage, and each case writes its
# own data file into DK_COV_DIR
COVERAGE       ?= 0
SUPER_COV      = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
SUPER_COV_SRCS = $(if $(filter 1,$(COVERAGE)),$(REPO_ROOT)/dv/cov/dk_cov_recov.sv)

SUPER_VFLAGS = --cc --exe --build -j $(SUPER_JOBS) --top-module dk_recov --assert \
               --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
               +incdir+$(RTL_DIR)/pkg -y $(RTL_DIR)/super \
               -CFLAGS "-O1 -std=c++17 -I$(REPO_ROOT)/dv/cov -I$(SUPER_DIR)" $(SUPER_COV)

.PHONY: build-super test-super test-super-bench

build-super:
	@test -f $(RTL_DIR)/super/dk_recov.sv || { echo "missing $(RTL_DIR)/super/dk_recov.sv"; exit 1; }
	@mkdir -p $(BUILD_DIR)/super_full $(BUILD_DIR)/super_ap
	OBJCACHE=$(SUPER_CACHE) $(VERILATOR) $(SUPER_VFLAGS) -GApBuild=0 -CFLAGS -DSUPER_AP_BUILD=0 \
	  --Mdir $(BUILD_DIR)/super_full $(SUPER_RTL) $(SUPER_COV_SRCS) $(SUPER_TB)
	OBJCACHE=$(SUPER_CACHE) $(VERILATOR) $(SUPER_VFLAGS) -GApBuild=1 -CFLAGS -DSUPER_AP_BUILD=1 \
	  --Mdir $(BUILD_DIR)/super_ap $(SUPER_RTL) $(SUPER_COV_SRCS) $(SUPER_TB)

test-super: build-super
	$(PYTHON) $(SUPER_DIR)/run_super.py --known $(REPO_ROOT)/dv/tests/known_fail.txt \
	  $(BUILD_DIR)/super_full/Vdk_recov $(BUILD_DIR)/super_ap/Vdk_recov

# bench self-test: a model copy stands in for the design, each planted fault must be caught
test-super-bench:
	@mkdir -p $(BUILD_DIR)/super_self
	$(CXX) -O1 -std=c++17 -DSUPER_SELF_TEST -DSUPER_AP_BUILD=0 -I$(SUPER_DIR) $(SUPER_TB) \
	  -o $(BUILD_DIR)/super_self/tb_super_full
	$(CXX) -O1 -std=c++17 -DSUPER_SELF_TEST -DSUPER_AP_BUILD=1 -I$(SUPER_DIR) $(SUPER_TB) \
	  -o $(BUILD_DIR)/super_self/tb_super_ap
	$(PYTHON) $(SUPER_DIR)/run_super.py --faults $(SUPER_FAULTS) \
	  $(BUILD_DIR)/super_self/tb_super_full $(BUILD_DIR)/super_self/tb_super_ap
