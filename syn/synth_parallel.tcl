# Synthesis with parallel technology mapping

set otf_root [file normalize [file join [file dirname [info script]] ..]]

# Replace the flow's abc command with one that maps the modules in SYNTH_ABC_JOBS processes
# The flow maps a hierarchical netlist with one ABC run per module, one after the other, which takes hours on
# the worker and the scheduler. Here the modules are split into parts, the parts are mapped with the same
# arguments and the result is read back. Every module is mapped exactly as the flow would map it, so the
# netlist differs only in cell names.
proc abc {args} {
  global otf_root
  set jobs 1
  if { [info exists ::env(SYNTH_ABC_JOBS)] } {
    set jobs $::env(SYNTH_ABC_JOBS)
  }
  if { $jobs <= 1 } {
    return [yosys abc {*}$args]
  }

  # Split the design
  set dir $::env(OBJECTS_DIR)/abc_parallel
  file delete -force $dir
  file mkdir $dir
  yosys write_rtlil $dir/design.il
  puts "abc_parallel: mapping in $jobs processes"
  set python python3
  if { [info exists ::env(PYTHON_EXE)] } {
    set python $::env(PYTHON_EXE)
  }

  # Map the parts and merge them
  set yosys_exe yosys
  if { [info exists ::env(YOSYS_EXE)] } {
    set yosys_exe $::env(YOSYS_EXE)
  }
  set status [catch {
    exec $python $otf_root/scripts/abc_parallel.py $dir $jobs $yosys_exe {*}$args >@ stdout 2>@ stderr
  } message]
  if { $status } {
    error "abc_parallel: $message"
  }

  # Read the mapped design back
  yosys design -reset
  yosys read_rtlil $dir/merged.il
}

source $::env(SCRIPTS_DIR)/synth.tcl
