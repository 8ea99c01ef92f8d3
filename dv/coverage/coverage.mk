# =============================================================================
# coverage.mk
# Line, branch and cover point coverage of the RTL
# =============================================================================

COV_DIR    := $(BUILD)/coverage
COV_HERE   := $(ROOT)/dv/coverage
COV_REPORT := $(PYTHON) $(COV_HERE)/coverage_report.py

# Requirements figure for lines and for branches, in percent
COV_MIN := 90

# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------

# The CI list leaves one file per run as <config>_<test>_<seed>.dat beside its
# log. Runs marked known are left out, because a failing run keeps no data.
list_runs  = $(shell sed 's/\#.*//' $(1) | awk 'NF >= 3 && !/known:/ {print $$1 "_" $$2 "_" $$3}')
list_known = $(shell sed 's/\#.*//' $(1) | awk 'NF >= 3 && /known:/ {print $$1 "_" $$2 "_" $$3}')

COV_RUNS  := $(call list_runs,$(TOP_LIST))
COV_KNOWN := $(call list_known,$(TOP_LIST))
COV_TOP   := $(foreach run,$(COV_RUNS),$(TEST_DIR)/$(run).dat)

# Every file named in COV_DATA is merged. Another makefile adds its own files
# with COV_DATA += and a rule that makes them.
COV_DATA += $(COV_TOP)

.PHONY: coverage coverage-trk

# make coverage reuses the data of the last make test. Missing or stale data
# is made by the same targets that make test runs. The builds name sources
# relative to ROOT, so the annotation and the report run from there. The cover
# points of the checkers in rtl/nyl_checkers.f count beside the testbench's.
coverage: $$(COV_DATA) coverage-trk
	mkdir -p $(COV_DIR)
	for data in $(COV_DATA); do \
	  test -s $$data || { echo "coverage: no data in $$data"; exit 1; }; \
	done
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)
	rm -rf $(COV_DIR)/annotated
	cd $(ROOT) && verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat \
	  > /dev/null
	cd $(ROOT) && $(COV_REPORT) --root $(ROOT) --data $(COV_DIR)/merged.dat \
	  --exclusions $(COV_HERE)/exclusions --file-list $(ROOT)/rtl/nyl.f \
	  --checker-list $(ROOT)/rtl/nyl_checkers.f --min-lines $(COV_MIN) --min-branches $(COV_MIN) \
	  $(foreach run,$(COV_KNOWN),--left-out $(run)) | tee $(COV_DIR)/report.txt

# A run's data is written before the list ends, so it is never newer than
# TOP_DONE and only needs checking
$(COV_TOP): $(TOP_DONE)
	@test -s $@ || { echo "coverage: run $(basename $(notdir $@)) left no data"; exit 1; }

# -----------------------------------------------------------------------------
# Tracking engine
# -----------------------------------------------------------------------------

# The engine's list leaves its data in COV_TRK_DATA, set by dv/trk/trk.mk. It
# is merged apart from the decoder's and reported over the engine's file list
# and checker list, both read when the report runs.
COV_TRK_DIR := $(COV_DIR)/trk

coverage-trk: $$(COV_TRK_DATA)
	mkdir -p $(COV_TRK_DIR)
	@test -n "$(strip $(COV_TRK_DATA))" || { echo "coverage: no tracking engine runs listed"; exit 1; }
	for data in $(COV_TRK_DATA); do \
	  test -s $$data || { echo "coverage: no data in $$data"; exit 1; }; \
	done
	verilator_coverage --write $(COV_TRK_DIR)/merged.dat $(COV_TRK_DATA)
	rm -rf $(COV_TRK_DIR)/annotated
	cd $(ROOT) && verilator_coverage --annotate $(COV_TRK_DIR)/annotated \
	  $(COV_TRK_DIR)/merged.dat > /dev/null
	cd $(ROOT) && $(COV_REPORT) --root $(ROOT) --data $(COV_TRK_DIR)/merged.dat \
	  --exclusions $(COV_HERE)/exclusions --file-list $(ROOT)/rtl/nyl_trk.f \
	  --checker-list $(ROOT)/rtl/nyl_trk_checkers.f --cover-dir dv/trk/tb \
	  --min-lines $(COV_MIN) --min-branches $(COV_MIN) \
	  $(foreach run,$(COV_TRK_KNOWN),--left-out $(run)) | tee $(COV_TRK_DIR)/report.txt
