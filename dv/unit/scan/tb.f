dv/unit/scan/tb_scan.sv
