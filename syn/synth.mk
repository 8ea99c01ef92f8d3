# =============================================================================
# synth.mk
# Synthesis, static timing and layout on ASAP7
# =============================================================================

SYN_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
SYN_CONFIG  := $(ROOT)/syn/config.mk
SYN_CHECK   := $(ROOT)/syn/check_reports.py
SYN_WORK    := $(BUILD)/syn
SYN_STA_TCL := $(SYN_WORK)/sta.tcl

# The full size of the whole block is synthesized and timed
SYN_BUILD   := default

# Layout runs one unit at a time, each below PNR_MAX_CELLS cells after
# synthesis. The job queue does not depend on Z and is taken at full size, the
# check node unit at Z = 16, because at the reduced size it is above the
# limit, and the other units at the reduced size. The core runs as its three
# parts. The work folder can be moved out of the build folder, for example
# PNR_WORK=/work/pnr.
PNR_UNITS     := nyl_banks nyl_code_table nyl_out nyl_ingest nyl_sched nyl_term nyl_jobq \
                 nyl_cnu
PNR_MAX_CELLS := 40000
PNR_CORES     ?= 3
PNR_WORK      ?= $(BUILD)/pnr

PNR_LANES_nyl_cnu := 16

pnr_build = $(if $(filter nyl_jobq,$(1)),default,reduced)
pnr_lanes = $(or $(PNR_LANES_$(1)),$(call build_lanes,$(call pnr_build,$(1))))
pnr_ed    = $(call build_ed,$(call pnr_build,$(1)))
pnr_soft  = $(call build_soft,$(call pnr_build,$(1)))

# One flow invocation: work folder, unit, lanes, early decision, soft input
flow_run = cd $(1) && TMPDIR=/tmp $(MAKE) --no-print-directory \
             -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(SYN_CONFIG) \
             WORK_HOME=$(1) \
             NYL_RTL=$(ROOT)/rtl \
             NYL_UNIT=$(2) \
             NYL_LANES=$(3) \
             NYL_ED=$(4) \
             NYL_SOFT=$(5)

# The same for a layout unit (work folder, unit) and for a build (work
# folder, unit, build), with the flow folders of each
pnr_flow = $(call flow_run,$(1),$(2),$(call pnr_lanes,$(2)),$(call pnr_ed,$(2)),$(call pnr_soft,$(2)))
pnr_dir  = $(1)/$(2)/asap7/$(3)/lanes$(call pnr_lanes,$(3))_ed$(call pnr_ed,$(3))_soft$(call pnr_soft,$(3))
syn_flow = $(call flow_run,$(1),$(2),$(call build_lanes,$(3)),$(call build_ed,$(3)),$(call build_soft,$(3)))

# Flow folders of one run: work folder, kind, unit, build
syn_dir = $(1)/$(2)/asap7/$(3)/lanes$(call build_lanes,$(4))_ed$(call build_ed,$(4))_soft$(call build_soft,$(4))

# The gate-level test takes the reduced build's netlist
GLS_BUILD   := reduced
GLS_WORK    := $(BUILD)/gls
GLS_MACROS  ?= $(ROOT)/dv/macros
GLS_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_TB      := $(ROOT)/dv/gls/nyl_gls_tb.sv
GLS_NET     := $(call syn_dir,$(GLS_WORK),results,nyl_top,$(GLS_BUILD))/1_2_yosys.v

.PHONY: synth pnr check-flow test-flow-check $(addprefix pnr-,$(PNR_UNITS)) \
        $(addprefix synth-,$(PNR_UNITS))

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@for tool in yosys openroad $(PYTHON); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

$(SYN_WORK) $(PNR_WORK) $(GLS_WORK):
	mkdir -p $@

# The report check on edited copies of a routed summary, each of which must
# pass or fail as its case states. It needs neither the flow nor a layout, so
# it runs with the tests.
TEST_TARGETS += test-flow-check

test-flow-check:
	$(PYTHON) $(ROOT)/syn/test_check_reports.py

$(SYN_STA_TCL): $(SYN_MK) | $(SYN_WORK)
	$(file > $@,$(value SYN_STA_SCRIPT))
	@echo "wrote $@"

# =============================================================================
# Synthesis
# =============================================================================

