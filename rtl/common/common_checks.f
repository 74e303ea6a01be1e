rtl/common/otf_out_fifo_checks.sv
