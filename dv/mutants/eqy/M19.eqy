# Equivalence of mutant M19 with the design, from scripts/mutants.py ({gold} and {gate} are filled in)
# The multipliers and delay lines are the same in both copies, so they are kept as black boxes
# and their outputs are matched by name.

[gold]
read_slang {gold}/rtl/common/otf_pkg.sv {gold}/rtl/common/otf_delay.sv {gold}/rtl/kfupd/otf_kf_pkg.sv {gold}/rtl/kfupd/otf_kf_mul.sv {gold}/rtl/kfupd/otf_kf_mul2.sv {gold}/rtl/kfupd/otf_kf_innov.sv --top otf_kf_innov --keep-hierarchy
hierarchy -top otf_kf_innov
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

[strategy sat]
use sat
depth 4
