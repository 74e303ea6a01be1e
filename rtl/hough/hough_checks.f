rtl/hough/otf_hough_fifo_chk.sv
rtl/hough/otf_hough_cell_chk.sv
rtl/hough/otf_hough_chk.sv
