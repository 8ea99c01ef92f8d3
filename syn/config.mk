# =============================================================================
# config.mk
# OpenROAD flow configuration for nyl_top on ASAP7
# =============================================================================

NYL_SYN   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
NYL_RTL   ?= $(abspath $(NYL_SYN)/../rtl)
NYL_LANES ?= 256
NYL_ED    ?= 1
NYL_SOFT  ?= 1

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = nyl_top
export DESIGN_NICKNAME    = nyl_top
export FLOW_VARIANT       = lanes$(NYL_LANES)_ed$(NYL_ED)_soft$(NYL_SOFT)

NYL_SOURCES := $(shell sed -e 's://.*::' -e 's:#.*::' $(NYL_RTL)/nyl.f)

export VERILOG_FILES      = $(addprefix $(NYL_RTL)/,$(NYL_SOURCES))
export SDC_FILE           = $(NYL_SYN)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -DNYL_ASAP7_MACROS
export VERILOG_TOP_PARAMS = Lanes $(NYL_LANES) EarlyDecision $(NYL_ED) SoftInput $(NYL_SOFT)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

NYL_MACROS := fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256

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

export CORE_UTILIZATION   = 35
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.55
export MACRO_PLACE_HALO   = 2 2
