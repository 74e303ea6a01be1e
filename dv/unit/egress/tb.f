rtl/common/otf_out_fifo_checks.sv
rtl/egress/otf_egress_checks.sv
+incdir+dv/unit/egress
dv/unit/egress/tb_egress.sv
formal/egress/otf_egress_props.sv
formal/egress/otf_egress_order.sv
