-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/geom/geom.f
-f rtl/hitstore/hitstore.f
-f rtl/hough/hough.f
-f rtl/scan/scan.f
-f rtl/kfupd/kfupd.f
-f rtl/kfsched/kfsched.f
-f rtl/refit/refit.f
-f rtl/select/select.f
-f rtl/egress/egress.f
-f rtl/sideband/sideband.f
-f rtl/pvfind/pvfind.f
-f rtl/cfg/cfg.f
-f rtl/top/top.f
