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

# Worst path of a group, as its slack and its report
#
# The paths come back one path group after another (clk, then clk_io), so the
# first path is not always the worst one. The report is taken at once, because
# the next search with another filter frees the paths of this one.
proc group_worst { args } {
  set paths [find_timing_paths -path_delay max -corner WC {*}$args]
  if { [llength $paths] == 0 } {
    return [list none ""]
  }
  set worst [lindex $paths 0]
  foreach path $paths {
    if { [get_property $path slack] < [get_property $worst slack] } {
      set worst $path
    }
  }
  sta::redirect_string_begin
  sta::report_path_ends [list $worst]
  set text [sta::redirect_string_end]
  return [list [format "%.0f" [get_property $worst slack]] $text]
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

# Worst setup path of every path group
set slack [sta::worst_slack -corner WC -max]
sta::redirect_string_begin
report_checks -path_delay max -corner WC -fields {fanout} -digits 0
set worst_text [sta::redirect_string_end]
progress "worst slack found"

# Port sides separately, for budgeting paths that cross a unit boundary.
#
# Paths from the inputs are found by their launch clock, because a filter on
# several thousand input pins took more than 15 minutes on the 32-column scan.
# Every data input is timed against clk_io, and no register is clocked by it.
lassign [group_worst -from [get_clocks clk_io]] in_slack in_text
progress "input side timed"
lassign [group_worst -to [all_outputs]] out_slack out_text
progress "output side timed"

# Paths between registers are launched and captured by clk alone
lassign [group_worst -from [get_clocks clk] -to [get_clocks clk]] reg_slack reg_text
progress "register paths timed"

# Summary lines first, then the path reports
set report [open $::env(REPORT) w]
puts $report [format "worst setup slack %.0f" $slack]
puts $report "worst input-side slack $in_slack"
puts $report "worst output-side slack $out_slack"
puts $report "worst register-to-register slack $reg_slack"
report_distinct_paths $report 10
progress "distinct paths listed"
puts $report $worst_text
puts $report "Worst path from an input"
puts $report $in_text
puts $report "Worst path to an output"
puts $report $out_text
puts $report "Worst path between registers"
puts $report $reg_text
close $report
report_tns -digits 0 >> $::env(REPORT)
progress "paths reported"
