# =============================================================================
# mutants.mk
# One-line RTL faults run against copies of the RTL
# =============================================================================

MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900

.PHONY: mutants mutants-trk

# Every mutant gets its own rtl/ copy and build under build/mutants
mutants: check-tools
	$(PYTHON) $(ROOT)/dv/mutants/run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --work $(BUILD)/mutants

# The tracking engine's rows alone
mutants-trk: check-tools
	$(PYTHON) $(ROOT)/dv/mutants/run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --work $(BUILD)/mutants --block trk
