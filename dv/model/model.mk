# ============================================================================
# model.mk : sources of the dk_dsp reference model
# ============================================================================

MODEL_DIR  := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

MODEL_SRCS := $(MODEL_DIR)/dk_model.cpp \
              $(MODEL_DIR)/model_rx.cpp \
              $(MODEL_DIR)/model_regs.cpp \
              $(MODEL_DIR)/thp_model.cpp

MODEL_HDRS := $(MODEL_DIR)/dk_model.h \
              $(MODEL_DIR)/model_state.h \
              $(MODEL_DIR)/thp_model.h
