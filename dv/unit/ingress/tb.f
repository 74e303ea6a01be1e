-f rtl/ingress/ingress_checks.f
+incdir+dv/unit/ingress
dv/unit/ingress/tb_ingress_bench.sv
dv/unit/ingress/tb_ingress.sv
formal/ingress/otf_ingress_props.sv
