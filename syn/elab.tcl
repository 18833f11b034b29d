# =============================================================================
# elab.tcl : structural checks of the whole design in Yosys
# =============================================================================

yosys read_slang -f rtl/mc_top_duplex.f --top mc_top_duplex --ignore-assertions
yosys hierarchy -check -top mc_top_duplex
yosys proc
yosys flatten
yosys opt_clean

# No inferred latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# No combinational loop, undriven or multiply driven net
yosys check -assert
yosys stat -top mc_top_duplex
