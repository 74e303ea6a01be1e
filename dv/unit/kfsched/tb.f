rtl/kfsched/otf_kfsched_checks.sv
rtl/kfsched/otf_kfsched_lane_checks.sv
dv/unit/kfsched/tb_kf_seed.sv
dv/unit/kfsched/tb_kfsched.sv
