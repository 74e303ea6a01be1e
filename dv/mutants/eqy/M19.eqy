# Equivalence of mutant M19

[gold]
read_slang {gold}/rtl/common/otf_pkg.sv {gold}/rtl/common/otf_delay.sv {gold}/rtl/kfupd/otf_kf_pkg.sv {gold}/rtl/kfupd/otf_kf_mul.sv {gold}/rtl/kfupd/otf_kf_mul2.sv {gold}/rtl/kfupd/otf_kf_innov.sv --top otf_kf_innov --keep-hierarchy
hierarchy -top otf_kf_innov
# Keep the multipliers and delay lines as black boxes
# They are the same in both copies, so their outputs are matched by name.
blackbox otf_kf_mul* otf_delay*
prep -top otf_kf_innov
opt -full
wreduce
opt_clean

[gate]
read_slang {gate}/rtl/common/otf_pkg.sv {gate}/rtl/common/otf_delay.sv {gate}/rtl/kfupd/otf_kf_pkg.sv {gate}/rtl/kfupd/otf_kf_mul.sv {gate}/rtl/kfupd/otf_kf_mul2.sv {gate}/rtl/kfupd/otf_kf_innov.sv --top otf_kf_innov --keep-hierarchy
hierarchy -top otf_kf_innov
blackbox otf_kf_mul* otf_delay*
prep -top otf_kf_innov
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