synth: check-flow $(SYN_STA_TCL)
	rm -f $(SYN_WORK)/synth_summary.txt
	$(call syn_flow,$(SYN_WORK),nyl_top,$(SYN_BUILD)) synth
	$(call syn_flow,$(SYN_WORK),nyl_top,$(SYN_BUILD)) run RUN_SCRIPT=$(SYN_STA_TCL) \
	  RUN_LOG_NAME_STEM=sta_synth NYL_STAGE=synth NYL_SUMMARY=$(SYN_WORK)/synth_summary.txt
	$(PYTHON) $(SYN_CHECK) $(SYN_WORK)/synth_summary.txt \
	  --reports $(call syn_dir,$(SYN_WORK),reports,nyl_top,$(SYN_BUILD))

# One unit alone at full size, with its ports budgeted as the constraints give
# them, for example make synth-nyl_code_table
$(addprefix synth-,$(PNR_UNITS)): synth-%: check-flow $(SYN_STA_TCL)
	rm -f $(SYN_WORK)/$*_synth_summary.txt
	$(call syn_flow,$(SYN_WORK),$*,$(SYN_BUILD)) synth
	$(call syn_flow,$(SYN_WORK),$*,$(SYN_BUILD)) run RUN_SCRIPT=$(SYN_STA_TCL) \
	  RUN_LOG_NAME_STEM=sta_synth NYL_STAGE=synth NYL_SUMMARY=$(SYN_WORK)/$*_synth_summary.txt
	$(PYTHON) $(SYN_CHECK) $(SYN_WORK)/$*_synth_summary.txt \
	  --reports $(call syn_dir,$(SYN_WORK),reports,$*,$(SYN_BUILD))

# =============================================================================
# Layout
# =============================================================================

# The units run one after another, so one layout holds the machine at a time.
# Every unit is run, and the target fails at the end if any of them failed.
pnr: check-flow
	failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: every unit passed"

# The cell count is checked on the synthesized netlist before any layout step
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-flow $(SYN_STA_TCL) | $(PNR_WORK)
	rm -f $(PNR_WORK)/$*_summary.txt
	$(call pnr_flow,$(PNR_WORK),$*) synth
	$(PYTHON) $(SYN_CHECK) --max-cells $(PNR_MAX_CELLS) \
	  --synth-stat $(call pnr_dir,$(PNR_WORK),reports,$*)/synth_stat.txt
	$(call pnr_flow,$(PNR_WORK),$*) NUM_CORES=$(PNR_CORES) route
	$(call pnr_flow,$(PNR_WORK),$*) run RUN_SCRIPT=$(SYN_STA_TCL) \
	  RUN_LOG_NAME_STEM=sta_route NYL_STAGE=route NYL_SUMMARY=$(PNR_WORK)/$*_summary.txt
	$(PYTHON) $(SYN_CHECK) $(PNR_WORK)/$*_summary.txt \
	  --reports $(call pnr_dir,$(PNR_WORK),reports,$*)

# =============================================================================
# Gate-level simulation
# =============================================================================

# The reduced build's netlist is simulated three times in Icarus and under a
# list of top-level tests in Verilator. Icarus starts every flop unknown and,
# under NYL_MACRO_X_START, every macro word too. It runs the reset and register
# test, then the same test with one decode added, and that decode again with
# the macros started random as in the RTL builds. Verilator runs the tests of
# GLS_LIST on GLS_JOBS jobs, with checks at the ports only. Every run fails on
# an unknown control output, a mismatch or a time-out. The expected ID value is
# read from the register table of the interface specification.
GLS_ID      := $(shell sed -n 's/^0x000 *``ID`` *RO *0x\([0-9A-Fa-f]\{8\}\) *$$/\1/p' \
                 $(ROOT)/doc/interface.rst)
GLS_CODE    := $(ROOT)/dv/tests/cases/small.code
GLS_TIMEOUT ?= 5400
GLS_JOBS    ?= 2

# The runner takes the netlist build as the reduced configuration of a folder
# of its own, so the RTL builds are not touched
GLS_LIST    := $(ROOT)/dv/gls/gls.list
GLS_RUN_DIR := $(GLS_WORK)/sim

.PHONY: gls gls-netlist gls-icarus-x gls-icarus-random gls-reset gls-x-decode \
        gls-random-decode gls-decode

gls: gls-reset gls-x-decode gls-random-decode gls-decode
	@echo "gls: every run passed"

