rtl/kfupd/otf_kfupd_checks.sv
