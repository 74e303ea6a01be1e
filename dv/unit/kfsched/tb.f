rtl/kfupd/otf_kf_pkg.sv
rtl/kfupd/otf_kf_seed.sv
rtl/kfsched/otf_kfsched_checks.sv
rtl/kfsched/otf_kfsched_lane_checks.sv
rtl/kfsched/otf_kfsched_fifo_checks.sv
dv/unit/kfsched/tb_kfsched.sv
