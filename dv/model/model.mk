# =============================================================================
# model.mk
# Reference model self-check
# =============================================================================

MODEL_DIR   ?= dv/model
MODEL_BUILD ?= build/model
MODEL_CASES ?= dv/tests/cases

MODEL_SOURCES := $(MODEL_DIR)/nyl_model_pkg.sv $(wildcard $(MODEL_DIR)/*.svh) \
                 $(MODEL_DIR)/test_model.sv

.PHONY: test-model

test-model: $(MODEL_BUILD)/Vtest_model
	$(MODEL_BUILD)/Vtest_model +cases=$(MODEL_CASES)

# Verilator makes its output folder but not the folders above it
$(MODEL_BUILD)/Vtest_model: $(MODEL_SOURCES)
	mkdir -p $(MODEL_BUILD)
	verilator --binary -j 0 -MAKEFLAGS OPT_FAST=-O2 -I$(MODEL_DIR) \
	  $(MODEL_DIR)/nyl_model_pkg.sv $(MODEL_DIR)/test_model.sv \
	  --top-module test_model -Mdir $(MODEL_BUILD)
