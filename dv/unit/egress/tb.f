rtl/egress/otf_egress_checks.sv
+incdir+dv/unit/egress
dv/unit/egress/tb_egress.sv
