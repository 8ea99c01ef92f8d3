# =============================================================================
# model.mk
# Tracking engine reference model self-check
# =============================================================================

# Paths from the repository root, or from the working folder when the file is
# used alone
TRK_MODEL_ROOT  ?= $(if $(ROOT),$(ROOT),.)
TRK_MODEL_DIR   ?= $(TRK_MODEL_ROOT)/dv/trk/model
TRK_MODEL_BUILD ?= $(if $(BUILD),$(BUILD),$(TRK_MODEL_ROOT)/build)/model/trk
TRK_PKG         ?= $(TRK_MODEL_ROOT)/rtl/nyl_trk_pkg.sv

TRK_MODEL_SOURCES := $(TRK_PKG) $(TRK_MODEL_DIR)/nyl_trk_model_pkg.sv \
                     $(wildcard $(TRK_MODEL_DIR)/*.svh)

.PHONY: test-trk-model

test-trk-model: $(TRK_MODEL_BUILD)/Vtest_trk_model
	$(TRK_MODEL_BUILD)/Vtest_trk_model

# Verilator makes its output folder but not the folders above it
$(TRK_MODEL_BUILD)/Vtest_trk_model: $(TRK_MODEL_SOURCES) $(TRK_MODEL_DIR)/test_trk_model.sv
	mkdir -p $(TRK_MODEL_BUILD)
	verilator --binary -j 2 -MAKEFLAGS OPT_FAST=-O2 -I$(TRK_MODEL_DIR) \
	  $(TRK_PKG) $(TRK_MODEL_DIR)/nyl_trk_model_pkg.sv $(TRK_MODEL_DIR)/test_trk_model.sv \
	  --top-module test_trk_model -Mdir $(TRK_MODEL_BUILD) \
	  > $(TRK_MODEL_BUILD)/build.log 2>&1 || { tail -n 40 $(TRK_MODEL_BUILD)/build.log; exit 1; }
