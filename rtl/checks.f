rtl/cfg/otf_cfg_checks.sv
rtl/common/otf_out_fifo_checks.sv
rtl/egress/otf_egress_checks.sv
rtl/geom/otf_geom_checks.sv
rtl/hitstore/otf_hitstore_checks.sv
rtl/hough/otf_hough_cell_chk.sv
rtl/hough/otf_hough_chk.sv
rtl/hough/otf_hough_fifo_chk.sv
rtl/ingress/otf_ingress_checks.sv
rtl/ingress/otf_ingress_fifo_checks.sv
rtl/kfsched/otf_kfsched_checks.sv
rtl/kfsched/otf_kfsched_fifo_checks.sv
rtl/kfsched/otf_kfsched_lane_checks.sv
rtl/kfupd/otf_kfupd_checks.sv
rtl/refit/otf_refit_checks.sv
rtl/refit/otf_refit_queue_checks.sv
rtl/refit/otf_refit_feed_checks.sv
rtl/scan/otf_scan_chk.sv
rtl/scan/otf_scan_fifo_chk.sv
rtl/select/otf_select_checks.sv
rtl/pvfind/otf_pvfind_checks.sv
