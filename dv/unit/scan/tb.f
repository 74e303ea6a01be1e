-f rtl/scan/scan_checks.f
dv/unit/scan/tb_scan.sv
