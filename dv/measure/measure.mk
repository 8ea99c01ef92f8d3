# =============================================================================
# measure.mk
# Early-decision measurements with the reference model
# =============================================================================

MEASURE_DIR     := $(BUILD)/measure
MEASURE_SOURCES := $(ROOT)/dv/model/nyl_model_pkg.sv $(wildcard $(ROOT)/dv/model/*.svh) \
                   $(ROOT)/dv/measure/nyl_measure_ed.sv $(ROOT)/dv/measure/measure.mk
MEASURE_RUN     := $(MEASURE_DIR)/Vnyl_measure_ed +cases=$(ROOT)/dv/tests/cases

.PHONY: ed-measure ed-fer

# Write cut at the three-iteration point, about 15 s
ed-measure: $(MEASURE_DIR)/Vnyl_measure_ed
	$(MEASURE_RUN) +mode=writes | tee $(MEASURE_DIR)/ed-measure.log

# Frame error rate with and without early decision, about six minutes
ed-fer: $(MEASURE_DIR)/Vnyl_measure_ed
	$(MEASURE_RUN) +mode=errors | tee $(MEASURE_DIR)/ed-fer.log

$(MEASURE_DIR)/Vnyl_measure_ed: $(MEASURE_SOURCES)
	mkdir -p $(MEASURE_DIR)
	verilator --binary -j 0 -MAKEFLAGS OPT_FAST=-O2 -I$(ROOT)/dv/model \
	  $(ROOT)/dv/model/nyl_model_pkg.sv $(ROOT)/dv/measure/nyl_measure_ed.sv \
	  --top-module nyl_measure_ed -Mdir $(MEASURE_DIR) \
	  > $(MEASURE_DIR)/build.log 2>&1 || { tail -n 40 $(MEASURE_DIR)/build.log; exit 1; }
