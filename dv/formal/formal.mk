# ============================================================================
# formal.mk : SymbiYosys proofs and their Verilator twins
# ============================================================================

FORMAL_JOBS    ?= $(shell nproc)
FORMAL_TIMEOUT ?= 120
FORMAL_SEED    ?= 1

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_SEED=$(FORMAL_SEED) \
	  BUILD_DIR=$(BUILD_DIR) bash dv/formal/run.sh
