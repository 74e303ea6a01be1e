rtl/cfg/otf_cfg_pkg.sv
rtl/cfg/otf_cfg_bank.sv
rtl/cfg/otf_cfg_counters.sv
rtl/cfg/otf_cfg.sv
