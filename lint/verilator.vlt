`verilator_config
// The shared package defines the sizes of the full build, and smaller builds leave some unused
lint_off -rule UNUSEDPARAM -file "*/otf_pkg.sv"
// Interfaces carry every signal of a boundary, and a modport user may need only some of them
lint_off -rule UNUSEDSIGNAL -file "*otf_*_if.sv"
// Each unit's stat port drives only its own fields, and the top merges them
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/otf_top.sv" -match "*stat*"
// A delay line of no stages is a wire and leaves its clock unused
lint_off -rule UNUSEDSIGNAL -file "*/otf_delay.sv" -match "*'clk'*"
