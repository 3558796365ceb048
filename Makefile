# ============================================================================
# Makefile : lint, elaboration, tests and synthesis of Disko-DSP
# ============================================================================

BUILD_DIR ?= build
SOURCES   := $(shell cat rtl/dk_dsp.f)
INCDIRS   := -Irtl/pkg
BUILDS    := full ap
ap_PARAM  := -GApBuild=1
full_PARAM := -GApBuild=0

.PHONY: all lint elab test coverage mutants formal study-train study-canc seed-spread guard-gain tim-loop diag-margin synth syn-thp pnr gl-top clean

all: lint elab test

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) \
      $(addprefix lint-cov-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall $(INCDIRS) $($*_PARAM) --top-module dk_dsp \
	  rtl/lint/waivers.vlt $(SOURCES)

lint-slang-%:
	slang --quiet $(INCDIRS) $($*_PARAM) --top dk_dsp $(SOURCES)

# The cover points bind into the RTL by signal name, and the coverage build
# hides lint warnings, so a name that the bound module lacks is caught here.
lint-cov-%:
	verilator --lint-only -Wno-lint -Wno-style -Wwarn-IMPLICIT -Wwarn-UNDRIVEN $(INCDIRS) $($*_PARAM) \
	  --top-module dk_dsp rtl/lint/waivers.vlt $(SOURCES) $(wildcard dv/cov/*.sv)

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)
	yosys -q -l $(BUILD_DIR)/elab_$*.log -p "script syn/elab_check.ys blackbox; read_slang $(INCDIRS) -D SYNTHESIS $($*_PARAM) --top dk_dsp $(SOURCES); script syn/elab_check.ys check; script syn/reset_loads.ys"

# ============================================================================
# Tests
# ============================================================================

-include dv/unit/thp/thp.mk
-include dv/unit/ckpt/ckpt.mk
-include dv/unit/super/super.mk
-include dv/unit/eq/eq.mk
-include dv/unit/sched/sched.mk
-include dv/tb/tb.mk
-include dv/formal/formal.mk

# unit tests first, then the top-level suite, whose runner prints the last line
UNIT_TESTS := test-model test-thp test-ckpt test-ckpt-bench test-super test-super-bench test-eq test-sched

test: $(UNIT_TESTS)
	@$(MAKE) --no-print-directory test-top

# ============================================================================
# Coverage: the suite once on coverage builds, then the figures
# ============================================================================

COV_DATA := $(abspath $(BUILD_DIR))/cov_data
COV_JOBS ?= 1

# The harness builds and the unit benches run COV_JOBS at a time, each with
# its output kept together, and the suite follows once both harnesses exist.
coverage:
	@rm -rf $(COV_DATA) && mkdir -p $(COV_DATA)
	@status=0; \
	  DK_COV_DIR=$(COV_DATA) $(MAKE) --no-print-directory -k -j $(COV_JOBS) -Otarget COVERAGE=1 \
	    tb-build $(UNIT_TESTS) || status=1; \
	  DK_COV_DIR=$(COV_DATA) $(MAKE) --no-print-directory test-top COVERAGE=1 || status=1; \
	  python3 dv/cov/report.py --data $(COV_DATA) || status=1; \
	  exit $$status

# ============================================================================
# Mutants: deliberate test bugs, each applied to a copy of rtl/
# ============================================================================

MUTANT_FLAGS ?=

mutants:
	bash dv/mutants/run.sh $(MUTANT_FLAGS)

# ============================================================================
# Training study on the NumPy adaptive model
# ============================================================================

STUDY_FLAGS ?=

study-train:
	python3 dv/py/train_study.py $(STUDY_FLAGS)

study-canc:
	python3 dv/py/train_study.py --push $(STUDY_FLAGS)

# timing loop of the NumPy model: sampler, then the loop alone in DATA
TIM_LOOP_FLAGS ?=

tim-loop:
	python3 dv/py/tim_loop.py --check $(TIM_LOOP_FLAGS)

# noise-free adaptive cases of the NumPy model over the five data seeds
SPREAD_FLAGS ?=

seed-spread:
	python3 dv/py/seed_spread.py $(SPREAD_FLAGS)

# guard gain measure of the bit-exact model against the FFE taps
GUARD_FLAGS ?=

guard-gain: $(abspath $(BUILD_DIR))/model/top_full/Vtb $(abspath $(BUILD_DIR))/model/top_ap/Vtb
	python3 dv/py/guard_gain.py --build-dir $(abspath $(BUILD_DIR))/model $(GUARD_FLAGS)

# diagnostic threshold margins per segment on the channel generator's echo
diag-margin:
	python3 dv/py/diag_margin.py

# ============================================================================
# Synthesis
# ============================================================================

synth:
	bash syn/synth.sh

syn-thp:
	bash syn/run_unit.sh thp

syn-%:
	bash syn/run_unit.sh $*

# ============================================================================
# Layout and gate-level reset check
# ============================================================================

pnr:
	bash syn/pnr.sh

pnr-%:
	bash syn/pnr.sh $*

gl-reset-%:
	bash dv/gl/run.sh $*

gl-unit-%:
	bash dv/gl/unit.sh $*

gl-top:
	bash dv/gl/top.sh

clean:
	rm -rf $(BUILD_DIR)
