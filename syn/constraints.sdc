# =============================================================================
# constraints.sdc : core clock and port delays, ASAP7 (ps)
# =============================================================================

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays as fractions of the period
set in_ports  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max [expr {0.40 * $clk_period}] -clock clk $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $in_ports
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.05 * $clk_period}] -clock clk [all_outputs]

# Reset enters through the synchronizer, so its input path is not timed
set_false_path -from [get_ports rst_n]
