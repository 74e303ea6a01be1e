rtl/kfupd/otf_kf_pkg.sv
rtl/kfupd/otf_kf_mul.sv
rtl/kfupd/otf_kf_mul2.sv
rtl/kfupd/otf_kf_recip_rom.sv
rtl/kfupd/otf_kf_theta_rom.sv
rtl/kfupd/otf_kf_recip.sv
rtl/kfupd/otf_kf_lever.sv
rtl/kfupd/otf_kf_slope.sv
rtl/kfupd/otf_kf_predict.sv
rtl/kfupd/otf_kf_innov.sv
rtl/kfupd/otf_kf_inverse.sv
rtl/kfupd/otf_kf_gain.sv
rtl/kfupd/otf_kf_apply.sv
rtl/kfupd/otf_kf_minor.sv
rtl/kfupd/otf_kf_chi2.sv
rtl/kfupd/otf_kfupd.sv
rtl/kfupd/otf_kf_seed.sv
rtl/kfupd/otf_kf_export.sv
