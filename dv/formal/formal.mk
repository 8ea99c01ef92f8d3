# =============================================================================
# formal.mk
# SymbiYosys proofs of the job, bank, scheduler and output units
# =============================================================================

FORMAL_DIR    := $(BUILD)/formal
FORMAL_PROOFS := banks_slices jobq banks sched sched_small sched_stop out \
                 jobq_cover banks_cover sched_cover out_cover
FORMAL_TOOLS  := sby yosys yosys-smtbmc yosys-abc yices-smt2
FORMAL_TIMEOUT ?= 600

# The two-slice bank proof needs about seven minutes on an idle core, and the
# scheduler proof with repeated columns took nine on a loaded machine
FORMAL_TIMEOUT_banks_slices ?= 1500
FORMAL_TIMEOUT_sched ?= 1500

.PHONY: formal check-formal-tools $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: every proof passed"

check-formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# A proof passes only when sby exits cleanly and reports PASS. FAIL, UNKNOWN
# (an undecided induction), ERROR and a time-out all fail the target.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: check-formal-tools
	mkdir -p $(FORMAL_DIR)
	rm -rf $(FORMAL_DIR)/$*
	@cd $(ROOT) && { timeout $(or $(FORMAL_TIMEOUT_$*),$(FORMAL_TIMEOUT)) sby -f -d $(FORMAL_DIR)/$* dv/formal/nyl_$*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1 && status=0 || status=$$?; \
	  grep -E "summary: (engine|successful|Elapsed clock)|DONE" $(FORMAL_DIR)/$*.log \
	    | sed -e "s/^SBY [0-9:]* //"; \
	  if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $(FORMAL_DIR)/$*.log; then \
	    echo "formal-$*: FAILED (sby exit $$status, log $(FORMAL_DIR)/$*.log)"; exit 1; \
	  fi; }
