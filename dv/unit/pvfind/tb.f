rtl/common/otf_out_fifo_checks.sv
rtl/pvfind/otf_pvfind_checks.sv
dv/unit/pvfind/tb_pvfind.sv
