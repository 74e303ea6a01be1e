rtl/kfupd/otf_kf_recip_rom.sv
-f rtl/refit/refit_checks.f
dv/unit/refit/tb_refit.sv
