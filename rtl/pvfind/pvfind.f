rtl/pvfind/otf_pvfind_pkg.sv
rtl/pvfind/otf_pvfind_mul.sv
rtl/pvfind/otf_pvfind_hist.sv
rtl/pvfind/otf_pvfind_window.sv
rtl/pvfind/otf_pvfind_max.sv
rtl/pvfind/otf_pvfind_pick.sv
rtl/pvfind/otf_pvfind_mean.sv
rtl/pvfind/otf_pvfind_ctrl.sv
rtl/pvfind/otf_pvfind.sv
