# =============================================================================
# Makefile
# Scheduler walk test at the iteration limit
# =============================================================================

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/sched_limit

RTL  := $(ROOT)/rtl
HERE := $(ROOT)/dv/unit/sched_limit

SOURCES := $(RTL)/nyl_pkg.sv $(RTL)/nyl_sched.sv $(RTL)/nyl_sched_checker.sv \
           $(HERE)/nyl_sched_limit_tb.sv

VFLAGS := --binary --timing --assert -j 0 --top-module nyl_sched_limit_tb \
          --x-assign unique --x-initial unique -Wall -Wno-fatal -I$(ROOT)/dv/unit/sched

.PHONY: test build clean

test: $(BUILD)/Vnyl_sched_limit_tb
	$(BUILD)/Vnyl_sched_limit_tb +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(BUILD)/run.log
	grep -q "^PASS nyl_sched_limit_tb" $(BUILD)/run.log

build: $(BUILD)/Vnyl_sched_limit_tb

# RTL files are named relative to the folder above RTL, so the C++ of a
# mutant's copy differs from that of the sources only where the mutant does
$(BUILD)/Vnyl_sched_limit_tb: $(SOURCES) $(wildcard $(ROOT)/dv/unit/sched/*.svh)
	mkdir -p $(BUILD)
	cd $(RTL)/.. && verilator $(VFLAGS) --Mdir $(BUILD) \
	  $(patsubst $(RTL)/%,$(notdir $(RTL))/%,$(SOURCES)) > $(BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
