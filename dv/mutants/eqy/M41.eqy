# Equivalence of mutant M41

[gold]
read_slang {gold}/rtl/common/otf_pkg.sv {gold}/rtl/common/otf_delay.sv {gold}/rtl/kfupd/otf_kf_pkg.sv {gold}/rtl/kfupd/otf_kf_mul.sv {gold}/rtl/kfupd/otf_kf_mul2.sv {gold}/rtl/kfupd/otf_kf_recip.sv {gold}/rtl/kfupd/otf_kf_recip_rom.sv {gold}/rtl/kfupd/otf_kf_lever.sv {gold}/rtl/kfupd/otf_kf_slope.sv {gold}/rtl/kfupd/otf_kf_predict.sv --top otf_kf_predict --keep-hierarchy
hierarchy -top otf_kf_predict
# Keep the multipliers, delay lines, lever and slope as black boxes
# They are the same in both copies, so their outputs are matched by name.
blackbox otf_kf_mul* otf_delay* otf_kf_lever* otf_kf_slope*
prep -top otf_kf_predict
opt -full
wreduce
opt_clean

[gate]
read_slang {gate}/rtl/common/otf_pkg.sv {gate}/rtl/common/otf_delay.sv {gate}/rtl/kfupd/otf_kf_pkg.sv {gate}/rtl/kfupd/otf_kf_mul.sv {gate}/rtl/kfupd/otf_kf_mul2.sv {gate}/rtl/kfupd/otf_kf_recip.sv {gate}/rtl/kfupd/otf_kf_recip_rom.sv {gate}/rtl/kfupd/otf_kf_lever.sv {gate}/rtl/kfupd/otf_kf_slope.sv {gate}/rtl/kfupd/otf_kf_predict.sv --top otf_kf_predict --keep-hierarchy
hierarchy -top otf_kf_predict
blackbox otf_kf_mul* otf_delay* otf_kf_lever* otf_kf_slope*
prep -top otf_kf_predict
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
