rtl/common/otf_pkg.sv
rtl/common/otf_lane_if.sv
rtl/common/otf_geom_if.sv
rtl/common/otf_fill_ctl_if.sv
rtl/common/otf_event_if.sv
rtl/common/otf_hs_rd_if.sv
rtl/common/otf_bin_if.sv
rtl/common/otf_slot_if.sv
rtl/common/otf_cand_if.sv
rtl/common/otf_kf_if.sv
rtl/common/otf_track_if.sv
rtl/common/otf_refit_if.sv
rtl/common/otf_retire_if.sv
rtl/common/otf_word_if.sv
rtl/common/otf_sb_if.sv
rtl/common/otf_cfg_if.sv
rtl/common/otf_geotab_if.sv
rtl/common/otf_ram_1r1w.sv
rtl/common/otf_ram_sp.sv
rtl/common/otf_rst_tree.sv
rtl/common/otf_delay.sv
rtl/common/otf_hold.sv
rtl/common/otf_fifo_ptr.sv
rtl/common/otf_out_fifo.sv
