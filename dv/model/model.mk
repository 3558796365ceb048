# ============================================================================
# model.mk : sources of the dk_dsp reference model
# ============================================================================

MODEL_DIR  := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

MODEL_SRCS := $(MODEL_DIR)/dk_model.cpp \
              $(MODEL_DIR)/model_rx.cpp \
              $(MODEL_DIR)/model_adapt.cpp \
              $(MODEL_DIR)/model_regs.cpp \
              $(MODEL_DIR)/model_super.cpp \
              $(MODEL_DIR)/model_recov.cpp \
              $(MODEL_DIR)/model_diag.cpp \
              $(MODEL_DIR)/thp_model.cpp \
              $(MODEL_DIR)/../unit/ckpt/ckpt_unit_model.cpp

MODEL_HDRS := $(MODEL_DIR)/dk_model.h \
              $(MODEL_DIR)/model_state.h \
              $(MODEL_DIR)/thp_model.h \
              $(MODEL_DIR)/../unit/ckpt/ckpt_unit_model.h

# ============================================================================
# Hand-computed checks of the model alone
# ============================================================================

.PHONY: test-model

test-model:
	@mkdir -p $(BUILD_DIR)
	$(CXX) -std=c++17 -O1 -o $(BUILD_DIR)/model_selfcheck $(MODEL_DIR)/model_selfcheck.cpp $(MODEL_SRCS)
	$(BUILD_DIR)/model_selfcheck
