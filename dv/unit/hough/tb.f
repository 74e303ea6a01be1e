-f rtl/hough/hough_checks.f
dv/unit/hough/tb_hough.sv
