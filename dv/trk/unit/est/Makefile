# =============================================================================
# Makefile
# Estimator unit testbench
# =============================================================================

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT  := $(abspath ../../../..)
BUILD ?= $(ROOT)/build/est/unit
SEEDS ?= 1 2 3 4
JOBS  ?= 3000

RTL   := $(ROOT)/rtl
MODEL := $(ROOT)/dv/trk/model
HERE  := $(ROOT)/dv/trk/unit/est

SOURCES := $(RTL)/nyl_trk_pkg.sv $(RTL)/nyl_trk_tables.sv $(RTL)/nyl_trk_est_pkg.sv \
           $(RTL)/nyl_trk_est_log.sv $(RTL)/nyl_trk_est_side.sv $(RTL)/nyl_trk_est_div.sv \
           $(RTL)/nyl_trk_est_fit.sv $(RTL)/nyl_trk_est.sv $(RTL)/nyl_trk_est_checker.sv \
           $(MODEL)/nyl_trk_model_pkg.sv $(HERE)/nyl_trk_est_tb.sv

VFLAGS := --binary --timing --assert -j 2 --top-module nyl_trk_est_tb -I$(MODEL) \
          --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

.PHONY: test build clean

test: $(BUILD)/Vnyl_trk_est_tb
	for seed in $(SEEDS); do \
	  $(BUILD)/Vnyl_trk_est_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +jobs=$(JOBS) | tee $(BUILD)/seed$$seed.log; \
	  grep -q "nyl_trk_est_tb: PASSED" $(BUILD)/seed$$seed.log; \
	done

build: $(BUILD)/Vnyl_trk_est_tb

$(BUILD)/Vnyl_trk_est_tb: $(SOURCES) $(wildcard $(MODEL)/*.svh)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) $(SOURCES) > $(BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
