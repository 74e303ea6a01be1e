rtl/cfg/otf_cfg_checks.sv
+incdir+dv/unit/cfg
dv/unit/cfg/tb_cfg.sv
