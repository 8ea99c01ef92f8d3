# =============================================================================
# sim.mk
# Top-level testbench builds and test lists
# =============================================================================

# -----------------------------------------------------------------------------
# Configurations: testbench parameters and memory models
# -----------------------------------------------------------------------------

# The default and reduced builds map large arrays to the macro tiles that
# synthesis uses and simulate them with the models of dv/macros. The minimal
# build keeps the flop arrays, so both wrapper variants are run.
MACRO_MODELS := $(wildcard $(ROOT)/dv/macros/*.sv)
MACRO_SIM    := +define+NYL_ASAP7_MACROS $(patsubst $(ROOT)/%,%,$(MACRO_MODELS))

SIM_CONFIGS := default minimal reduced
default_SIM := -GLANES=256 -GED=1 -GSOFT=1 $(MACRO_SIM)
minimal_SIM := -GLANES=256 -GED=0 -GSOFT=0
reduced_SIM := -GLANES=32 -GED=1 -GSOFT=1 $(MACRO_SIM)

SIM_DIR      := $(BUILD)/sim
TEST_DIR     := $(BUILD)/test
SIM_JOBS     ?= $(shell nproc)
SIM_TIMEOUT  ?= 900
LONG_TIMEOUT ?= 7200

# Testbench and model warnings are waived in dv/tb/nyl_tb.vlt, so RTL warnings stay fatal.
# Verilator writes the C++ and make compiles it in its own job slots, so the
# compiles of every build share the -j of the calling make. The small class
# files are compiled in eight groups, whatever the machine, because each
# compile loads a 100 MB precompiled header first.
SIM_FLAGS := --main --exe --timing --assert --timescale 1ns/1ps --top-module nyl_tb \
             --output-groups 8

# Only the per-cycle code is optimized. The constructors and the coverage
# tables run once, and without optimization they compile in about a third of
# the time.
SIM_OPT := OPT_FAST=-O2 OPT_GLOBAL=-O2

# Builds share one object cache when ccache is installed. A caller that names
# its own cache, as make mutants does, keeps it.
SIM_CACHE_DIR ?= $(or $(CCACHE_DIR),$(BUILD)/ccache)
ifneq ($(shell command -v ccache),)
SIM_CACHE ?= OBJCACHE=ccache CCACHE_DIR=$(SIM_CACHE_DIR)
endif

# The test builds carry the coverage points as well as the assertions, so one
# pass of the CI list gives the results of make test and the data of make
# coverage. make mutants clears SIM_COVER, as its runs keep no data.
SIM_COVER := --coverage-line --coverage-user dv/coverage/nyl_cover.vlt

SIM_SOURCES := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f \
                          $(ROOT)/dv/tb/*.sv $(ROOT)/dv/tb/*.svh $(ROOT)/dv/tb/*.f \
                          $(ROOT)/dv/tb/*.vlt $(ROOT)/dv/model/*.sv $(ROOT)/dv/model/*.svh \
                          $(ROOT)/dv/macros/*.sv $(ROOT)/dv/coverage/nyl_cover.vlt) \
               $(ROOT)/dv/sim.mk

SIM_RUN := $(PYTHON) $(ROOT)/dv/tools/run_tests.py --sim-dir $(SIM_DIR) --cases \
           $(ROOT)/dv/tests/cases --root $(ROOT) --jobs $(SIM_JOBS)

.PHONY: sim-build test-top test-long sim-run

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

sim-build: $(foreach config,$(SIM_CONFIGS),$(SIM_DIR)/$(config)/Vnyl_tb)

# Sources are named relative to ROOT, so the C++ of a mutant's copy differs
# from that of the sources only where the mutant does, and OBJCACHE can reuse
# the rest
$(SIM_DIR)/%/Vnyl_tb: $(SIM_SOURCES)
	mkdir -p $(SIM_DIR)/$*
	cd $(ROOT) && verilator $(SIM_FLAGS) $($*_SIM) $(SIM_COVER) -Mdir $(SIM_DIR)/$* -o Vnyl_tb \
	  dv/tb/nyl_tb.vlt -F rtl/nyl.f -F rtl/nyl_checkers.f -F dv/tb/nyl_tb.f \
	  > $(SIM_DIR)/$*/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/$*/build.log; exit 1; }
	$(MAKE) -C $(SIM_DIR)/$* -f Vnyl_tb.mk Vnyl_tb $(SIM_OPT) $(SIM_CACHE) \
	  >> $(SIM_DIR)/$*/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/$*/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Netlist build
# -----------------------------------------------------------------------------

