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

[strategy sat]
use sat
depth 4
