-f rtl/common/common_checks.f
-f rtl/ingress/ingress_checks.f
-f rtl/geom/geom_checks.f
-f rtl/hitstore/hitstore_checks.f
-f rtl/hough/hough_checks.f
-f rtl/scan/scan_checks.f
-f rtl/kfupd/kfupd_checks.f
-f rtl/kfsched/kfsched_checks.f
-f rtl/refit/refit_checks.f
-f rtl/select/select_checks.f
-f rtl/egress/egress_checks.f
-f rtl/sideband/sideband_checks.f
-f rtl/pvfind/pvfind_checks.f
-f rtl/cfg/cfg_checks.f
