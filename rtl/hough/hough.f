rtl/hough/otf_hough_pkg.sv
rtl/hough/otf_hough_fifo.sv
rtl/hough/otf_hough_cell.sv
rtl/hough/otf_hough_lane.sv
rtl/hough/otf_hough.sv
