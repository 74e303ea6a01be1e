rtl/hough/otf_hough_fifo_checks.sv
rtl/hough/otf_hough_cell_checks.sv
rtl/hough/otf_hough_checks.sv
