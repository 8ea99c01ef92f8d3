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

# Coverage points are built in, and a run leaves its data beside its log.
# make mutants clears COVER.
COVER ?= --coverage-line --coverage-user $(ROOT)/dv/coverage/nyl_cover.vlt

VFLAGS := --binary --timing --assert -j 0 --top-module nyl_sched_tb \
          --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -I$(HERE) $(COVER)

RUN_FLAGS := +verilator+rand+reset+2 +codes=$(CODES)

.PHONY: test test-core test-all build clean

# Both test targets and their merged coverage data
test-all: test test-core
	verilator_coverage --write $(BUILD)/coverage.dat \
	  $(foreach seed,$(SEEDS),$(BUILD)/sched_seed$(seed).dat) \
	  $(foreach lanes,256 32,$(foreach seed,$(CORE_SEEDS),$(BUILD)/core$(lanes)_seed$(seed).dat))

# -----------------------------------------------------------------------------
# Scheduler and termination
# -----------------------------------------------------------------------------

test: $(BUILD)/sched/Vnyl_sched_tb
	for seed in $(SEEDS); do \
	  rm -f $(BUILD)/sched_seed$$seed.dat; \
	  $(BUILD)/sched/Vnyl_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	    +random=$(RANDOM) +verilator+coverage+file+$(BUILD)/sched_seed$$seed.dat \
	    | tee $(BUILD)/sched_seed$$seed.log; \
	  grep -q "nyl_sched_tb: PASSED" $(BUILD)/sched_seed$$seed.log; \
	done

build: $(BUILD)/sched/Vnyl_sched_tb

# RTL files are named relative to the folder above RTL, so the C++ of a
# mutant's copy differs from that of the sources only where the mutant does
LOCAL := $(notdir $(RTL))
local  = $(patsubst $(RTL)/%,$(LOCAL)/%,$(1))

$(BUILD)/sched/Vnyl_sched_tb: $(SCHED_SOURCES) $(wildcard $(HERE)/*.svh) $(ROOT)/dv/coverage/nyl_cover.vlt
	mkdir -p $(BUILD)
	cd $(RTL)/.. && verilator $(VFLAGS) --Mdir $(BUILD)/sched $(call local,$(SCHED_SOURCES))

# -----------------------------------------------------------------------------
# Core at 256 and 32 lanes
# -----------------------------------------------------------------------------

test-core: $(BUILD)/core256/Vnyl_sched_tb $(BUILD)/core32/Vnyl_sched_tb
	for lanes in 256 32; do \
	  for seed in $(CORE_SEEDS); do \
	    rm -f $(BUILD)/core$${lanes}_seed$$seed.dat; \
	    $(BUILD)/core$$lanes/Vnyl_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	      +random=$(CORE_RANDOM) +verilator+coverage+file+$(BUILD)/core$${lanes}_seed$$seed.dat \
	      | tee $(BUILD)/core$${lanes}_seed$$seed.log; \
	    grep -q "nyl_sched_tb: PASSED" $(BUILD)/core$${lanes}_seed$$seed.log; \
	  done; \
	done

$(BUILD)/core%/Vnyl_sched_tb: $(CORE_SOURCES) $(wildcard $(RTL)/*.sv $(HERE)/*.svh) $(ROOT)/dv/coverage/nyl_cover.vlt
	mkdir -p $(BUILD)
	cd $(RTL)/.. && verilator $(VFLAGS) --Mdir $(BUILD)/core$* -y $(LOCAL) +define+NYL_SCHED_TB_CORE \
	  +define+NYL_TB_LANES=$* $(call local,$(CORE_SOURCES))

clean:
	rm -rf $(BUILD)
