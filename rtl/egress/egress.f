rtl/egress/otf_egress_queue.sv
rtl/egress/otf_egress_emit.sv
rtl/egress/otf_egress.sv
