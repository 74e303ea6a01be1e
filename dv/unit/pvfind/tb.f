-f rtl/common/common_checks.f
-f rtl/pvfind/pvfind_checks.f
dv/unit/pvfind/tb_pvfind.sv
