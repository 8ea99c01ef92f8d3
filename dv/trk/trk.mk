# =============================================================================
# trk.mk
# Tracking engine testbench builds and test list
# =============================================================================

ifndef TRK_MODEL_SOURCES
include $(ROOT)/dv/trk/model/model.mk
endif

# -----------------------------------------------------------------------------
# Configurations
# -----------------------------------------------------------------------------

# The default build maps the context table to the macro tiles and simulates
# them with the models of dv/macros. The minimal build keeps the flop array.
TRK_SIM_DIR   := $(BUILD)/trk
TRK_TEST_DIR  := $(TRK_SIM_DIR)/test
TRK_JOBS      ?= 4
TRK_TIMEOUT   ?= 600
TRK_CFG       ?= default

TRK_CONFIGS   := default minimal
default_TRK   := +define+NYL_ASAP7_MACROS $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/dv/macros/*.sv))
minimal_TRK   :=

# The runner looks for a binary named Vnyl_tb in each configuration folder
TRK_SIM_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps --top-module nyl_trk_tb

# C++ optimization. Verilator inlines the test tasks into one coroutine of
# about 100,000 lines, which GCC compiles in 46 s at -O0 and in many minutes
# at -O2. The runs are a few seconds long and take about seven times longer
# without optimization, so the builds are not optimized.
TRK_OPT       := -CFLAGS -O0

# The test builds carry line, branch and cover points beside the assertions,
# so one pass of the list gives the results of make test-trk and the data of
# make coverage. A build that keeps no data can clear TRK_COVER.
TRK_COVER := --coverage-line --coverage-user $(ROOT)/dv/coverage/nyl_trk_cover.vlt

TRK_SIM_SOURCES := $(wildcard $(ROOT)/rtl/nyl_trk*.sv $(ROOT)/rtl/nyl_trk*.f \
                              $(ROOT)/rtl/nyl_ram_*.sv $(ROOT)/rtl/nyl_rst_sync.sv \
                              $(ROOT)/rtl/nyl_popcount.sv $(ROOT)/rtl/nyl_ram_1r1w_checker.sv \
                              $(ROOT)/dv/trk/tb/*.sv $(ROOT)/dv/trk/tb/*.svh \
                              $(ROOT)/dv/trk/tb/*.f $(ROOT)/dv/trk/tb/*.vlt \
                              $(ROOT)/dv/trk/model/*.sv $(ROOT)/dv/trk/model/*.svh \
                              $(ROOT)/dv/macros/*.sv $(ROOT)/dv/coverage/nyl_trk_cover.vlt) \
                   $(ROOT)/dv/trk/trk.mk

.PHONY: trk-build test-trk sim-run-trk

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

trk-build: $(foreach config,$(TRK_CONFIGS),$(TRK_SIM_DIR)/$(config)/Vnyl_tb)

# Sources are named relative to ROOT, so the C++ of a mutant's copy differs
# from that of the unchanged copy only where the fault does
$(TRK_SIM_DIR)/%/Vnyl_tb: $(TRK_SIM_SOURCES)
	mkdir -p $(TRK_SIM_DIR)/$*
	cd $(ROOT) && verilator $(TRK_SIM_FLAGS) $(TRK_OPT) $($*_TRK) $(TRK_COVER) -Mdir $(TRK_SIM_DIR)/$* -o Vnyl_tb \
	  dv/trk/tb/nyl_trk_tb.vlt -F rtl/nyl_trk.f -F rtl/nyl_trk_checkers.f \
	  -F dv/trk/tb/nyl_trk_tb.f \
	  > $(TRK_SIM_DIR)/$*/build.log 2>&1 || { tail -n 40 $(TRK_SIM_DIR)/$*/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# A complete pass of the list leaves TRK_DONE beside the logs and a coverage
# data file per passing run. make test-trk runs the list every time, while
# make coverage runs it only when no pass is newer than the builds.
TRK_LIST := $(ROOT)/dv/trk/tests/trk.list
TRK_DONE := $(TRK_TEST_DIR)/trk.done
TEST_GOALS += test-trk

test-trk: test-trk-model $(TRK_DONE)

$(TRK_DONE): $(foreach config,$(TRK_CONFIGS),$(TRK_SIM_DIR)/$(config)/Vnyl_tb) $(TRK_LIST) \
             $$(TEST_FORCE)
	rm -f $@
	$(PYTHON) $(ROOT)/dv/tools/run_tests.py --list $(TRK_LIST) \
	  --sim-dir $(TRK_SIM_DIR) --log-dir $(TRK_TEST_DIR) --cases $(ROOT)/dv/trk/tests \
	  --root $(ROOT) --jobs $(TRK_JOBS) --timeout $(TRK_TIMEOUT) --coverage
	touch $@

# One run, for example: make sim-run-trk TEST=abort_sweep SEED=3. Its
# coverage data goes to sim-run.dat, apart from the data of the list.
sim-run-trk: $(TRK_SIM_DIR)/$(TRK_CFG)/Vnyl_tb
	mkdir -p $(TRK_TEST_DIR)
	cd $(ROOT) && $(TRK_SIM_DIR)/$(TRK_CFG)/Vnyl_tb +TEST=$(TEST) +SEED=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(TRK_TEST_DIR)/sim-run.dat \
	  | tee $(TRK_TEST_DIR)/$(TRK_CFG)_$(TEST)_$(SEED).log
	@result="$$(grep -E '^TEST (PASSED|FAILED)' $(TRK_TEST_DIR)/$(TRK_CFG)_$(TEST)_$(SEED).log | tail -n 1 || true)"; \
	  test "$$result" = "TEST PASSED" || { echo "sim-run-trk: $(TEST) seed $(SEED) did not pass"; exit 1; }

# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

# One file per run, as for the decoder's list. make coverage merges them apart
# from the decoder's data, because the two blocks share the memory wrappers.
COV_TRK_RUNS  := $(call list_runs,$(TRK_LIST))
COV_TRK_KNOWN := $(call list_known,$(TRK_LIST))
COV_TRK_DATA  := $(foreach run,$(COV_TRK_RUNS),$(TRK_TEST_DIR)/$(run).dat)

$(COV_TRK_DATA): $(TRK_DONE)
	@test -s $@ || { echo "coverage: run $(basename $(notdir $@)) left no data"; exit 1; }
