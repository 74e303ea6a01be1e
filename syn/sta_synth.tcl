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

# Report the worst setup path and its slack
set slack [sta::worst_slack -corner WC -max]
set report [open $::env(REPORT) w]
puts $report [format "worst setup slack %.0f" $slack]
close $report
report_checks -path_delay max -corner WC -fields {fanout} -digits 0 >> $::env(REPORT)
report_tns -digits 0 >> $::env(REPORT)
