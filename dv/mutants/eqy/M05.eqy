# Equivalence of mutant M05

[gold]
read_slang {gold}/rtl/common/otf_pkg.sv {gold}/rtl/cfg/otf_cfg_pkg.sv {gold}/rtl/cfg/otf_cfg_counters.sv --top otf_cfg_counters
prep -top otf_cfg_counters
opt -full
wreduce
opt_clean

[gate]
read_slang {gate}/rtl/common/otf_pkg.sv {gate}/rtl/cfg/otf_cfg_pkg.sv {gate}/rtl/cfg/otf_cfg_counters.sv --top otf_cfg_counters
prep -top otf_cfg_counters
opt -full
wreduce
opt_clean

# Prove with SymbiYosys rather than the sat strategy
# The sat strategy missed faults in the next state of registers without a reset value (M45 and M47), and
# SymbiYosys catches them.
[strategy sby]
use sby
depth 4
engine smtbmc yices