gls-netlist: check-flow | $(GLS_WORK)
	$(call syn_flow,$(GLS_WORK),nyl_top,$(GLS_BUILD)) synth
	@test -f $(GLS_NET) || { echo "no netlist at $(GLS_NET)"; exit 1; }

# One Icarus build: memory start, defines
define GLS_ICARUS_BUILD
gls-icarus-$(1): gls-netlist
	command -v iverilog >/dev/null || { echo "missing tool: iverilog"; exit 1; }
	@test $$(words $$(GLS_ID)) -eq 1 || { echo "no single ID value in doc/interface.rst"; exit 1; }
	models="$$$$(ls $$(GLS_MACROS)/*.sv 2>/dev/null)"; \
	  test -n "$$$$models" || { echo "no macro models in $$(GLS_MACROS)"; exit 1; }; \
	  iverilog -g2012 -o $$(GLS_WORK)/nyl_gls_tb_$(1) -s nyl_gls_tb $(2) \
	    -P nyl_gls_tb.LANES=$$(call build_lanes,$$(GLS_BUILD)) \
	    -P nyl_gls_tb.ED=$$(call build_ed,$$(GLS_BUILD)) \
	    -P nyl_gls_tb.SOFT=$$(call build_soft,$$(GLS_BUILD)) \
	    -P nyl_gls_tb.ID_VALUE=32\'h$$(GLS_ID) \
	    $$(GLS_TB) $$(GLS_NET) $$(wildcard $$(GLS_CELLS)/*RVT*.v) $$(GLS_CELLS)/empty.v \
	    $$$$models > $$(GLS_WORK)/compile_$(1).log 2>&1 \
	  || { tail -n 40 $$(GLS_WORK)/compile_$(1).log; exit 1; }
endef

$(eval $(call GLS_ICARUS_BUILD,x,-DNYL_MACRO_X_START))
$(eval $(call GLS_ICARUS_BUILD,random,))

# One Icarus run: binary, log, plusargs
gls_icarus_run = cd $(GLS_WORK) && timeout $(GLS_TIMEOUT) vvp -n nyl_gls_tb_$(1) $(3) \
                   > $(2) 2>&1 || { tail -n 40 $(2); exit 1; }; \
                 tail -n 5 $(2)

gls-reset: gls-icarus-x
	$(call gls_icarus_run,x,reset.log,)
	grep -q "^GLS PASS" $(GLS_WORK)/reset.log

gls-random-decode: gls-icarus-random
	$(call gls_icarus_run,random,random_decode.log,+DECODE +CODE=$(GLS_CODE))
	grep -q "^GLS PASS" $(GLS_WORK)/random_decode.log

gls-x-decode: gls-icarus-x
	$(call gls_icarus_run,x,x_decode.log,+DECODE +CODE=$(GLS_CODE))
	grep -q "^GLS PASS" $(GLS_WORK)/x_decode.log

# Every test runs, and the target fails at the end if any run failed that is
# not marked known. The last result line of a log decides, as in the test
# lists.
gls-decode: gls-netlist
	$(MAKE) --no-print-directory -C $(ROOT) $(SIM_DIR)/gls/Vnyl_tb SIM_NETLIST=$(GLS_NET)
	mkdir -p $(GLS_RUN_DIR)/reduced
	ln -sfn $(SIM_DIR)/gls/Vnyl_tb $(GLS_RUN_DIR)/reduced/Vnyl_tb
	$(PYTHON) $(ROOT)/dv/tools/run_tests.py --list $(GLS_LIST) --sim-dir $(GLS_RUN_DIR) \
	  --log-dir $(GLS_WORK)/decode --cases $(ROOT)/dv/tests/cases --root $(ROOT) \
	  --jobs $(GLS_JOBS) --timeout $(GLS_TIMEOUT)
	@grep -HE '^\[[0-9]+\] [0-9]+ jobs completed' $(GLS_WORK)/decode/*.log | sed 's|^.*/||' || true

# =============================================================================
# Tracking engine
# =============================================================================

# The engine is synthesized, timed and laid out whole, in its own work folder
# with its own copy of the timing script. Synthesis runs on TRK_SYN_CORES and
# the layout on PNR_CORES. The gate-level runs take the netlist of synth-trk.
TRK_UNIT      := nyl_trk_top
TRK_WORK      := $(BUILD)/impl-trk
TRK_SYN_WORK  := $(TRK_WORK)/syn
TRK_PNR_WORK  ?= $(TRK_WORK)/pnr
TRK_GLS_WORK  := $(TRK_WORK)/gls
TRK_STA_TCL   := $(TRK_WORK)/sta.tcl
TRK_SYN_CORES ?= 2

