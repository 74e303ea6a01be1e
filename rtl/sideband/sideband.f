rtl/sideband/otf_sideband_pkg.sv
rtl/sideband/otf_sideband_rx.sv
rtl/sideband/otf_sideband_tx.sv
rtl/sideband/otf_sideband_match.sv
rtl/sideband/otf_sideband_engine.sv
rtl/sideband/otf_sideband_out.sv
rtl/sideband/otf_sideband_core.sv
rtl/sideband/otf_sideband.sv
