# =============================================================================
# coverage.mk
# Line, branch and cover point coverage of the RTL
# =============================================================================

COV_DIR    := $(BUILD)/coverage
COV_HERE   := $(ROOT)/dv/coverage
COV_FLAGS  := --coverage-line --coverage-user
COV_VLT    := $(COV_HERE)/nyl_cover.vlt
COV_LIST   := $(ROOT)/dv/tests/ci.list
COV_REPORT := $(PYTHON) $(COV_HERE)/coverage_report.py

# Runs of the CI list as <config>_<test>_<seed>. Runs marked known are left
# out, because a failing run's data is not counted.
COV_RUNS  := $(shell sed 's/\#.*//' $(COV_LIST) | awk 'NF >= 3 && !/known:/ {print $$1 "_" $$2 "_" $$3}')
COV_KNOWN := $(shell sed 's/\#.*//' $(COV_LIST) | awk 'NF >= 3 && /known:/ {print $$1 "_" $$2 "_" $$3}')
COV_DATA  := $(foreach run,$(COV_RUNS),$(COV_DIR)/run/$(run).dat) \
             $(COV_DIR)/unit/cnu/unit.dat $(COV_DIR)/unit/sched/unit.dat

.PHONY: coverage coverage-build coverage-runs coverage-unit

# Requirements figure for lines and for branches, in percent
COV_MIN := 90

coverage: $(COV_DIR)/merged.dat
	rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	$(COV_REPORT) --root $(ROOT) --data $(COV_DIR)/merged.dat \
	  --exclusions $(COV_HERE)/exclusions --min-lines $(COV_MIN) --min-branches $(COV_MIN) \
	  $(foreach run,$(COV_KNOWN),--left-out $(run)) | tee $(COV_DIR)/report.txt

coverage-build: $(foreach config,$(SIM_CONFIGS),$(COV_DIR)/sim/$(config)/Vnyl_tb)

coverage-runs: $(filter $(COV_DIR)/run/%,$(COV_DATA))

coverage-unit: $(filter $(COV_DIR)/unit/%,$(COV_DATA))

# -----------------------------------------------------------------------------
# Top-level builds and runs
# -----------------------------------------------------------------------------

$(COV_DIR)/sim/%/Vnyl_tb: $(SIM_SOURCES) $(COV_VLT) $(COV_HERE)/coverage.mk
	mkdir -p $(COV_DIR)/sim/$*
	verilator $(SIM_FLAGS) $($*_SIM) $(COV_FLAGS) -Mdir $(COV_DIR)/sim/$* -o Vnyl_tb \
	  $(COV_VLT) $(ROOT)/dv/tb/nyl_tb.vlt -F $(ROOT)/rtl/nyl.f -F $(ROOT)/rtl/nyl_checkers.f \
	  -F $(ROOT)/dv/tb/nyl_tb.f \
	  > $(COV_DIR)/sim/$*/build.log 2>&1 || { tail -n 40 $(COV_DIR)/sim/$*/build.log; exit 1; }

cov_config = $(firstword $(subst _, ,$(1)))
cov_seed   = $(lastword $(subst _, ,$(1)))
cov_test   = $(patsubst $(call cov_config,$(1))_%_$(call cov_seed,$(1)),%,$(1))

# A run counts only when it exits cleanly with TEST PASSED as its last result
# line and leaves its data file
$(foreach run,$(COV_RUNS),$(eval $(COV_DIR)/run/$(run).dat: \
  $(COV_DIR)/sim/$(call cov_config,$(run))/Vnyl_tb))

$(COV_DIR)/run/%.dat:
	mkdir -p $(COV_DIR)/run
	rm -f $@ $@.part
	cd $(ROOT) && timeout $(SIM_TIMEOUT) $(COV_DIR)/sim/$(call cov_config,$*)/Vnyl_tb +TEST=$(call cov_test,$*) +SEED=$(call cov_seed,$*) \
	  +verilator+rand+reset+2 +verilator+seed+$(call cov_seed,$*) +CASES=$(ROOT)/dv/tests/cases \
	  +verilator+coverage+file+$@.part > $(COV_DIR)/run/$*.log 2>&1 || \
	  { echo "coverage: run $* failed, see $(COV_DIR)/run/$*.log"; exit 1; }
	grep -E '^TEST (PASSED|FAILED)' $(COV_DIR)/run/$*.log | tail -n 1 | grep -q 'TEST PASSED' || \
	  { echo "coverage: run $* did not pass, see $(COV_DIR)/run/$*.log"; exit 1; }
	test -s $@.part || { echo "coverage: run $* left no data file"; exit 1; }
	mv $@.part $@

# -----------------------------------------------------------------------------
# Unit tests, built and run by their own makefiles with coverage added
# -----------------------------------------------------------------------------

$(COV_DIR)/unit/%/unit.dat: $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/dv/unit/*/*) $(COV_VLT) \
                           $(COV_HERE)/unit.mk
	rm -f $@
	$(MAKE) -C $(ROOT)/dv/unit/$* -f Makefile -f $(COV_HERE)/unit.mk coverage-$* \
	  BUILD=$(COV_DIR)/unit/$* COV_VLT=$(COV_VLT)

# -----------------------------------------------------------------------------
# Merge
# -----------------------------------------------------------------------------

$(COV_DIR)/merged.dat: $(COV_DATA)
	verilator_coverage --write $@ $^
