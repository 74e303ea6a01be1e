-f rtl/common/common_checks.f
-f rtl/egress/egress_checks.f
+incdir+dv/unit/egress
dv/unit/egress/tb_egress.sv
formal/egress/otf_egress_props.sv
formal/egress/otf_egress_order.sv
