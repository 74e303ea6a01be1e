# Slow-corner timing of a synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset nets are buffered by the floorplan, so only data pins are timed here
foreach port {rst_n presetn} {
  set reset_port [get_ports -quiet $port]
  if { [llength $reset_port] > 0 } {
    set_false_path -from $reset_port
  }
}

# Worst slack of a group of paths, or none
proc group_slack { args } {
  set paths [find_timing_paths -path_delay max -corner WC {*}$args]
  if { [llength $paths] == 0 } {
    return none
  }
  return [format "%.0f" [get_property [lindex $paths 0] slack]]
}

# Report the worst setup path and its slack
set slack [sta::worst_slack -corner WC -max]
set report [open $::env(REPORT) w]
puts $report [format "worst setup slack %.0f" $slack]

# Port sides separately, for budgeting paths that cross a unit boundary
set inputs [all_inputs -no_clocks]
puts $report "worst input-side slack [group_slack -from $inputs]"
puts $report "worst output-side slack [group_slack -to [all_outputs]]"
close $report
report_checks -path_delay max -corner WC -fields {fanout} -digits 0 >> $::env(REPORT)
report_checks -path_delay max -corner WC -from $inputs -fields {fanout} -digits 0 >> $::env(REPORT)
report_checks -path_delay max -corner WC -to [all_outputs] -fields {fanout} -digits 0 >> $::env(REPORT)
report_tns -digits 0 >> $::env(REPORT)
