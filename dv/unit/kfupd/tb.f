-f rtl/kfupd/kfupd_checks.f
dv/unit/kfupd/tb_kfupd.sv
