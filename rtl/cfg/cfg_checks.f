rtl/cfg/otf_cfg_checks.sv
