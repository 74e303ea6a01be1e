rtl/refit/otf_refit_pkg.sv
rtl/refit/otf_refit_mul.sv
rtl/refit/otf_refit_recip.sv
rtl/refit/otf_refit_radian.sv
rtl/refit/otf_refit_series.sv
rtl/refit/otf_refit_terms.sv
rtl/refit/otf_refit_contrib.sv
rtl/refit/otf_refit_view.sv
rtl/refit/otf_refit_layer.sv
rtl/refit/otf_refit_queue.sv
rtl/refit/otf_refit_feed.sv
rtl/refit/otf_refit.sv
