otf_pkg.sv
otf_cfg_if.sv
otf_word_if.sv
otf_sb_if.sv
otf_ram_1r1w.sv
otf_sideband_pkg.sv
otf_sideband_rx.sv
otf_sideband_tx.sv
otf_sideband_match.sv
otf_sideband_engine.sv
otf_sideband_out.sv
otf_sideband_core.sv
otf_sideband.sv
otf_sideband_props.sv
otf_sideband_formal.sv