# One flow invocation of the engine: work folder. Its flow folders are
# <work>/<kind>/asap7/nyl_trk_top/base.
trk_flow = cd $(1) && TMPDIR=/tmp $(MAKE) --no-print-directory \
             -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(SYN_CONFIG) \
             WORK_HOME=$(1) \
             NYL_RTL=$(ROOT)/rtl \
             NYL_UNIT=$(TRK_UNIT)
trk_dir  = $(1)/$(2)/asap7/$(TRK_UNIT)/base

TRK_NET       := $(call trk_dir,$(TRK_SYN_WORK),results)/1_2_yosys.v

.PHONY: synth-trk pnr-trk trk-netlist

$(TRK_SYN_WORK) $(TRK_PNR_WORK) $(TRK_GLS_WORK):
	mkdir -p $@

$(TRK_STA_TCL): $(SYN_MK) | $(TRK_SYN_WORK)
	$(file > $@,$(value SYN_STA_SCRIPT))
	@echo "wrote $@"

# Synthesis and static timing at both corners, with setup judged and hold
# reported only, and the cell count against the layout limit. Both checks
# run, so the timing is reported also when the count is above the limit.
synth-trk: check-flow $(TRK_STA_TCL) | $(TRK_SYN_WORK)
	rm -f $(TRK_SYN_WORK)/synth_summary.txt
	$(call trk_flow,$(TRK_SYN_WORK)) NUM_CORES=$(TRK_SYN_CORES) synth
	$(call trk_flow,$(TRK_SYN_WORK)) NUM_CORES=$(TRK_SYN_CORES) run RUN_SCRIPT=$(TRK_STA_TCL) \
	  RUN_LOG_NAME_STEM=sta_synth NYL_STAGE=synth NYL_SUMMARY=$(TRK_SYN_WORK)/synth_summary.txt
	failed=0; \
	  $(PYTHON) $(SYN_CHECK) $(TRK_SYN_WORK)/synth_summary.txt \
	    --reports $(call trk_dir,$(TRK_SYN_WORK),reports) || failed=1; \
	  $(PYTHON) $(SYN_CHECK) --max-cells $(PNR_MAX_CELLS) \
	    --synth-stat $(call trk_dir,$(TRK_SYN_WORK),reports)/synth_stat.txt || failed=1; \
	  exit $$failed

# The whole engine to a routed design, judged as the decoder's units are. The
# work folder can be moved out of the build folder with TRK_PNR_WORK.
pnr-trk: check-flow $(TRK_STA_TCL) | $(TRK_PNR_WORK)
	rm -f $(TRK_PNR_WORK)/summary.txt
	$(call trk_flow,$(TRK_PNR_WORK)) synth
	$(PYTHON) $(SYN_CHECK) --max-cells $(PNR_MAX_CELLS) \
	  --synth-stat $(call trk_dir,$(TRK_PNR_WORK),reports)/synth_stat.txt
	$(call trk_flow,$(TRK_PNR_WORK)) NUM_CORES=$(PNR_CORES) route
	$(call trk_flow,$(TRK_PNR_WORK)) run RUN_SCRIPT=$(TRK_STA_TCL) \
	  RUN_LOG_NAME_STEM=sta_route NYL_STAGE=route NYL_SUMMARY=$(TRK_PNR_WORK)/summary.txt
	$(PYTHON) $(SYN_CHECK) $(TRK_PNR_WORK)/summary.txt \
	  --reports $(call trk_dir,$(TRK_PNR_WORK),reports)

# The netlist of synth-trk, brought up to date by the flow if the sources
# changed
trk-netlist: check-flow | $(TRK_SYN_WORK)
	$(call trk_flow,$(TRK_SYN_WORK)) NUM_CORES=$(TRK_SYN_CORES) synth
	@test -f $(TRK_NET) || { echo "no netlist at $(TRK_NET)"; exit 1; }

# -----------------------------------------------------------------------------
# Tracking engine gate-level runs
# -----------------------------------------------------------------------------

