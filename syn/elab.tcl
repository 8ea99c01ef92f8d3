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
yosys proc
yosys opt_clean

# latches and loops
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
