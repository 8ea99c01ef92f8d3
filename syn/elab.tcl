# ==========================================================================
# elab.tcl
# Yosys elaboration and structural checks
# ==========================================================================

set lanes $::env(NYL_LANES)
set ed    $::env(NYL_ED)
set soft  $::env(NYL_SOFT)

yosys read_slang -F rtl/nyl.f --top nyl_top \
  -G Lanes=$lanes -G EarlyDecision=$ed -G SoftInput=$soft
yosys hierarchy -check -top nyl_top

# read_slang has lowered the processes and folded the constants already, so
# the opt_expr that proc ends with only repeats that work on the full netlist.
yosys proc -noopt

# latches and loops
# The checks run on the design as read_slang leaves it. An opt_clean before them
# took over a third of the time at full size, and without it they also see
# the unused cells and wires that it would remove.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
