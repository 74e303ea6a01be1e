# Reduced top for the gate-level test

# Drop initial values so that no flop has a power-up state
setattr -unset init
hierarchy -check -top otf_top

# Map to generic gates module by module
# Resource sharing is skipped because its SAT runs took an hour per pass on the whole block, and it only saves area.
synth -top otf_top -noshare -noabc
check -assert

# Rename the top so that the testbench wrapper can take its name
rename otf_top otf_top_netlist
stat