# Icarus starts every flop and macro word unknown and runs reset, register
# reads, a context write and one hard-read job. Verilator runs the top-level
# tests of TRK_GLS_LIST with every flop and macro word random, built under
# NYL_NETLIST so that the testbench checks at the ports only. Both fail on an
# unknown control output, a mismatch or a time-out. The expected ID value is
# read from the register table of the engine's interface specification.
TRK_GLS_TB      := $(ROOT)/dv/trk/gls/nyl_trk_gls_tb.sv
TRK_GLS_ID      := $(shell sed -n 's/^0x000 *``ID`` *RO *0x\([0-9A-Fa-f]\{8\}\) *$$/\1/p' \
                     $(ROOT)/doc/trk_interface.rst)
TRK_GLS_MACRO   := $(GLS_MACROS)/fakeregfile_128x64.sv
TRK_GLS_TIMEOUT ?= 1800

TRK_GLS_JOBS    ?= 2
TRK_GLS_LIST    := $(ROOT)/dv/trk/gls/gls.list
TRK_GLS_RUN_DIR := $(TRK_GLS_WORK)/sim
TRK_GLS_VDIR    := $(TRK_GLS_WORK)/verilator
TRK_GLS_FLAGS   := --binary --timing --assert -j 2 --timescale 1ns/1ps --top-module nyl_trk_tb \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: gls-trk gls-trk-x gls-trk-top

gls-trk: gls-trk-x gls-trk-top
	@echo "gls-trk: every run passed"

gls-trk-x: trk-netlist | $(TRK_GLS_WORK)
	command -v iverilog >/dev/null || { echo "missing tool: iverilog"; exit 1; }
	@test $(words $(TRK_GLS_ID)) -eq 1 || { echo "no single ID value in doc/trk_interface.rst"; exit 1; }
	@test -f $(TRK_GLS_MACRO) || { echo "no macro model at $(TRK_GLS_MACRO)"; exit 1; }
	iverilog -g2012 -o $(TRK_GLS_WORK)/nyl_trk_gls_tb -s nyl_trk_gls_tb -DNYL_MACRO_X_START \
	  -P nyl_trk_gls_tb.ID_VALUE=32\'h$(TRK_GLS_ID) \
	  $(TRK_GLS_TB) $(TRK_NET) $(wildcard $(GLS_CELLS)/*RVT*.v) $(GLS_CELLS)/empty.v \
	  $(TRK_GLS_MACRO) > $(TRK_GLS_WORK)/compile_x.log 2>&1 \
	  || { tail -n 40 $(TRK_GLS_WORK)/compile_x.log; exit 1; }
	cd $(TRK_GLS_WORK) && timeout $(TRK_GLS_TIMEOUT) vvp -n nyl_trk_gls_tb > x.log 2>&1 \
	  || { tail -n 40 x.log; exit 1; }
	tail -n 5 $(TRK_GLS_WORK)/x.log
	grep -q "^GLS PASS" $(TRK_GLS_WORK)/x.log

