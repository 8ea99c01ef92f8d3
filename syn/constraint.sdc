# =============================================================================
# constraint.sdc
# Timing constraints for nyl_top, in ps and fF
# =============================================================================

current_design nyl_top

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period  2604
set clk_latency 450

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual clock whose source latency stands for the
# clock tree insertion delay on the far side, taken to match this block's own
# (about 450 ps once the tree is built). clk carries the same value as ideal
# latency until then, so port paths are timed alike before and after. Timed
# against clk itself, every input would show the whole insertion delay as a
# hold miss after the tree is built.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_latency [get_clocks clk_io]
set_clock_latency $clk_latency [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The neighboring logic is given 30 % of the period on each side. The minimum
# delays model a flop on the far side with no logic between it and the port.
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

# rst_n is asserted and released with no relation to clk and reaches only the
# two flops of nyl_rst_sync, which resolve its release. The synchronized reset
# they drive is timed as a normal path.
set_false_path -from [get_ports rst_n]
