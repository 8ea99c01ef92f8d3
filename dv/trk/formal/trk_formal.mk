# =============================================================================
# trk_formal.mk
# SymbiYosys proofs of the tracking engine units
# =============================================================================

TRK_FORMAL_DIR     := $(BUILD)/formal-trk
TRK_FORMAL_PROOFS  := trk_regs trk_ctx trk_ctx_data trk_regs_cover trk_ctx_cover \
                      trk_ctx_data_cover
TRK_FORMAL_TOOLS   := sby yosys yosys-smtbmc yices-smt2
TRK_FORMAL_TIMEOUT ?= 600

.PHONY: formal-trk check-trk-formal-tools $(addprefix formal-,$(TRK_FORMAL_PROOFS))

formal-trk: $(addprefix formal-,$(TRK_FORMAL_PROOFS))
	@echo "formal-trk: every proof and cover run passed"

check-trk-formal-tools:
	@for tool in $(TRK_FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# A run passes only when sby exits cleanly and reports PASS. FAIL, UNKNOWN
# (an undecided induction), ERROR and a time-out all fail the target.
$(addprefix formal-,$(TRK_FORMAL_PROOFS)): formal-%: check-trk-formal-tools
	mkdir -p $(TRK_FORMAL_DIR)
	rm -rf $(TRK_FORMAL_DIR)/$*
	@cd $(ROOT) && { timeout $(TRK_FORMAL_TIMEOUT) sby -f -d $(TRK_FORMAL_DIR)/$* \
	  dv/trk/formal/nyl_$*.sby > $(TRK_FORMAL_DIR)/$*.log 2>&1 && status=0 || status=$$?; \
	  sed -n -E "/summary: +(engine|successful|reached|Elapsed clock)|DONE/ s/^SBY [0-9:]* //p" \
	    $(TRK_FORMAL_DIR)/$*.log; \
	  if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $(TRK_FORMAL_DIR)/$*.log; then \
	    echo "formal-$*: FAILED (sby exit $$status, log $(TRK_FORMAL_DIR)/$*.log)"; exit 1; \
	  fi; }
