rtl/ingress/otf_ingress_pkg.sv
rtl/ingress/otf_ingress_fifo.sv
rtl/ingress/otf_ingress_head.sv
rtl/ingress/otf_ingress_zipper.sv
rtl/ingress/otf_ingress_vote.sv
rtl/ingress/otf_ingress_align.sv
rtl/ingress/otf_ingress_merge.sv
rtl/ingress/otf_ingress_alloc.sv
rtl/ingress/otf_ingress.sv
