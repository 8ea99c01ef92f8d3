# =============================================================================
# Makefile
# Check node unit testbench
# =============================================================================

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/cnu
SEEDS ?= 1 2 3 4
JOBS  ?= 60

RTL  := $(ROOT)/rtl
HERE := $(ROOT)/dv/unit/cnu

# Lanes and early decision of each build
CONFIGS  := 32_1 32_0 64_1
LONG     := 256_1 256_0

# The memories are the macro tiles of synthesis with their simulation models,
# so the fault flips of the testbench land in the tiles
MACROS := $(wildcard $(ROOT)/dv/macros/*.sv)

SOURCES := $(RTL)/nyl_pkg.sv $(RTL)/nyl_ram_parity.sv $(RTL)/nyl_ram_1r1w.sv $(RTL)/nyl_ram_1p.sv $(RTL)/nyl_shift.sv \
           $(RTL)/nyl_popcount.sv $(RTL)/nyl_cnu_read.sv $(RTL)/nyl_edec.sv \
           $(RTL)/nyl_cnu_write.sv $(RTL)/nyl_cnu.sv $(RTL)/nyl_cnu_checker.sv \
           $(RTL)/nyl_edec_checker.sv $(RTL)/nyl_ram_1r1w_checker.sv $(MACROS) \
           $(HERE)/nyl_cnu_tb_pkg.sv $(HERE)/nyl_cnu_tb.sv

# Coverage points are built in, and a run leaves its data beside its log.
# make mutants clears COVER.
COVER ?= --coverage-line --coverage-user $(ROOT)/dv/coverage/nyl_cover.vlt

# Testbench warnings are waived in nyl_cnu_tb.vlt, so RTL warnings stay fatal
VFLAGS := --binary --timing --assert -j 0 -Wall --top-module nyl_cnu_tb \
          --x-assign unique --x-initial unique +define+NYL_ASAP7_MACROS $(HERE)/nyl_cnu_tb.vlt \
          $(COVER)

.PHONY: test test-all test-long build clean

test: $(addprefix run-,$(CONFIGS))

# The runs of make test and their merged coverage data
test-all: test
	verilator_coverage --write $(BUILD)/coverage.dat \
	  $(foreach config,$(CONFIGS),$(foreach seed,$(SEEDS),$(BUILD)/$(config)/seed$(seed).dat))

test-long: $(addprefix run-,$(LONG))

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vnyl_cnu_tb)

# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------

lanes = $(word 1,$(subst _, ,$(1)))
early = $(word 2,$(subst _, ,$(1)))

# RTL files are named relative to the folder above RTL, so the C++ of a
# mutant's copy differs from that of the sources only where the mutant does
$(BUILD)/%/Vnyl_cnu_tb: $(SOURCES) $(HERE)/nyl_cnu_tb.vlt $(ROOT)/dv/coverage/nyl_cover.vlt
	mkdir -p $(BUILD)/$*
	cd $(RTL)/.. && verilator $(VFLAGS) -GLanes=$(call lanes,$*) -GEarlyDecision=$(call early,$*) \
	  --Mdir $(BUILD)/$* $(patsubst $(RTL)/%,$(notdir $(RTL))/%,$(SOURCES)) \
	  > $(BUILD)/$*/build.log 2>&1 || { tail -n 40 $(BUILD)/$*/build.log; exit 1; }

run-%: $(BUILD)/%/Vnyl_cnu_tb
	for seed in $(SEEDS); do \
	  rm -f $(BUILD)/$*/seed$$seed.dat; \
	  $(BUILD)/$*/Vnyl_cnu_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +jobs=$(JOBS) +verilator+coverage+file+$(BUILD)/$*/seed$$seed.dat \
	    > $(BUILD)/$*/seed$$seed.log 2>&1 || true; \
	  grep "^PASS\|^FAIL\|^ERROR" $(BUILD)/$*/seed$$seed.log | head -n 20; \
	  grep -q "^PASS" $(BUILD)/$*/seed$$seed.log; \
	done

clean:
	rm -rf $(BUILD)
