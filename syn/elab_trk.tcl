# ==========================================================================
# elab_trk.tcl
# Yosys elaboration and structural checks of the tracking engine
# ==========================================================================

yosys read_slang -F rtl/nyl_trk.f --top nyl_trk_top
yosys hierarchy -check -top nyl_trk_top
yosys proc
yosys opt_clean

# latches and loops
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
