# =============================================================================
# signoff.tcl : routed slack by corner and unrouted nets
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ===========================================================================
# Slack by corner
# ===========================================================================

# The flow's own report gives the worst over both corners, so every check is
# read again at each corner
foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    puts $report [format "%-5s %s wns %.2f tns %.2f" $check $corner \
                    [sta::worst_slack -corner $corner $min_max] \
                    [sta::total_negative_slack -corner $corner $min_max]]
  }
}

# ===========================================================================
# Unrouted nets
# ===========================================================================

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts $report "unrouted $unrouted"

close $report
