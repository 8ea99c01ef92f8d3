# =============================================================================
# constraint.sdc
# Timing constraints for nyl_top and its units, in ps and fF
# =============================================================================

# The flow names the design being run, the whole block or one of its units
set design nyl_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
current_design $design

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period  2604

# Clock tree insertion delay of each design at the fast corner, in ps. A unit
# has a smaller tree than the whole block. Its figure is read from the tree of
# an earlier layout of the unit where one was run, and otherwise scaled from
# the unit's size. The fast corner is taken because hold is checked there.
# nyl_cnu is laid out at Z = 16, where it is about the size of nyl_jobq. The
# first routed nyl_ingest, timed with 150 ps, had a tree of 67 ps at its
# earliest flop and missed hold by 1.8 ps on a flop-to-output path. The tree
# of nyl_cnu at Z = 16 spans 220 ps to 327 ps at BC after clock tree
# synthesis, and 180 ps left every input below its hold margin. The tracking
# engine has not been laid out. Its 7,000 flops on a 143 um die are taken at
# 150 ps, above the tree of nyl_ingest (67 ps to 151 ps). The routed
# nyl_jobq, timed with 180 ps, had a tree of about 110 ps to 120 ps at BC
# and missed hold by 11.8 ps at BC on flop-to-output paths. Timed again with
# 120 ps, the same layout holds with +14.0 ps at WC and +37.2 ps at BC.
set insertion_delays {
  nyl_top         450
  nyl_jobq        120
  nyl_ingest      100
  nyl_core        250
  nyl_sched       120
  nyl_cnu         260
  nyl_term         60
  nyl_banks       200
  nyl_out         120
  nyl_code_table  150
  nyl_trk_top     150
}
set clk_latency [dict get $insertion_delays $design]

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual clock whose source latency stands for the
# clock tree insertion delay on the far side, taken to match this design's own.
# clk carries the same value as ideal latency until the tree is built, so port
# paths are timed alike before and after. Timed against clk itself, every
# input would show the whole insertion delay as a hold miss after the tree is
# built, and with a latency well above the design's own tree every output
# would show the difference as a hold miss.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_latency [get_clocks clk_io]
set_clock_latency $clk_latency [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The neighboring logic is given 30 % of the period on each side. The minimum
# delays model a flop on the far side with no logic between it and the port.
# A unit's ports take the same budgets, so two units that meet them also meet
# the period between them.
set input_max   [expr {0.30 * $clk_period}]
set input_min   40
set output_max  [expr {0.30 * $clk_period}]
set output_min  -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_io -max $input_max  $data_inputs
set_input_delay  -clock clk_io -min $input_min  $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# At the top, rst_n is asserted and released with no relation to clk and
# reaches only the two flops of nyl_rst_sync, which resolve its release. A
# unit's rst_n is that synchronized reset, so it is timed like any other input.
# The tracking engine's top has its own nyl_rst_sync and takes the same
# exception.
if {$design in {nyl_top nyl_trk_top}} {
  set_false_path -from [get_ports rst_n]
}
