# ============================================================================
# sched.mk : dk_sched unit testbench build and run
# ============================================================================

SCHED_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT    ?= $(abspath $(SCHED_DIR)/../../..)
BUILD_DIR    ?= $(REPO_ROOT)/build
RTL_DIR      ?= $(REPO_ROOT)/rtl
VERILATOR    ?= verilator
SCHED_CACHE  ?= $(shell command -v ccache 2>/dev/null)
PYTHON       ?= python3
SCHED_JOBS   ?= 2

SCHED_RTL    = $(RTL_DIR)/pkg/dk_pkg.sv $(RTL_DIR)/super/dk_sched.sv $(SCHED_DIR)/dk_sched_tb.sv
SCHED_TB     = $(SCHED_DIR)/tb_sched.cpp

SCHED_VFLAGS = --cc --exe --build -j $(SCHED_JOBS) --top-module dk_sched_tb --assert \
               --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
               +incdir+$(RTL_DIR)/pkg -CFLAGS "-O1 -std=c++17"

.PHONY: build-sched test-sched

build-sched:
	@mkdir -p $(BUILD_DIR)/sched_full $(BUILD_DIR)/sched_ap
	OBJCACHE=$(SCHED_CACHE) $(VERILATOR) $(SCHED_VFLAGS) -GApBuild=0 -CFLAGS -DSCHED_AP_BUILD=0 \
	  --Mdir $(BUILD_DIR)/sched_full $(SCHED_RTL) $(SCHED_TB)
	OBJCACHE=$(SCHED_CACHE) $(VERILATOR) $(SCHED_VFLAGS) -GApBuild=1 -CFLAGS -DSCHED_AP_BUILD=1 \
	  --Mdir $(BUILD_DIR)/sched_ap $(SCHED_RTL) $(SCHED_TB)

test-sched: build-sched
	$(PYTHON) $(SCHED_DIR)/run_sched.py --known $(REPO_ROOT)/dv/tests/known_fail.txt \
	  $(BUILD_DIR)/sched_full/Vdk_sched_tb $(BUILD_DIR)/sched_ap/Vdk_sched_tb
