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
TRK_SIM_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps --top-module nyl_trk_tb \
                 -CFLAGS -O2

TRK_SIM_SOURCES := $(wildcard $(ROOT)/rtl/nyl_trk*.sv $(ROOT)/rtl/nyl_trk*.f \
                              $(ROOT)/rtl/nyl_ram_*.sv $(ROOT)/rtl/nyl_rst_sync.sv \
                              $(ROOT)/rtl/nyl_popcount.sv $(ROOT)/rtl/nyl_ram_1r1w_checker.sv \
                              $(ROOT)/dv/trk/tb/*.sv $(ROOT)/dv/trk/tb/*.svh \
                              $(ROOT)/dv/trk/tb/*.f $(ROOT)/dv/trk/tb/*.vlt \
                              $(ROOT)/dv/trk/model/*.sv $(ROOT)/dv/trk/model/*.svh \
                              $(ROOT)/dv/macros/*.sv) \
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
	cd $(ROOT) && verilator $(TRK_SIM_FLAGS) $($*_TRK) -Mdir $(TRK_SIM_DIR)/$* -o Vnyl_tb \
	  dv/trk/tb/nyl_trk_tb.vlt -F rtl/nyl_trk.f -F rtl/nyl_trk_checkers.f \
	  -F dv/trk/tb/nyl_trk_tb.f \
	  > $(TRK_SIM_DIR)/$*/build.log 2>&1 || { tail -n 40 $(TRK_SIM_DIR)/$*/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

test-trk: test-trk-model trk-build
	$(PYTHON) $(ROOT)/dv/tools/run_tests.py --list $(ROOT)/dv/trk/tests/trk.list \
	  --sim-dir $(TRK_SIM_DIR) --log-dir $(TRK_TEST_DIR) --cases $(ROOT)/dv/trk/tests \
	  --root $(ROOT) --jobs $(TRK_JOBS) --timeout $(TRK_TIMEOUT)

# One run, for example: make sim-run-trk TEST=abort_sweep SEED=3
sim-run-trk: $(TRK_SIM_DIR)/$(TRK_CFG)/Vnyl_tb
	mkdir -p $(TRK_TEST_DIR)
	cd $(ROOT) && $(TRK_SIM_DIR)/$(TRK_CFG)/Vnyl_tb +TEST=$(TEST) +SEED=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  | tee $(TRK_TEST_DIR)/$(TRK_CFG)_$(TEST)_$(SEED).log
