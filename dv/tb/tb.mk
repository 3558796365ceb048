# ============================================================================
# tb.mk : top-level testbench builds and test targets
# ============================================================================

TB_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
TB_ROOT   := $(abspath $(TB_DIR)/../..)
BUILD_DIR ?= $(TB_ROOT)/build
TB_BUILD  := $(abspath $(BUILD_DIR))

# ============================================================================
# Sources
# ============================================================================

TB_FLIST ?= $(TB_ROOT)/rtl/dk_dsp.f
ifneq ($(wildcard $(TB_FLIST)),)
TB_RTL_ARGS := -f $(TB_FLIST)
TB_RTL_SRCS := $(addprefix $(TB_ROOT)/,$(shell grep -E '^[^-+/#]' $(TB_FLIST)))
else
TB_RTL_SRCS := $(TB_ROOT)/rtl/pkg/dk_pkg.sv \
               $(filter-out %/dk_pkg.sv,$(sort $(shell find $(TB_ROOT)/rtl -name '*.sv')))
TB_RTL_ARGS := $(TB_RTL_SRCS)
endif

TB_MODEL_MK := $(TB_ROOT)/dv/model/model.mk
ifneq ($(wildcard $(TB_MODEL_MK)),)
include $(TB_MODEL_MK)
endif
TB_MODEL_SRCS := $(if $(MODEL_SRCS),$(foreach s,$(MODEL_SRCS),$(if $(filter /%,$(s)),$(s),$(TB_ROOT)/$(s))),$(wildcard $(TB_ROOT)/dv/model/*.cpp))

TB_SRCS := $(wildcard $(TB_DIR)/*.cpp)
TB_HDRS := $(wildcard $(TB_DIR)/*.h) $(TB_ROOT)/dv/cov/dk_cov.h $(wildcard $(TB_ROOT)/dv/model/*.h) $(wildcard $(TB_ROOT)/dv/unit/ckpt/*.h) \
           $(TB_ROOT)/include/dk_regs.h

# ccache, when present, keeps the harness and unchanged modules across
# mutant builds. TB_OPT applies to the per-cycle code and the harness only.
# The construction code of the model stays unoptimized, because at -O2 its
# coverage point tables took minutes per file to compile.
TB_OBJCACHE  := $(shell command -v ccache 2>/dev/null)
TB_VJOBS     ?= 2
TB_OPT       ?= -O2
TB_VFLAGS    ?=

# Generated files are compiled one by one instead of in groups, so a change in
# one module recompiles only its own files and ccache serves the rest.
# COVERAGE=1 adds line and cover point coverage and the cover points of
# dv/cov. Each run then writes its own data file into DK_COV_DIR.
COVERAGE     ?= 0
TB_COV_SRCS  := $(wildcard $(TB_ROOT)/dv/cov/*.sv)
TB_COV_ARGS  := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
TB_FLAGS_ID  := coverage=$(COVERAGE) opt=$(TB_OPT) vflags=$(TB_VFLAGS)

TB_VERILATOR := OBJCACHE=$(TB_OBJCACHE) verilator --cc --exe --build -j $(TB_VJOBS) --output-groups 0 \
                -Wno-fatal -Wno-lint -Wno-style \
                --assert --x-assign unique --x-initial unique \
                -I$(TB_ROOT)/rtl/pkg --top-module dk_dsp -o Vtb $(TB_VFLAGS)

# build name, ApBuild value
define TB_BUILD_RULE
$(TB_BUILD)/top_$(1)/flags: FORCE
	@mkdir -p $$(@D)
	@echo '$(TB_FLAGS_ID)' | cmp -s - $$@ || echo '$(TB_FLAGS_ID)' > $$@

$(TB_BUILD)/top_$(1)/Vtb: $(TB_RTL_SRCS) $(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(TB_DIR)/tb.mk \
                          $(TB_BUILD)/top_$(1)/flags $(if $(filter 1,$(COVERAGE)),$(TB_COV_SRCS))
	@mkdir -p $(TB_BUILD)/top_$(1)
	@rm -f $$@
	@echo "verilator: top_$(1)"
	@cd $(TB_ROOT) && $(TB_VERILATOR) -GApBuild=$(2) --Mdir $(TB_BUILD)/top_$(1) \
	  -CFLAGS "-I$(TB_DIR) -I$(TB_ROOT)/dv/model -I$(TB_ROOT)/dv/cov -I$(TB_ROOT)/include -DTB_AP_BUILD=$(2)" \
	  -MAKEFLAGS OPT_FAST=$(TB_OPT) \
	  $(TB_COV_ARGS) $(TB_RTL_ARGS) $(if $(filter 1,$(COVERAGE)),$(TB_COV_SRCS)) $(TB_SRCS) $(TB_MODEL_SRCS) > $(TB_BUILD)/top_$(1).log 2>&1 \
	  || (tail -n 60 $(TB_BUILD)/top_$(1).log; exit 1)
endef

$(eval $(call TB_BUILD_RULE,full,0))
$(eval $(call TB_BUILD_RULE,ap,1))

# Bench self-test: the model stands in for the design, no Verilator needed
TB_CXX ?= $(CXX)

# build name, ApBuild value
define TB_MODEL_RULE
$(TB_BUILD)/model/top_$(1)/Vtb: $(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(TB_DIR)/stub/verilated.h $(TB_DIR)/tb.mk
	@mkdir -p $(TB_BUILD)/model/top_$(1)
	$(TB_CXX) $(TB_OPT) -std=c++17 -DTB_MODEL_DUT -DTB_AP_BUILD=$(2) -I$(TB_DIR)/stub -I$(TB_DIR) \
	  -I$(TB_ROOT)/dv/model -I$(TB_ROOT)/dv/cov -I$(TB_ROOT)/include $(TB_SRCS) $(TB_MODEL_SRCS) -pthread -o $$@
endef

$(eval $(call TB_MODEL_RULE,full,0))
$(eval $(call TB_MODEL_RULE,ap,1))

# ============================================================================
# Targets
# ============================================================================

TB_JOBS   ?= $(shell nproc)
TB_RUNNER := python3 $(TB_ROOT)/dv/tests/run_tests.py --build-dir $(TB_BUILD) --jobs $(TB_JOBS)

.PHONY: tb-build test-top test-long test-top-model FORCE

tb-build: $(TB_BUILD)/top_full/Vtb $(TB_BUILD)/top_ap/Vtb

test-top:
	-@$(MAKE) -k --no-print-directory -f $(TB_DIR)/tb.mk BUILD_DIR=$(TB_BUILD) tb-build
	@$(TB_RUNNER) --target test-top

test-long:
	-@$(MAKE) -k --no-print-directory -f $(TB_DIR)/tb.mk BUILD_DIR=$(TB_BUILD) tb-build
	@$(TB_RUNNER) --target test-long --long

test-top-model: $(TB_BUILD)/model/top_full/Vtb $(TB_BUILD)/model/top_ap/Vtb
	@python3 $(TB_ROOT)/dv/tests/run_tests.py --build-dir $(TB_BUILD)/model --jobs $(TB_JOBS) --target test-top-model
