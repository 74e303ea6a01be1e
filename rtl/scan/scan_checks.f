rtl/scan/otf_scan_fifo_chk.sv
rtl/scan/otf_scan_chk.sv
