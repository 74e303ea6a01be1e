rtl/pvfind/otf_pvfind_checks.sv
dv/unit/pvfind/tb_pvfind.sv
