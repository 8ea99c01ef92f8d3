# =============================================================================
# platform.tcl
# Platform setup of every flow step
# =============================================================================

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# The timer skips the arcs from a flop's clear to its output unless told, and
# reset assertion reaches the block's outputs through them. They are timed,
# and so repaired, from the placed design on, once the reset net is buffered.
# The flow sources this file from load_design, whose first argument names the
# step's input.
set step_input ""
for {set level [info level]} {$level > 0} {incr level -1} {
  set frame [info level $level]
  if {[lindex $frame 0] eq "load_design"} {
    set step_input [lindex $frame 1]
    break
  }
}
if {[regexp {^(3_5_|3_place|4_|5_)} $step_input]} {
  set ::sta_preset_clear_arcs_enabled 1
}
puts "platform.tcl: step input '$step_input', clear arcs timed: $::sta_preset_clear_arcs_enabled"
