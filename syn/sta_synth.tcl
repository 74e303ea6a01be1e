# Slow-corner timing of a synthesized unit

set start_time [clock seconds]

# Print one step with the time since the start
proc progress { step } {
  puts "sta: $step after [expr {[clock seconds] - $::start_time}] s"
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
progress "design loaded"

# Reset nets are buffered by the floorplan, so only data pins are timed here
foreach port {rst_n presetn} {
  set reset_port [get_ports -quiet $port]
  if { [llength $reset_port] > 0 } {
    set_false_path -from $reset_port
  }
}

# Worst slack of a group of paths, or none
#
# The paths come back one path group after another (clk, then clk_io), so the
# first path is not always the worst one.
proc group_slack { args } {
  set paths [find_timing_paths -path_delay max -corner WC {*}$args]
  if { [llength $paths] == 0 } {
    return none
  }
  set worst [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [format "%.0f" $worst]
}

# Register or port name without its bit index and cell suffix
proc path_node { pin } {
  set name [get_full_name $pin]
  regsub {/[^/]+$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub {(\[[0-9]+\])+$} $name {} name
  return $name
}

# Worst paths with a distinct start and end, one line each
proc report_distinct_paths { channel count } {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 5000 \
    -endpoint_path_count 1]
  set rows {}
  foreach path $paths {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    lappend rows [list [get_property $path slack] [path_node $start] [path_node $end]]
  }
  set seen [dict create]
  set listed 0
  puts $channel "worst distinct paths (slack ps, start, end)"
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack start end
    if { [dict exists $seen "$start $end"] } {
      continue
    }
    dict set seen "$start $end" 1
    puts $channel [format "path %.0f %s %s" $slack $start $end]
    incr listed
    if { $listed == $count } {
      break
    }
  }
}

# Report the worst setup path and its slack
set slack [sta::worst_slack -corner WC -max]
progress "worst slack found"
set report [open $::env(REPORT) w]
puts $report [format "worst setup slack %.0f" $slack]

# Port sides separately, for budgeting paths that cross a unit boundary
set inputs [all_inputs -no_clocks]
puts $report "worst input-side slack [group_slack -from $inputs]"
puts $report "worst output-side slack [group_slack -to [all_outputs]]"
progress "port sides timed"
report_distinct_paths $report 10
close $report
progress "distinct paths listed"
report_checks -path_delay max -corner WC -fields {fanout} -digits 0 >> $::env(REPORT)
report_checks -path_delay max -corner WC -from $inputs -fields {fanout} -digits 0 >> $::env(REPORT)
report_checks -path_delay max -corner WC -to [all_outputs] -fields {fanout} -digits 0 >> $::env(REPORT)
report_tns -digits 0 >> $::env(REPORT)
progress "paths reported"
