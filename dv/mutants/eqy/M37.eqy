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

[strategy sat]
use sat
depth 4
