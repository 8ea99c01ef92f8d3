# =============================================================================
# platform.tcl
# Platform setup of every flow step
# =============================================================================

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# The timer skips the arcs from a flop's clear to its output unless told, and
# reset assertion reaches the block's outputs through them. They are timed,
# and so repaired, from the placed design on, once the reset net is buffered.
# The flow sources this file inside load_design, whose design_file names the
# step's input.
if {[info exists design_file] && [regexp {^(3_5_|3_place|4_|5_)} $design_file]} {
  set ::sta_preset_clear_arcs_enabled 1
}
