# Equivalence of mutant M46

[gold]
read_slang {gold}/rtl/common/otf_pkg.sv {gold}/rtl/common/otf_cfg_if.sv {gold}/rtl/common/otf_track_if.sv {gold}/rtl/common/otf_retire_if.sv {gold}/rtl/common/otf_delay.sv {gold}/rtl/kfupd/otf_kf_pkg.sv {gold}/rtl/kfupd/otf_kf_mul.sv {gold}/rtl/kfupd/otf_kf_mul2.sv {gold}/rtl/kfupd/otf_kf_recip.sv {gold}/rtl/kfupd/otf_kf_recip_rom.sv {gold}/rtl/kfupd/otf_kf_lever.sv {gold}/rtl/kfupd/otf_kf_slope.sv {gold}/rtl/kfupd/otf_kf_predict.sv {gold}/rtl/kfupd/otf_kf_export.sv {gold}/rtl/common/otf_fifo_ptr.sv {gold}/rtl/select/otf_select.sv {gold}/dv/mutants/eqy/otf_select_eqy.sv --top otf_select_eqy --keep-hierarchy
hierarchy -top otf_select_eqy
# Keep the export as a black box
# It is the same in both copies, so its outputs are matched by name.
blackbox otf_kf_export*
prep -top otf_select_eqy
flatten
# Hide the interface copies
# Their wide configuration and track buses would otherwise give a partition for every bit.
rename -hide w:u_select.cfg.* w:u_select.track.* w:u_select.ret.* w:cfg.* w:track.* w:ret.*
opt -full
wreduce
opt_clean

[gate]
read_slang {gate}/rtl/common/otf_pkg.sv {gate}/rtl/common/otf_cfg_if.sv {gate}/rtl/common/otf_track_if.sv {gate}/rtl/common/otf_retire_if.sv {gate}/rtl/common/otf_delay.sv {gate}/rtl/kfupd/otf_kf_pkg.sv {gate}/rtl/kfupd/otf_kf_mul.sv {gate}/rtl/kfupd/otf_kf_mul2.sv {gate}/rtl/kfupd/otf_kf_recip.sv {gate}/rtl/kfupd/otf_kf_recip_rom.sv {gate}/rtl/kfupd/otf_kf_lever.sv {gate}/rtl/kfupd/otf_kf_slope.sv {gate}/rtl/kfupd/otf_kf_predict.sv {gate}/rtl/kfupd/otf_kf_export.sv {gate}/rtl/common/otf_fifo_ptr.sv {gate}/rtl/select/otf_select.sv {gate}/dv/mutants/eqy/otf_select_eqy.sv --top otf_select_eqy --keep-hierarchy
hierarchy -top otf_select_eqy
blackbox otf_kf_export*
prep -top otf_select_eqy
flatten
rename -hide w:u_select.cfg.* w:u_select.track.* w:u_select.ret.* w:cfg.* w:track.* w:ret.*
opt -full
wreduce
opt_clean

# Prove each wide bus in one partition
[collect *]
group u_select.word_b
group u_select.stat
group stat
group u_select.meta_in
group u_select.word_a_q

# Prove with SymbiYosys rather than the sat strategy
# On this wrapper the sat strategy also passed M45 and M47, which change the next state of a register, and
# SymbiYosys fails both.
[strategy sby]
use sby
depth 4
engine smtbmc yices
