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

# Stimulus mixes: default, frequent aborts between sparse pages, and a
# completion queue that is nearly always full behind a stalling read port
MIXES := default aborts full
KNOBS_default :=
KNOBS_aborts  := +abort=60 +gap=60
KNOBS_full    := +pop=2 +stall=50 +gap=0 +abort=5

test: $(BUILD)/Vnyl_trk_est_tb
	$(foreach mix,$(MIXES),for seed in $(SEEDS); do \
	  log=$(BUILD)/$(mix)_seed$$seed.log; \
	  $(BUILD)/Vnyl_trk_est_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +jobs=$(JOBS) $(KNOBS_$(mix)) | tee $$log; \
	  grep -q "nyl_trk_est_tb: PASSED" $$log; \
	done;)

build: $(BUILD)/Vnyl_trk_est_tb

$(BUILD)/Vnyl_trk_est_tb: $(SOURCES) $(wildcard $(MODEL)/*.svh)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) $(SOURCES) > $(BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
