# =============================================================================
# Makefile
# Lint, elaboration, simulation and implementation targets
# =============================================================================

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

# Lists that included makefiles extend, such as COV_DATA, are named as $$(LIST)
# in prerequisites, so they are read in full whatever the include order
.SECONDEXPANSION:

ROOT  := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3

# -----------------------------------------------------------------------------
# Shipped builds: name, lanes, early decision, soft input
# -----------------------------------------------------------------------------

BUILD_NAMES   := default no_ed no_soft minimal reduced
default_FLAGS := 256 1 1
no_ed_FLAGS   := 256 0 1
no_soft_FLAGS := 256 1 0
minimal_FLAGS := 256 0 0
reduced_FLAGS := 32 1 1

build_lanes = $(word 1,$($(1)_FLAGS))
build_ed    = $(word 2,$($(1)_FLAGS))
build_soft  = $(word 3,$($(1)_FLAGS))
build_gen   = -GLanes=$(call build_lanes,$(1)) \
              -GEarlyDecision=$(call build_ed,$(1)) \
              -GSoftInput=$(call build_soft,$(1))

.PHONY: all lint elab test check-tools clean
all: lint elab test

check-tools:
	@for tool in verilator slang yosys $(PYTHON); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# =============================================================================
# Lint
# =============================================================================

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILD_NAMES))
LINT_SLANG     := $(addprefix lint-slang-,$(BUILD_NAMES))
LINT_MACROS    := lint-macros-default lint-macros-reduced

lint: $(LINT_VERILATOR) $(LINT_SLANG) $(LINT_MACROS)
	@echo "lint: all builds clean"

lint-verilator-%: check-tools
	verilator --lint-only -Wall --top-module nyl_top -F rtl/nyl.f $(call build_gen,$*)

# Waivers: a unique case keeps its default arm on purpose, to drive outputs
# to known values when an unreachable state is reached; a width cast that a
# parameter value needs is reported as useless for the other values.
lint-slang-%: check-tools
	slang --top nyl_top -F rtl/nyl.f $(call build_gen,$*) --error-limit 50 \
	  -Wextra -Werror -Wno-case-redundant-default -Wno-useless-cast

# The macro variant of the memory wrappers, with the simulation models of
# dv/macros standing in for the platform macros
lint-macros-%: check-tools
	verilator --lint-only -Wall --timing --top-module nyl_top +define+NYL_ASAP7_MACROS \
	  dv/macros/*.sv -F rtl/nyl.f $(call build_gen,$*)
	slang --top nyl_top -DNYL_ASAP7_MACROS dv/macros/*.sv -F rtl/nyl.f $(call build_gen,$*) \
	  --error-limit 50 -Wextra -Werror -Wno-case-redundant-default -Wno-useless-cast

# =============================================================================
# Elaboration
# =============================================================================

ELAB := $(addprefix elab-,$(BUILD_NAMES))

elab: $(ELAB)
	@echo "elab: no latch, loop, undriven or multiply driven net"

elab-%: check-tools
	mkdir -p $(BUILD)/elab
	NYL_LANES=$(call build_lanes,$*) NYL_ED=$(call build_ed,$*) NYL_SOFT=$(call build_soft,$*) \
	  yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# =============================================================================
# Simulation
# =============================================================================

include dv/sim.mk
include dv/coverage/coverage.mk
include dv/model/model.mk
include dv/measure/measure.mk
include syn/synth.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# Read-threshold tracking engine: lint and elaboration, testbench, proofs and
# the tracking measurement of its model
include syn/trk.mk
include dv/trk/trk.mk
include dv/trk/formal/trk_formal.mk
include dv/trk/measure/measure.mk

lint: lint-trk
elab: elab-trk
formal: formal-trk

# =============================================================================
# Test command
# =============================================================================

.PHONY: test-unit test-unit-cnu test-unit-sched test-unit-sched-limit

# Model self-check, unit tests of the hardest units and the top-level list.
# Another makefile adds its own targets with TEST_TARGETS +=. The top-level
# builds take longest, so they start first, and their runs start as soon as
# they are built. Their compiles and runs take their job slots from this make.
TEST_TARGETS += code-check test-model test-unit test-trk

test: test-top $$(TEST_TARGETS)

test-unit: test-unit-cnu test-unit-sched test-unit-sched-limit

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------

# The check node and scheduler runs also leave the unit's coverage data. Like
# the top-level list, they run on every make test and for make coverage only
# when their data is missing or older than the sources.
TEST_GOALS  += test-unit test-unit-cnu test-unit-sched
UNIT_DEPEND := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/dv/macros/*.sv $(ROOT)/dv/tests/cases/*) \
               $(ROOT)/dv/coverage/nyl_cover.vlt
UNIT_DATA   := $(BUILD)/unit/cnu/coverage.dat $(BUILD)/unit/sched/coverage.dat
COV_DATA    += $(UNIT_DATA)

test-unit-cnu: $(BUILD)/unit/cnu/coverage.dat

test-unit-sched: $(BUILD)/unit/sched/coverage.dat

$(UNIT_DATA): $(BUILD)/unit/%/coverage.dat: $(UNIT_DEPEND) $$(wildcard $(ROOT)/dv/unit/$$*/*) \
                                           $$(TEST_FORCE)
	rm -f $@
	$(MAKE) -C dv/unit/$* test-all BUILD=$(BUILD)/unit/$* $(SIM_CACHE)

test-unit-sched-limit:
	$(MAKE) -C dv/unit/sched_limit test BUILD=$(BUILD)/unit/sched_limit $(SIM_CACHE)

clean:
	rm -rf $(BUILD)
