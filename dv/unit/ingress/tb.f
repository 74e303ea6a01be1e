rtl/ingress/otf_ingress_fifo_checks.sv
rtl/ingress/otf_ingress_checks.sv
+incdir+dv/unit/ingress
dv/unit/ingress/tb_ingress_bench.sv
dv/unit/ingress/tb_ingress.sv
formal/ingress/otf_ingress_props.sv
