# =============================================================================
# constraints.sdc : core clock and port budgets, ASAP7 (ps, fF)
# =============================================================================

# ===========================================================================
# Clock
# ===========================================================================

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Hold compares launch and capture on the same edge, so period jitter does
# not apply and the propagated clock tree carries the skew. Hold keeps a
# small margin only, because the setup value ran hold repair into the
# flow's buffer limit on flop to flop paths with no logic.
set clk_setup_margin 50
set clk_hold_margin  10
set_clock_uncertainty -setup $clk_setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $clk_hold_margin  [get_clocks clk]

# ===========================================================================
# Port budgets
# ===========================================================================

# A unit port meets a register of the neighbouring unit, which keeps 40% of
# the period on its side of the boundary. The minimum values stand for a
# neighbour launching from a flop with no logic after it.
set in_max   [expr {0.40 * $clk_period}]
set in_min   [expr {0.05 * $clk_period}]
set out_max  [expr {0.40 * $clk_period}]
set out_min  [expr {0.05 * $clk_period}]
set sb_ports  [get_ports -quiet {sb_clk sb_rst_n sb_rx_clk sb_rx_rst_n sb_rx_sync sb_rx_data* sb_tx_clk sb_tx_sync sb_tx_data*}]
set in_ports  [delete_from_list [all_inputs] [concat [get_ports clk] $sb_ports]]
set out_ports [delete_from_list [all_outputs] $sb_ports]

set_input_delay  -max $in_max  -clock clk $in_ports
set_input_delay  -min $in_min  -clock clk $in_ports
set_output_delay -max $out_max -clock clk $out_ports
set_output_delay -min $out_min -clock clk $out_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load         2.0 [all_outputs]

# ===========================================================================
# Sideband clocks (build B)
# ===========================================================================

set sb_period        8000
set sb_half          [expr {$sb_period / 2}]
set sb_setup_margin  100
set sb_hold_margin   20

# The transmit side launches data and the forwarded clock edge aligned. Its
# launch paths must settle within 1 ns of each edge.
if {[llength [get_ports -quiet sb_clk]] > 0} {
  create_clock -name sb_clk -period $sb_period [get_ports sb_clk]
  set_clock_uncertainty -setup $sb_setup_margin [get_clocks sb_clk]
  set_clock_uncertainty -hold  $sb_hold_margin  [get_clocks sb_clk]
  set sb_out [get_ports {sb_tx_sync sb_tx_data*}]
  set_output_delay -max [expr {$sb_half - 1000}] -clock sb_clk $sb_out
  set_output_delay -min 0 -clock sb_clk $sb_out
  set_output_delay -max [expr {$sb_half - 1000}] -clock sb_clk -clock_fall -add_delay $sb_out
  set_output_delay -min 0 -clock sb_clk -clock_fall -add_delay $sb_out
  set_output_delay -max [expr {$sb_half - 1000}] -clock sb_clk [get_ports sb_tx_clk]
  set_output_delay -min 0 -clock sb_clk [get_ports sb_tx_clk]
  # The forwarded clock is the capture reference at the far side and leaves
  # through no register, so only its launch window is checked. A hold check
  # against its own source edge would demand 20 ps of delay on the clock net.
  set_false_path -hold -to [get_ports sb_tx_clk]
  # The sideband reset is released through its own synchronizer in the
  # sb_clk domain, so its port is not timed.
  set_false_path -from [get_ports sb_rst_n]
}

# The receive side sees the clock 2 ns after the data edge, with 0.5 ns of
# skew either way, and captures each half cycle on the edge that follows it.
if {[llength [get_ports -quiet sb_rx_clk]] > 0} {
  create_clock -name sb_rx_clk -period $sb_period [get_ports sb_rx_clk]
  set_clock_uncertainty -setup $sb_setup_margin [get_clocks sb_rx_clk]
  set_clock_uncertainty -hold  $sb_hold_margin  [get_clocks sb_rx_clk]
  set sb_in [get_ports {sb_rx_sync sb_rx_data*}]
  set_input_delay -max 2500 -clock sb_rx_clk $sb_in
  set_input_delay -min 1500 -clock sb_rx_clk $sb_in
  set_input_delay -max 2500 -clock sb_rx_clk -clock_fall -add_delay $sb_in
  set_input_delay -min 1500 -clock sb_rx_clk -clock_fall -add_delay $sb_in
  # The receive reset is released through its own synchronizer in the
  # sb_rx_clk domain, so its port is not timed.
  set_false_path -from [get_ports sb_rx_rst_n]
}

# Every crossing between the core and a sideband clock is a Gray-coded
# pointer, a handshake or a two-flop synchronizer. Its data path is held to
# one core period, so that a Gray code or a held word never skews by more
# than the destination samples, and hold is not checked across the domains.
foreach sb_clock [get_clocks -quiet {sb_clk sb_rx_clk}] {
  set_max_delay $clk_period -from [get_clocks clk] -to $sb_clock
  set_max_delay $clk_period -from $sb_clock -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to $sb_clock
  set_false_path -hold -from $sb_clock -to [get_clocks clk]
}

# ===========================================================================
# Exceptions
# ===========================================================================

# Reset is asserted asynchronously and released through the reset
# synchronizer, so its port is not timed against the core clock.
set_false_path -from [get_ports rst_n]