# The reduced build's synthesized netlist stands in for the RTL, with the ASAP7
# cell models and the macro models. NYL_NETLIST leaves out the internal probes,
# the fault hooks and the cover module, and no checker is bound, so a test
# checks at the ports only. make gls passes the netlist in SIM_NETLIST. The
# platform's flop cells are replaced by the models of dv/gls, and the build
# fails on any other flop, latch or clock gate cell. The netlist gives about
# 50 MB of C++, so the build runs on two jobs and without optimization, which
# keeps the compile to minutes.
SIM_NETLIST ?=
SIM_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SIM_FLOPS   := DFFHQx4_ASAP7_75t_R DFFASRHQNx1_ASAP7_75t_R
gls_SIM     := -GLANES=32 -GED=1 -GSOFT=1 +define+NYL_NETLIST $(MACRO_MODELS)
GLS_FLAGS   := --binary --timing --assert -j 2 --timescale 1ns/1ps --top-module nyl_tb \
               -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(SIM_DIR)/gls/Vnyl_tb: $(SIM_SOURCES) $(SIM_NETLIST) $(ROOT)/dv/gls/nyl_gls.vlt \
                        $(ROOT)/dv/gls/nyl_gls_flops.sv
	test -f "$(SIM_NETLIST)" || { echo "no netlist at '$(SIM_NETLIST)'"; exit 1; }
	test -f "$(SIM_CELLS)/empty.v" || { echo "no cell models in '$(SIM_CELLS)'"; exit 1; }
	sequential="$$(grep -oE '^ +(DFF|SDF|DHL|DLL|ICG)[A-Za-z0-9]*_ASAP7_75t_R ' $(SIM_NETLIST) \
	  | tr -d ' ' | sort -u)"; \
	  for cell in $$sequential; do \
	    case " $(SIM_FLOPS) " in *" $$cell "*) ;; *) echo "no flop model for $$cell"; exit 1;; esac; \
	  done
	mkdir -p $(SIM_DIR)/gls
	verilator $(GLS_FLAGS) $(gls_SIM) -Mdir $(SIM_DIR)/gls -o Vnyl_tb \
	  $(ROOT)/dv/tb/nyl_tb.vlt $(ROOT)/dv/gls/nyl_gls.vlt $(ROOT)/rtl/nyl_pkg.sv \
	  $(SIM_NETLIST) $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(SIM_CELLS)/*RVT*.v)) \
	  $(SIM_CELLS)/empty.v $(ROOT)/dv/gls/nyl_gls_flops.sv \
	  -F $(ROOT)/dv/tb/nyl_tb.f \
	  > $(SIM_DIR)/gls/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/gls/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# A complete pass of the CI list leaves TOP_DONE beside the logs and a
# coverage data file per passing run. make test runs the list every time,
# while make coverage runs it only when no pass is newer than the builds.
TOP_LIST  := $(ROOT)/dv/tests/ci.list
TOP_DONE  := $(TEST_DIR)/ci.done
TEST_GOALS += all test test-top
TEST_FORCE  = $(if $(filter $(TEST_GOALS),$(or $(MAKECMDGOALS),all)),FORCE)

.PHONY: FORCE
FORCE:

test-top: $(TOP_DONE)

$(TOP_DONE): $(foreach config,$(SIM_CONFIGS),$(SIM_DIR)/$(config)/Vnyl_tb) $(TOP_LIST) \
             $$(TEST_FORCE)
	rm -f $@
	$(SIM_RUN) --list $(TOP_LIST) --log-dir $(TEST_DIR) --timeout $(SIM_TIMEOUT) --coverage
	touch $@

test-long: sim-build
	$(SIM_RUN) --list $(ROOT)/dv/tests/long.list --log-dir $(TEST_DIR)/long \
	  --timeout $(LONG_TIMEOUT)

# One run, for example: make sim-run CFG=default TEST=abort SEED=3. Its
# coverage data goes to sim-run.dat, apart from the data of the CI list.
CFG  ?= default
SEED ?= 1
sim-run: $(SIM_DIR)/$(CFG)/Vnyl_tb
	mkdir -p $(TEST_DIR)
	cd $(ROOT) && $(SIM_DIR)/$(CFG)/Vnyl_tb +TEST=$(TEST) +SEED=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) +CASES=$(ROOT)/dv/tests/cases \
	  +verilator+coverage+file+$(TEST_DIR)/sim-run.dat \
	  | tee $(TEST_DIR)/$(CFG)_$(TEST)_$(SEED).log
	@result="$$(grep -E '^TEST (PASSED|FAILED)' $(TEST_DIR)/$(CFG)_$(TEST)_$(SEED).log | tail -n 1 || true)"; \
	  test "$$result" = "TEST PASSED" || { echo "sim-run: $(TEST) seed $(SEED) did not pass"; exit 1; }
