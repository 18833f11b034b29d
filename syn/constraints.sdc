# =============================================================================
# constraints.sdc : core clock and port budgets, ASAP7 (ps, fF)
# =============================================================================

# ===========================================================================
# Clock
# ===========================================================================

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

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
set in_ports [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $in_max  -clock clk $in_ports
set_input_delay  -min $in_min  -clock clk $in_ports
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load         2.0 [all_outputs]

# ===========================================================================
# Exceptions
# ===========================================================================

# Reset is asserted asynchronously and released through the reset
# synchronizer, so its port is not timed against the core clock.
set_false_path -from [get_ports rst_n]