# The platform's flop cells are replaced by the models of dv/gls, as in the
# decoder's netlist build, and the build fails on any other sequential cell
$(TRK_GLS_VDIR)/Vnyl_tb: $(TRK_NET) $(wildcard $(ROOT)/dv/trk/tb/*) \
                         $(wildcard $(ROOT)/dv/trk/model/*) $(ROOT)/rtl/nyl_trk_pkg.sv \
                         $(ROOT)/dv/gls/nyl_gls.vlt $(ROOT)/dv/gls/nyl_gls_flops.sv
	test -f "$(SIM_CELLS)/empty.v" || { echo "no cell models in '$(SIM_CELLS)'"; exit 1; }
	sequential="$$(grep -oE '^ +(DFF|SDF|DHL|DLL|ICG)[A-Za-z0-9]*_ASAP7_75t_R ' $(TRK_NET) \
	  | tr -d ' ' | sort -u)"; \
	  for cell in $$sequential; do \
	    case " $(SIM_FLOPS) " in *" $$cell "*) ;; *) echo "no flop model for $$cell"; exit 1;; esac; \
	  done
	mkdir -p $(TRK_GLS_VDIR)
	verilator $(TRK_GLS_FLAGS) +define+NYL_NETLIST -Mdir $(TRK_GLS_VDIR) -o Vnyl_tb \
	  $(ROOT)/dv/trk/tb/nyl_trk_tb.vlt $(ROOT)/dv/gls/nyl_gls.vlt $(ROOT)/rtl/nyl_trk_pkg.sv \
	  $(TRK_NET) $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(SIM_CELLS)/*RVT*.v)) \
	  $(SIM_CELLS)/empty.v $(ROOT)/dv/gls/nyl_gls_flops.sv $(TRK_GLS_MACRO) \
	  -F $(ROOT)/dv/trk/tb/nyl_trk_tb.f \
	  > $(TRK_GLS_VDIR)/build.log 2>&1 || { tail -n 40 $(TRK_GLS_VDIR)/build.log; exit 1; }

# The runner takes the netlist build as the default configuration of a folder
# of its own. The last result line of a log decides, as in the test lists.
gls-trk-top: trk-netlist
	$(MAKE) --no-print-directory -C $(ROOT) $(TRK_GLS_VDIR)/Vnyl_tb
	mkdir -p $(TRK_GLS_RUN_DIR)/default
	ln -sfn $(TRK_GLS_VDIR)/Vnyl_tb $(TRK_GLS_RUN_DIR)/default/Vnyl_tb
	$(PYTHON) $(ROOT)/dv/tools/run_tests.py --list $(TRK_GLS_LIST) --sim-dir $(TRK_GLS_RUN_DIR) \
	  --log-dir $(TRK_GLS_WORK)/top --cases $(ROOT)/dv/trk/tests --root $(ROOT) \
	  --jobs $(TRK_GLS_JOBS) --timeout $(TRK_GLS_TIMEOUT)
	@grep -HE 'records, [0-9]+ context checks|lookups checked' $(TRK_GLS_WORK)/top/*.log \
	  | sed 's|^.*/||' || true

# =============================================================================
# Timing and summary script
# =============================================================================

# Run inside the flow, so the corners, Liberty files and RC setup are the
# flow's own. Written to the work folder by the rule above.
define SYN_STA_SCRIPT
source $::env(SCRIPTS_DIR)/load.tcl

set stage   $::env(NYL_STAGE)
set summary [open $::env(NYL_SUMMARY) w]
set reports $::env(REPORTS_DIR)

# -----------------------------------------------------------------------------
# Design and parasitics
# -----------------------------------------------------------------------------

if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set log_pattern {1_*.log}

  # The synchronized reset is one unbuffered net until placement, so recovery,
  # removal and the clear arcs of the flops are timed only on the routed design.
  set sta_recovery_removal_checks_enabled 0
} else {
  load_design 5_route.odb 5_route.sdc
  set log_pattern {[1-5]_*.log}
  set_propagated_clock [get_clocks clk]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/5_route.spef
  read_spef $::env(RESULTS_DIR)/5_route.spef

  # The timer skips the arcs from a flop's clear to its output by default, and
  # reset assertion reaches the outputs through them
  set ::sta_preset_clear_arcs_enabled 1
}

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Flow time
# -----------------------------------------------------------------------------

