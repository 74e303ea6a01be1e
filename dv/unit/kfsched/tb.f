dv/unit/kfsched/tb_kf_seed.sv
dv/unit/kfsched/tb_kfsched.sv
