# =============================================================================
# Makefile
# Scheduler unit testbench
# =============================================================================

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT   := $(abspath ../../..)
BUILD  ?= $(ROOT)/build/unit/sched
SEEDS  ?= 1 2 3 4
RANDOM ?= 150
CORE_SEEDS  ?= 1 2
CORE_RANDOM ?= 16

RTL   := $(ROOT)/rtl
HERE  := $(ROOT)/dv/unit/sched
CODES := $(ROOT)/dv/tests/cases

# Scheduler and termination with the check node timing model
SCHED_SOURCES := $(RTL)/nyl_pkg.sv $(RTL)/nyl_popcount.sv $(RTL)/nyl_sched.sv $(RTL)/nyl_term.sv \
                 $(RTL)/nyl_sched_checker.sv $(RTL)/nyl_term_checker.sv \
                 $(HERE)/nyl_sched_tb_pkg.sv $(HERE)/nyl_sched_tb_cnu.sv $(HERE)/nyl_sched_tb.sv

# The core with its own check node unit, other modules found by name. Its
# memories are the flop arrays, because the top-level builds of the same core
# already run the macro models.
CORE_SOURCES := $(RTL)/nyl_pkg.sv $(RTL)/nyl_core.sv \
                $(RTL)/nyl_sched_checker.sv $(RTL)/nyl_term_checker.sv \
                $(RTL)/nyl_core_checker.sv $(RTL)/nyl_cnu_checker.sv \
                $(RTL)/nyl_ram_1r1w_checker.sv \
                $(HERE)/nyl_sched_tb_pkg.sv $(HERE)/nyl_sched_tb.sv

VFLAGS := --binary --timing --assert -j 0 --top-module nyl_sched_tb \
          --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -I$(HERE)

RUN_FLAGS := +verilator+rand+reset+2 +codes=$(CODES)

.PHONY: test test-core build clean

# -----------------------------------------------------------------------------
# Scheduler and termination
# -----------------------------------------------------------------------------

test: $(BUILD)/sched/Vnyl_sched_tb
	for seed in $(SEEDS); do \
	  $(BUILD)/sched/Vnyl_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	    +random=$(RANDOM) | tee $(BUILD)/sched_seed$$seed.log; \
	  grep -q "nyl_sched_tb: PASSED" $(BUILD)/sched_seed$$seed.log; \
	done

build: $(BUILD)/sched/Vnyl_sched_tb

$(BUILD)/sched/Vnyl_sched_tb: $(SCHED_SOURCES) $(wildcard $(HERE)/*.svh)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/sched $(SCHED_SOURCES)

# -----------------------------------------------------------------------------
# Core at 256 and 32 lanes
# -----------------------------------------------------------------------------

test-core: $(BUILD)/core256/Vnyl_sched_tb $(BUILD)/core32/Vnyl_sched_tb
	for lanes in 256 32; do \
	  for seed in $(CORE_SEEDS); do \
	    $(BUILD)/core$$lanes/Vnyl_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	      +random=$(CORE_RANDOM) | tee $(BUILD)/core$${lanes}_seed$$seed.log; \
	    grep -q "nyl_sched_tb: PASSED" $(BUILD)/core$${lanes}_seed$$seed.log; \
	  done; \
	done

$(BUILD)/core%/Vnyl_sched_tb: $(CORE_SOURCES) $(wildcard $(RTL)/*.sv $(HERE)/*.svh)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD)/core$* -y $(RTL) +define+NYL_SCHED_TB_CORE \
	  +define+NYL_TB_LANES=$* $(CORE_SOURCES)

clean:
	rm -rf $(BUILD)
