# ============================================================================
# ckpt.mk : dk_ckpt unit testbench build and run
# ============================================================================

CKPT_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT   ?= $(abspath $(CKPT_DIR)/../../..)
BUILD_DIR   ?= $(REPO_ROOT)/build
RTL_DIR     ?= $(REPO_ROOT)/rtl
VERILATOR   ?= verilator
CKPT_CACHE  ?= $(shell command -v ccache 2>/dev/null)
PYTHON      ?= python3
CXX         ?= g++
CKPT_JOBS   ?= 2

CKPT_RTL    = $(RTL_DIR)/pkg/dk_pkg.sv $(wildcard $(RTL_DIR)/ckpt/dk_ckpt_pkg.sv) \
              $(filter-out $(RTL_DIR)/ckpt/dk_ckpt_pkg.sv,$(sort $(wildcard $(RTL_DIR)/ckpt/*.sv)))
CKPT_TB     = $(CKPT_DIR)/tb_ckpt.cpp $(CKPT_DIR)/ckpt_unit_model.cpp

# COVERAGE=1 adds line and cover point coverage, and each case writes its
# own data file into DK_COV_DIR
COVERAGE      ?= 0
CKPT_COV      = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
CKPT_COV_SRCS = $(if $(filter 1,$(COVERAGE)),$(REPO_ROOT)/dv/cov/dk_cov_arb.sv)

CKPT_VFLAGS = --cc --exe --build -j $(CKPT_JOBS) --top-module dk_ckpt --assert \
              --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
              +incdir+$(RTL_DIR)/pkg -y $(RTL_DIR)/wrap -y $(RTL_DIR)/cbus \
              -CFLAGS "-O1 -std=c++17 -I$(REPO_ROOT)/dv/cov -I$(CKPT_DIR)" $(CKPT_COV)

.PHONY: build-ckpt test-ckpt test-ckpt-bench

build-ckpt:
	@test -f $(RTL_DIR)/ckpt/dk_ckpt.sv || { echo "missing $(RTL_DIR)/ckpt/dk_ckpt.sv"; exit 1; }
	@mkdir -p $(BUILD_DIR)/ckpt_full $(BUILD_DIR)/ckpt_ap
	OBJCACHE=$(CKPT_CACHE) $(VERILATOR) $(CKPT_VFLAGS) -GApBuild=0 -CFLAGS -DCKPT_AP_BUILD=0 \
	  --Mdir $(BUILD_DIR)/ckpt_full $(CKPT_RTL) $(CKPT_COV_SRCS) $(CKPT_TB)
	OBJCACHE=$(CKPT_CACHE) $(VERILATOR) $(CKPT_VFLAGS) -GApBuild=1 -CFLAGS -DCKPT_AP_BUILD=1 \
	  --Mdir $(BUILD_DIR)/ckpt_ap $(CKPT_RTL) $(CKPT_COV_SRCS) $(CKPT_TB)

test-ckpt: build-ckpt
	$(PYTHON) $(CKPT_DIR)/run_ckpt.py --known $(REPO_ROOT)/dv/tests/known_fail.txt \
	  $(BUILD_DIR)/ckpt_full/Vdk_ckpt $(BUILD_DIR)/ckpt_ap/Vdk_ckpt

# bench self-test: the model stands in for the design, each planted fault must be caught
test-ckpt-bench:
	@mkdir -p $(BUILD_DIR)/ckpt_self
	$(CXX) -O1 -std=c++17 -DCKPT_SELF_TEST -DCKPT_AP_BUILD=0 -I$(CKPT_DIR) $(CKPT_TB) \
	  -o $(BUILD_DIR)/ckpt_self/tb_ckpt_full
	$(CXX) -O1 -std=c++17 -DCKPT_SELF_TEST -DCKPT_AP_BUILD=1 -I$(CKPT_DIR) $(CKPT_TB) \
	  -o $(BUILD_DIR)/ckpt_self/tb_ckpt_ap
	$(PYTHON) $(CKPT_DIR)/run_ckpt.py --faults 12 \
	  $(BUILD_DIR)/ckpt_self/tb_ckpt_full $(BUILD_DIR)/ckpt_self/tb_ckpt_ap
