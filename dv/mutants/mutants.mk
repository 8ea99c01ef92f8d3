# =============================================================================
# mutants.mk
# One-line RTL faults run against copies of the RTL
# =============================================================================

MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900

.PHONY: mutants mutants-trk

# Every mutant gets its own rtl/ copy and build under build/mutants. The
# builds keep the flags of the test builds and share their object cache, so
# after make test an unchanged copy compiles nothing and a mutant only what
# its fault changes.
mutants: check-tools
	$(PYTHON) $(ROOT)/dv/mutants/run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --work $(BUILD)/mutants $(if $(SIM_CACHE),--cache $(SIM_CACHE_DIR))

# The tracking engine's rows alone
mutants-trk: check-tools
	$(PYTHON) $(ROOT)/dv/mutants/run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --work $(BUILD)/mutants --block trk $(if $(SIM_CACHE),--cache $(SIM_CACHE_DIR))
