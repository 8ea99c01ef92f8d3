# =============================================================================
# trk.mk
# Lint and elaboration of the tracking engine
# =============================================================================

# Waivers: a unique case keeps its default arm on purpose, to drive outputs
# to known values when an unreachable state is reached; a width cast that a
# parameter value needs is reported as useless for the other values.
TRK_SLANG_WAIVERS := -Wno-case-redundant-default -Wno-useless-cast

.PHONY: lint-trk lint-trk-verilator lint-trk-slang lint-trk-macros elab-trk

lint-trk: lint-trk-verilator lint-trk-slang lint-trk-macros
	@echo "lint-trk: tracking engine clean"

lint-trk-verilator: check-tools
	verilator --lint-only -Wall --top-module nyl_trk_top -F rtl/nyl_trk.f

# The second run adds the bound checkers, which only the simulation builds
# read otherwise, and Verilator accepts a name used before its declaration
lint-trk-slang: check-tools
	slang --top nyl_trk_top -F rtl/nyl_trk.f --error-limit 50 -Wextra -Werror $(TRK_SLANG_WAIVERS)
	slang --top nyl_trk_top -F rtl/nyl_trk.f -F rtl/nyl_trk_checkers.f --error-limit 50 -Wextra -Werror \
	  $(TRK_SLANG_WAIVERS)

# The macro variant of the memory wrappers, with the simulation models of
# dv/macros standing in for the platform macros
lint-trk-macros: check-tools
	verilator --lint-only -Wall --timing --top-module nyl_trk_top +define+NYL_ASAP7_MACROS \
	  dv/macros/*.sv -F rtl/nyl_trk.f
	slang --top nyl_trk_top -DNYL_ASAP7_MACROS dv/macros/*.sv -F rtl/nyl_trk.f \
	  --error-limit 50 -Wextra -Werror $(TRK_SLANG_WAIVERS)

elab-trk: check-tools
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/trk.log -c syn/elab_trk.tcl
	@echo "elab-trk: no latch, loop, undriven or multiply driven net"
