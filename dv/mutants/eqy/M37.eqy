# Equivalence of mutant M37

[gold]
read_slang {gold}/rtl/common/otf_pkg.sv {gold}/rtl/refit/otf_refit_pkg.sv {gold}/rtl/refit/otf_refit_mul.sv {gold}/rtl/common/otf_delay.sv {gold}/rtl/refit/otf_refit_series.sv --top otf_refit_series
prep -top otf_refit_series
flatten
opt -full
wreduce
opt_clean

[gate]
read_slang {gate}/rtl/common/otf_pkg.sv {gate}/rtl/refit/otf_refit_pkg.sv {gate}/rtl/refit/otf_refit_mul.sv {gate}/rtl/common/otf_delay.sv {gate}/rtl/refit/otf_refit_series.sv --top otf_refit_series
prep -top otf_refit_series
flatten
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
