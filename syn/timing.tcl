# =============================================================================
# timing.tcl : post-synthesis setup timing at the slow corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery checks are left out here because the reset tree is only buffered
# at placement, so the unit timing covers data pins, macro pins and outputs.
set_false_path -to [all_registers -async_pins]

set corner     WC
set path_count 10

# ===========================================================================
# Size
# ===========================================================================

set block  [ord::get_db_block]
set cells  0
set macros 0
foreach inst [$block getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} { incr macros }
}
set flops [llength [all_registers -edge_triggered]]
puts [format "cells %d flops %d macros %d" $cells $flops $macros]

# ===========================================================================
# Worst paths
# ===========================================================================

proc is_port {pin} {
  return [expr {[llength [get_ports -quiet [get_full_name $pin]]] > 0}]
}

# Cell outputs along the path, less the launching flop
proc logic_depth {points} {
  set depth 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![is_port $pin] && [get_property $pin direction] eq "output"} { incr depth }
  }
  if {![is_port [get_property [lindex $points 0] pin]]} { incr depth -1 }
  return $depth
}

# Slack queries update the search and free earlier path ends, so they run first
report_worst_slack -max -digits 1
report_tns -max -digits 1

set path_ends [find_timing_paths -path_delay max -corner $corner \
                 -group_path_count $path_count -endpoint_path_count 1 \
                 -sort_by_slack]

puts [format "%-4s %8s %8s %5s  %s -> %s" rank slack arrival depth start end]
set rank 0
foreach path_end $path_ends {
  incr rank
  set points [get_property $path_end points]
  set first  [get_property [lindex $points 0] pin]
  set last   [get_property [lindex $points end] pin]
  puts [format "%-4d %8.1f %8.1f %5d  %s -> %s" $rank \
          [get_property $path_end slack] \
          [get_property [lindex $points end] arrival] \
          [logic_depth $points] \
          [get_full_name $first] [get_full_name $last]]
}

# Port paths use the boundary budget, so the internal worst is listed apart
set internal [find_timing_paths -path_delay max -corner $corner \
                -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                -group_path_count 1 -endpoint_path_count 1]
foreach path_end $internal {
  set points [get_property $path_end points]
  puts [format "internal %8.1f %8.1f %5d  %s -> %s" \
          [get_property $path_end slack] \
          [get_property [lindex $points end] arrival] \
          [logic_depth $points] \
          [get_full_name [get_property [lindex $points 0] pin]] \
          [get_full_name [get_property [lindex $points end] pin]]]
}

# ===========================================================================
# Failing endpoints per unit
# ===========================================================================

# A unit is the first two levels of the endpoint's instance name, which
# separate the units of a whole top (u_rx_path/u_rxbuf)
set failing [find_timing_paths -path_delay max -corner $corner -slack_max 0.0 \
               -group_path_count 10000000 -endpoint_path_count 1]
array set fail_count {}
array set fail_worst {}
foreach path_end $failing {
  set pin [get_property [lindex [get_property $path_end points] end] pin]
  set parts [split [file dirname [get_full_name $pin]] "/."]
  if {[is_port $pin]} {
    set unit ports
  } elseif {[llength $parts] > 2} {
    set unit [join [lrange $parts 0 1] /]
  } else {
    set unit top
  }
  set slack [get_property $path_end slack]
  if {![info exists fail_count($unit)]} {
    set fail_count($unit) 0
    set fail_worst($unit) $slack
  }
  incr fail_count($unit)
  if {$slack < $fail_worst($unit)} { set fail_worst($unit) $slack }
}
puts [format "failing endpoints %d" [llength $failing]]
foreach unit [lsort [array names fail_count]] {
  puts [format "failing %-40s %7d %8.1f" $unit $fail_count($unit) $fail_worst($unit)]
}

# ===========================================================================
# Detail of the worst path
# ===========================================================================

report_checks -path_delay max -corner $corner -fields {fanout slew cap} -digits 1
report_checks -path_delay min -corner BC -digits 1
