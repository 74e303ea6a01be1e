-f rtl/cfg/cfg_checks.f
+incdir+dv/unit/cfg
dv/unit/cfg/tb_cfg.sv
