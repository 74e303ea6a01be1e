rtl/top/otf_top.sv