set seconds 0
foreach log [glob -nocomplain -directory $::env(LOG_DIR) $log_pattern] {
  set handle [open $log r]
  foreach line [split [read $handle] "\n"] {
    # Fields such as 08 are read as decimal, which expr would take for octal
    if {[regexp {^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[} $line -> hours minutes secs]} {
      if {$hours eq ""} { set hours 0 }
      scan "$hours $minutes $secs" "%d %d %f" hours minutes secs
      set seconds [expr {$seconds + 3600 * $hours + 60 * $minutes + $secs}]
    }
  }
  close $handle
}

puts $summary "== design"
puts $summary "name       $::env(DESIGN_NAME)"
puts $summary "variant    $::env(FLOW_VARIANT)"
puts $summary "stage      $stage"
puts $summary "period_ps  [format %.1f [get_property [get_clocks clk] period]]"
puts $summary "runtime_s  [format %.0f $seconds]"

# -----------------------------------------------------------------------------
# Cells, area and macros
# -----------------------------------------------------------------------------

set cells      0
set cell_area  0.0
set macro_area 0.0
set macros     [dict create]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {[string match {CORE_SPACER} $type] || [string match {*WELLTAP*} $type] \
      || [string match {ENDCAP*} $type]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

puts $summary "== cells"
puts $summary "cells           $cells"
puts $summary "cell_area_um2   [format %.1f $cell_area]"
puts $summary "macro_area_um2  [format %.1f $macro_area]"
puts $summary "area_um2        [format %.1f [expr {$cell_area + $macro_area}]]"

# The macro types the configuration lists, so a unit with none is told apart
# from a netlist that lost its memories
set listed [llength [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : ""}]]
puts $summary "macro_types     $listed"

puts $summary "== macros"
foreach name [lsort [dict keys $macros]] {
  puts $summary [format "%-24s %d" $name [dict get $macros $name]]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# Source latency of clk_io in a copy of the constraints as the timer holds them
proc io_latency {sdc_copy} {
  set handle [open $sdc_copy r]
  set text [read $handle]
  close $handle
  set pattern {^set_clock_latency -source (\S+) \[get_clocks \{clk_io\}\]$}
  set found [regexp -all -inline -line $pattern $text]
  if {[llength $found] != 2} {
    error "$sdc_copy: expected one source latency of clk_io, found [expr {[llength $found] / 2}]"
  }
  return [lindex $found 1]
}

# Every data port needs its own minimum and maximum delay. They are read back
# from the constraints as the timer holds them, one port per line.
set sdc_copy $reports/nyl_${stage}_ports.sdc
write_sdc -no_timestamp $sdc_copy
set estimate [io_latency $sdc_copy]
set port_delays [dict create]
set handle [open $sdc_copy r]
foreach line [split [read $handle] "\n"] {
  set pattern {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$}
  if {[regexp $pattern $line -> direction min_max names]} {
    foreach name $names {
      dict set port_delays $direction $name $min_max 1
    }
  }
}
close $handle

set port_report [open $reports/nyl_${stage}_ports.rpt w]
puts $summary "== ports"
foreach direction {input output} {
  if {$direction eq "input"} {
    set ports [all_inputs -no_clocks]
  } else {
    set ports [all_outputs]
  }
  set missing_min 0
  set missing_max 0
  foreach port $ports {
    set name [get_full_name $port]
    foreach min_max {min max} {
      if {![dict exists $port_delays $direction $name $min_max]} {
        incr missing_$min_max
        puts $port_report "$direction $name has no $min_max delay"
      }
    }
  }
  puts $summary [format "%-15s %d" ${direction}s [llength $ports]]
  puts $summary [format "%-15s %d" ${direction}_no_min $missing_min]
  puts $summary [format "%-15s %d" ${direction}_no_max $missing_max]
}
close $port_report

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

if {$stage eq "route"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} { continue }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
  }

  set handle [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle

  puts $summary "== route"
  puts $summary "unrouted_nets   $unrouted"
  puts $summary "drc_violations  $violations"
}

# -----------------------------------------------------------------------------
# Clock tree latency
# -----------------------------------------------------------------------------

# Smallest and largest network latency of clk at one corner, read from the
# timer's report, which gives the two in the min and max columns after the
# rise -> rise line. The report is kept.
proc clock_range {scene report} {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $scene -digits 2
  set text [sta::redirect_string_end]
  set handle [open $report a]
  puts $handle "Scene $scene\n$text"
  close $handle

  set lines [split $text "\n"]
  set first [lsearch -exact $lines "rise -> rise"]
  if {$first < 0 || ![regexp {^(\s*min)(\s*max)$} [lindex $lines $first+1] -> min_column max_column]} {
    error "$report: no rise -> rise table at $scene"
  }
  set min_end [string length $min_column]
  set max_end [expr {$min_end + [string length $max_column]}]
  set found [dict create]
  foreach line [lrange $lines $first+2 end] {
    if {[string match {---*} $line]} { break }
    if {[regexp {^(\s*)(-?\d+(?:\.\d+)?)\s+network latency \S} $line -> indent value]} {
      set end [expr {[string length $indent] + [string length $value]}]
      if {$end == $min_end && ![dict exists $found min]} {
        dict set found min $value
      } elseif {$end == $max_end && ![dict exists $found max]} {
        dict set found max $value
      } else {
        error "$report: cannot place '$line' at $scene"
      }
    }
  }
  if {![dict exists $found min] || ![dict exists $found max]} {
    error "$report: no minimum and maximum network latency at $scene"
  }
  return [list [dict get $found min] [dict get $found max]]
}

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------

# After routing each corner is timed with the ports against the midpoint of the
# tree's insertion delay at that corner, measured here, in place of the
# estimate of the constraints. Paths into the bits of one register are listed
# once, by the worst bit.

# Outputs of the block, the same list as the constraint file's, to which reset
# assertion is timed
if {$::env(DESIGN_NAME) eq "nyl_trk_top"} {
  set block_outputs {prdata pready pslverr s_axis_tready lkp_ready lkp_rsp_valid lkp_rsp_offset
                     lkp_rsp_error irq}
} else {
  set block_outputs {prdata pready pslverr s_axis_tready m_axis_tvalid m_axis_tdata m_axis_tlast
                     m_axis_tid m_axis_tuser irq}
}
set reset_outputs {}
set other_outputs {}
foreach port [all_outputs] {
  if {[regsub {\[\d+\]$} [get_full_name $port] {}] in $block_outputs} {
    lappend reset_outputs $port
  } else {
    lappend other_outputs $port
  }
}

set clock_lines {}
set slack_lines {}
set path_lines  [dict create]
set reset_lines {}
set latency_report $reports/nyl_route_clock_latency.rpt
file delete -force $latency_report

foreach scene {WC BC} {
  if {$stage eq "route"} {
    lassign [clock_range $scene $latency_report] tree_min tree_max
    set midpoint [expr {($tree_min + $tree_max) / 2.0}]
    set_clock_latency -source $midpoint [get_clocks clk_io]
    write_sdc -no_timestamp $reports/nyl_route_${scene}.sdc
    set used [io_latency $reports/nyl_route_${scene}.sdc]
    foreach {name value} [list estimate $estimate min $tree_min max $tree_max midpoint $midpoint \
                            used $used] {
      lappend clock_lines [format "%-3s %-9s %.2f" $scene $name $value]
    }
  }

  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $scene] $min_max]]
    lappend slack_lines [format "%-3s %-6s %.1f" $scene $check $slack]
    report_checks -path_delay $min_max -scenes $scene -group_path_count 5 \
      -fields {fanout cap slew} -digits 1 > $reports/nyl_${stage}_${scene}_${check}.rpt

    if {"$scene $check" in {{WC setup} {BC hold}}} {
      set seen  [dict create]
      set paths [find_timing_paths -path_delay $min_max -scenes $scene \
                   -group_path_count 20000 -sort_by_slack]
      foreach path $paths {
        set from [get_full_name [get_property $path startpoint]]
        set to   [get_full_name [get_property $path endpoint]]
        set key  [regsub -all {\[\d+\]} "$from $to" {[*]}]
        if {[dict exists $seen $key]} { continue }
        dict set seen $key 1
        dict lappend path_lines "$scene $check" \
          [format "%.1f %s %s" [get_property $path slack] $from $to]
        if {[dict size $seen] == 10} { break }
      }
    }

    # Reset assertion to the block's outputs, and to no other output
    if {$stage eq "route" && [llength $reset_outputs] > 0} {
      set paths [find_timing_paths -from [get_ports rst_n] -to $reset_outputs \
                   -path_delay $min_max -scenes $scene -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        lappend reset_lines [format "%-3s %-6s no_path" $scene $check]
      } else {
        set path [lindex $paths 0]
        lappend reset_lines [format "%-3s %-6s %.1f %s" $scene $check [get_property $path slack] \
                               [get_full_name [get_property $path endpoint]]]
      }
      report_checks -from [get_ports rst_n] -to $reset_outputs -path_delay $min_max \
        -scenes $scene -fields {fanout cap slew} -digits 1 \
        > $reports/nyl_route_${scene}_reset_${check}.rpt
    }
  }
}

if {$stage eq "route"} {
  set stray [dict create]
  if {[llength $other_outputs] > 0} {
    foreach path [find_timing_paths -from [get_ports rst_n] -to $other_outputs \
                    -path_delay min_max -group_path_count 1000 -endpoint_path_count 1] {
      dict set stray [get_full_name [get_property $path endpoint]] 1
    }
  }
  set stray [dict size $stray]
  if {[llength $reset_outputs] == 0 && $stray == 0} {
    set reset_lines {none}
  } else {
    set reset_lines [linsert $reset_lines 0 \
                       [format "outputs    %d" [llength $reset_outputs]] \
                       [format "stray      %d" $stray]]
  }

  puts $summary "== clock"
  puts $summary [join $clock_lines "\n"]
}

puts $summary "== slack"
puts $summary [join $slack_lines "\n"]
foreach name {{WC setup} {BC hold}} {
  puts $summary "== paths $name"
  if {[dict exists $path_lines $name]} {
    puts $summary [join [dict get $path_lines $name] "\n"]
  }
}

if {$stage eq "route"} {
  puts $summary "== reset"
  puts $summary [join $reset_lines "\n"]
}

close $summary
endef
