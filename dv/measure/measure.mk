# =============================================================================
# measure.mk
# Measurements with the reference model, outside CI
# =============================================================================

MEASURE_DIR     := $(BUILD)/measure
MEASURE_MODEL   := $(ROOT)/dv/model/nyl_model_pkg.sv $(wildcard $(ROOT)/dv/model/*.svh)
MEASURE_SOURCES := $(MEASURE_MODEL) $(ROOT)/dv/measure/nyl_measure_ed.sv $(ROOT)/dv/measure/measure.mk
MEASURE_RUN     := $(MEASURE_DIR)/Vnyl_measure_ed +cases=$(ROOT)/dv/tests/cases
SOFT_DIR        := $(MEASURE_DIR)/soft

.PHONY: ed-measure ed-fer fer soft-accept code-check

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

# Soft-read crossings of the model and of sum-product at FER 10^-2, two cores,
# about 25 minutes
fer: $(SOFT_DIR)/Vnyl_measure_soft
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 $(PYTHON) $(ROOT)/dv/measure/nyl_fer.py \
	  --sim $(SOFT_DIR)/Vnyl_measure_soft --cases $(ROOT)/dv/tests/cases | tee $(MEASURE_DIR)/fer.log

$(SOFT_DIR)/Vnyl_measure_soft: $(MEASURE_MODEL) $(ROOT)/dv/measure/nyl_measure_soft.sv \
                               $(ROOT)/dv/measure/measure.mk
	mkdir -p $(SOFT_DIR)
	verilator --binary -j 0 -MAKEFLAGS OPT_FAST=-O2 -I$(ROOT)/dv/model \
	  $(ROOT)/dv/model/nyl_model_pkg.sv $(ROOT)/dv/measure/nyl_measure_soft.sv \
	  --top-module nyl_measure_soft -Mdir $(SOFT_DIR) \
	  > $(SOFT_DIR)/build.log 2>&1 || { tail -n 40 $(SOFT_DIR)/build.log; exit 1; }

# RTL against the model on 200 three-plane codewords near the 10^-2 point
soft-accept: $(SIM_DIR)/default/Vnyl_tb
	$(SIM_RUN) --list $(ROOT)/dv/tests/soft_accept.list --log-dir $(TEST_DIR)/soft_accept \
	  --timeout $(LONG_TIMEOUT)

# Every code file against the code design rules
code-check:
	$(PYTHON) $(ROOT)/dv/tools/nyl_codegen.py --check
