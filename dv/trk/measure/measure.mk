# =============================================================================
# measure.mk
# Tracking targets of the reference model, outside CI
# =============================================================================

TRK_MEASURE_ROOT  ?= $(if $(ROOT),$(ROOT),.)
TRK_MEASURE_DIR   ?= $(TRK_MEASURE_ROOT)/dv/trk/measure
TRK_MEASURE_BUILD ?= $(TRK_MEASURE_ROOT)/build/model/measure
TRK_MEASURE_MODEL ?= $(TRK_MEASURE_ROOT)/dv/trk/model
TRK_MEASURE_PKG   ?= $(TRK_MEASURE_ROOT)/rtl/nyl_trk_pkg.sv

TRK_MEASURE_SOURCES := $(TRK_MEASURE_PKG) $(TRK_MEASURE_MODEL)/nyl_trk_model_pkg.sv \
                       $(wildcard $(TRK_MEASURE_MODEL)/*.svh) \
                       $(TRK_MEASURE_DIR)/nyl_trk_measure.sv

.PHONY: trk-measure

# About 35 s on one core. The log is shown before the exit status is passed on,
# because a pipe into tee would hide a miss from make.
trk-measure: $(TRK_MEASURE_BUILD)/Vnyl_trk_measure
	status=0; $(TRK_MEASURE_BUILD)/Vnyl_trk_measure > $(TRK_MEASURE_BUILD)/trk-measure.log 2>&1 \
	  || status=$$?; cat $(TRK_MEASURE_BUILD)/trk-measure.log; exit $$status

# Verilator makes its output folder but not the folders above it
$(TRK_MEASURE_BUILD)/Vnyl_trk_measure: $(TRK_MEASURE_SOURCES)
	mkdir -p $(TRK_MEASURE_BUILD)
	verilator --binary -j 2 -MAKEFLAGS OPT_FAST=-O2 -I$(TRK_MEASURE_MODEL) \
	  $(TRK_MEASURE_PKG) $(TRK_MEASURE_MODEL)/nyl_trk_model_pkg.sv \
	  $(TRK_MEASURE_DIR)/nyl_trk_measure.sv \
	  --top-module nyl_trk_measure -Mdir $(TRK_MEASURE_BUILD) \
	  > $(TRK_MEASURE_BUILD)/build.log 2>&1 || { tail -n 40 $(TRK_MEASURE_BUILD)/build.log; exit 1; }
