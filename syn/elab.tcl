# =============================================================================
# elab.tcl : structural checks of the whole design in Yosys
# =============================================================================

# Each shipped top is read and checked on its own
foreach top {mc_top_duplex mc_top_tx mc_top_rx} {
  yosys design -reset
  yosys read_slang -f rtl/$top.f --top $top --ignore-assertions
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys opt_clean

  # No inferred latch
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

  # No combinational loop, undriven or multiply driven net
  yosys check -assert
  yosys stat -top $top
}
