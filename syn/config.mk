# =============================================================================
# config.mk
# OpenROAD flow configuration for Nylon-LDPC units on ASAP7
# =============================================================================

# The whole block is synthesized and timed as nyl_top. A layout takes one unit
# at a time (NYL_UNIT), because the flow's clock tree and router steps do not
# finish on the whole block within the run limits. The tracking engine
# (nyl_trk_top) is a design of its own, with its own file list, and is
# synthesized and laid out whole.

NYL_SYN   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
NYL_RTL   ?= $(abspath $(NYL_SYN)/../rtl)
NYL_UNIT  ?= nyl_top
NYL_LANES ?= 256
NYL_ED    ?= 1
NYL_SOFT  ?= 1

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Parameters each unit takes
NYL_PARAMS_nyl_top        = Lanes $(NYL_LANES) EarlyDecision $(NYL_ED) SoftInput $(NYL_SOFT)
NYL_PARAMS_nyl_jobq       = Lanes $(NYL_LANES) EarlyDecision $(NYL_ED) SoftInput $(NYL_SOFT)
NYL_PARAMS_nyl_ingest     = Lanes $(NYL_LANES) SoftInput $(NYL_SOFT)
NYL_PARAMS_nyl_core       = Lanes $(NYL_LANES) EarlyDecision $(NYL_ED)
NYL_PARAMS_nyl_sched      =
NYL_PARAMS_nyl_cnu        = Lanes $(NYL_LANES) EarlyDecision $(NYL_ED)
NYL_PARAMS_nyl_term       = Lanes $(NYL_LANES)
NYL_PARAMS_nyl_banks      = Lanes $(NYL_LANES) EarlyDecision $(NYL_ED)
NYL_PARAMS_nyl_out        = Lanes $(NYL_LANES)
NYL_PARAMS_nyl_code_table =
NYL_PARAMS_nyl_trk_top    =

# Macros each unit holds
NYL_MACROS_nyl_top        = fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
NYL_MACROS_nyl_core       = fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
NYL_MACROS_nyl_cnu        = fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
NYL_MACROS_nyl_banks      = fakeregfile_128x64
NYL_MACROS_nyl_code_table = fakeregfile_128x64
NYL_MACROS_nyl_trk_top    = fakeregfile_128x64

# Floorplan utilization in percent, lower where macros and their halos sit
NYL_UTIL_nyl_top          = 35
NYL_UTIL_nyl_jobq         = 45
NYL_UTIL_nyl_ingest       = 45
NYL_UTIL_nyl_core         = 30
NYL_UTIL_nyl_sched        = 45
NYL_UTIL_nyl_cnu          = 30
NYL_UTIL_nyl_term         = 45
NYL_UTIL_nyl_banks        = 25
NYL_UTIL_nyl_out          = 45
NYL_UTIL_nyl_code_table   = 25
NYL_UTIL_nyl_trk_top      = 40

NYL_UNITS := nyl_top nyl_jobq nyl_ingest nyl_core nyl_sched nyl_cnu nyl_term nyl_banks \
             nyl_out nyl_code_table nyl_trk_top

# File list of each design, the decoder's unless listed
NYL_LIST_nyl_trk_top      = nyl_trk.f

ifeq ($(filter $(NYL_UNIT),$(NYL_UNITS)),)
$(error unknown unit $(NYL_UNIT))
endif

NYL_MACROS := $(NYL_MACROS_$(NYL_UNIT))
NYL_LIST   := $(or $(NYL_LIST_$(NYL_UNIT)),nyl.f)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(NYL_UNIT)
export DESIGN_NICKNAME    = $(NYL_UNIT)
export FLOW_VARIANT       = lanes$(NYL_LANES)_ed$(NYL_ED)_soft$(NYL_SOFT)

# The engine takes none of the decoder's parameters
ifeq ($(NYL_UNIT),nyl_trk_top)
export FLOW_VARIANT       = base
endif

NYL_SOURCES := $(shell sed -e 's://.*::' -e 's:#.*::' $(NYL_RTL)/$(NYL_LIST))

export VERILOG_FILES      = $(addprefix $(NYL_RTL)/,$(NYL_SOURCES))
export SDC_FILE           = $(NYL_SYN)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -DNYL_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(NYL_PARAMS_$(NYL_UNIT))

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS    = $(foreach m,$(NYL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(NYL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY    = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# The macro Liberty files have one corner only, so both corners share them
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# Yosys's own generic ABC pass is skipped, so the flow's ABC run against the
# Liberty files does the only technology mapping. Adders are mapped by ABC
# from gates rather than to the full-adder cells.
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION   = $(NYL_UTIL_$(NYL_UNIT))
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.55
export MACRO_PLACE_HALO   = 2 2

# Macros stand in columns beside 16 um channels of cells. Placed by the
# automatic placer, 2 um apart and pin edge to pin edge, the 20 macros of
# nyl_banks left their pins and hold buffers no room, and detailed routing
# ended its first pass with 3,682 violations. The centre channel of nyl_cnu
# faces the pins of eight register files, and at 16 um and 40 % utilization
# its first pass ended with 5,915 violations, so it is widened there.
NYL_CHANNEL_nyl_cnu = 24

ifneq ($(NYL_MACROS),)
export MACRO_PLACEMENT_TCL = $(NYL_SYN)/macro_place.tcl
export NYL_MACRO_CHANNEL   = $(or $(NYL_CHANNEL_$(NYL_UNIT)),16)
endif

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------

# Where macros stand, the clock tree places its buffers without regard to
# them and leaves them to detailed placement. Kept off the macros, the branch
# buffers of nyl_cnu crowded into the channel at the centre of the die, and
# the tree had 386 ps of skew at BC before hold repair, against 107 ps this
# way.
ifneq ($(NYL_MACROS),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_obstruction_aware
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# The platform's own setup file is sourced from this one, which also has the
# clear arcs of the flops timed after placement. The platform's configuration
# is read after this file and sets its own, so this one overrides it.
override export PLATFORM_TCL = $(NYL_SYN)/platform.tcl

# Hold is repaired with 20 ps to spare, because the repair works from
# estimated parasitics and the routed design is timed with extracted ones.
# Without it the first layout of nyl_term ended 12 ps short at BC on paths
# from a flop straight to an output port.
export HOLD_SLACK_MARGIN  = 20
