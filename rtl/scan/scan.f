rtl/scan/otf_scan_pkg.sv
rtl/scan/otf_scan_fifo.sv
rtl/scan/otf_scan_sweep.sv
rtl/scan/otf_scan_build.sv
rtl/scan/otf_scan.sv
